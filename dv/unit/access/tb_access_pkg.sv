// Shared types of the access testbench
package tb_access_pkg;

  import cmb_pkg::*;

  localparam logic [REG_ADDR_W-1:0] ERR_ADDR = 12'hFFC;
  localparam int unsigned REG_WORDS = 64;

  typedef struct {
    bit                    write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [3:0]            strb;
    logic [REG_DATA_W-1:0] rdata;
    bit                    err;
  } access_t;

  function automatic int unsigned word_index(input logic [REG_ADDR_W-1:0] addr);
    return int'(addr[7:2]);
  endfunction

  // The model refuses the error address and partial writes
  function automatic bit refused(input bit write, input logic [REG_ADDR_W-1:0] addr,
                                 input logic [3:0] strb);
    return (addr == ERR_ADDR) || (write && strb != 4'hF);
  endfunction

endpackage
