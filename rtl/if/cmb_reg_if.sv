// Register access from a bus master (APB slave, JTAG bridge) to the register block
interface cmb_reg_if;
  import cmb_pkg::*;

  logic                  req;
  logic                  write;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_DATA_W-1:0] wdata;
  logic [           3:0] strb;
  logic                  ack;
  logic [REG_DATA_W-1:0] rdata;
  logic                  err;

  modport master(
      output req,
      output write,
      output addr,
      output wdata,
      output strb,
      input ack,
      input rdata,
      input err
  );

  modport slave(
      input req,
      input write,
      input addr,
      input wdata,
      input strb,
      output ack,
      output rdata,
      output err
  );
endinterface
