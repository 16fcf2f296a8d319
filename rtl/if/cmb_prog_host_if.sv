// Program RAM access and program select from the register block
interface cmb_prog_host_if;
  import cmb_pkg::*;

  localparam int unsigned WORD_ADDR_W = $clog2(PROG_RAM_ELEMS * ELEM_WORDS);

  logic                   wr;
  logic                   rd;
  logic [WORD_ADDR_W-1:0] addr;
  logic [ REG_DATA_W-1:0] wdata;
  logic [ REG_DATA_W-1:0] rdata;
  logic [ PROG_SEL_W-1:0] prog_sel;

  modport regs(output wr, output rd, output addr, output wdata, input rdata, output prog_sel);

  modport store(input wr, input rd, input addr, input wdata, output rdata, input prog_sel);
endinterface
