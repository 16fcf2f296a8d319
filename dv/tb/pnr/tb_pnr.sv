// Testbench of the layout top with its macro models, for the RTL and the
// synthesized netlist alike. It starts from unknown state, checks that every
// control output is known once reset is released, and runs March C- on all
// four memories through APB, which must end done and passing.
module tb_pnr;
  timeunit 1ns;
  timeprecision 1ps;

  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  localparam real CLK_HALF = 1.1765;
  localparam real TCK_HALF = 10.0;

  localparam logic [REG_ADDR_W-1:0] REG_CTRL     = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS   = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_BUDGET   = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_SEL = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_MEM_EN   = 12'h040;
  localparam logic [31:0] CMD_START = 32'h01;
  localparam int ST_BUSY = 0, ST_DONE = 1, ST_PASS = 4, ST_FAIL = 5;
  localparam int PROG_MARCH_CM = 2;

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;
  int   errors = 0;
  bit   check_outputs = 1'b0;

  always #(CLK_HALF) clk = ~clk;
  always #(TCK_HALF) tck = ~tck;

  logic                                     tms = 1'b1;
  logic                                     tdi = 1'b0;
  logic                                     tdo;
  logic                                     tdo_en;
  logic [REG_ADDR_W-1:0]                    paddr;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic [REG_DATA_W-1:0]                    pwdata;
  logic [3:0]                               pstrb;
  logic [2:0]                               pprot;
  logic                                     pready;
  logic [REG_DATA_W-1:0]                    prdata;
  logic                                     pslverr;
  logic                                     irq;
  logic                                     repair_ready;
  logic [7:0]                               efuse_addr;
  logic                                     efuse_rd;
  logic [31:0]                              efuse_rdata = '0;
  logic                                     efuse_pgm;
  logic [4:0]                               efuse_bit;
  logic [NUM_MEMS-1:0]                      func_rd_en = '0;
  logic [NUM_MEMS-1:0][ADDR_W-1:0]          func_rd_addr = '0;
  logic [NUM_MEMS-1:0]                      func_wr_en = '0;
  logic [NUM_MEMS-1:0][ADDR_W-1:0]          func_wr_addr = '0;
  logic [NUM_MEMS-1:0][DATA_W-1:0]          func_wr_data = '0;
  logic [NUM_MEMS-1:0][MASK_W-1:0]          func_wr_mask = '0;
  logic [NUM_MEMS-1:0][DATA_W-1:0]          func_rd_data;

  cmb_pnr_top dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .tck         (tck),
    .trst_n      (trst_n),
    .tms         (tms),
    .tdi         (tdi),
    .tdo         (tdo),
    .tdo_en      (tdo_en),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .pready      (pready),
    .prdata      (prdata),
    .pslverr     (pslverr),
    .irq         (irq),
    .repair_ready(repair_ready),
    .efuse_addr  (efuse_addr),
    .efuse_rd    (efuse_rd),
    .efuse_rdata (efuse_rdata),
    .efuse_pgm   (efuse_pgm),
    .efuse_bit   (efuse_bit),
    .func_rd_en  (func_rd_en),
    .func_rd_addr(func_rd_addr),
    .func_wr_en  (func_wr_en),
    .func_wr_addr(func_wr_addr),
    .func_wr_data(func_wr_data),
    .func_wr_mask(func_wr_mask),
    .func_rd_data(func_rd_data)
  );

  cmb_tb_apb apb (
    .clk    (clk),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr)
  );

  function automatic void fail(input string message);
    errors++;
    $error("%t: %s", $time, message);
  endfunction

  // Control outputs from two clocks after reset release on
  always @(posedge clk) begin
    if (check_outputs && $isunknown({pready, pslverr, irq, repair_ready, tdo_en, efuse_rd, efuse_pgm})) begin
      fail($sformatf("unknown control output: pready %b pslverr %b irq %b repair_ready %b tdo_en %b efuse_rd %b efuse_pgm %b",
                     pready, pslverr, irq, repair_ready, tdo_en, efuse_rd, efuse_pgm));
    end
  end

  task automatic reg_write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data);
    logic error;
    apb.write(address, data, error);
    if (error !== 1'b0) fail($sformatf("write %03h: error %b", address, error));
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data);
    logic error;
    apb.read(address, data, error);
    if (error !== 1'b0) fail($sformatf("read %03h: error %b", address, error));
  endtask

  initial begin
    logic [31:0] status;
    int          polls;

    // Reset from unknown state
    repeat (4) @(posedge tck);
    trst_n <= 1'b1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check_outputs = 1'b1;

    // A blank eFuse array reads zero, so the fuse load ends at once
    polls = 0;
    while (repair_ready !== 1'b1 && polls < 100000) begin
      @(posedge clk);
      polls++;
    end
    if (repair_ready !== 1'b1) fail("repair_ready did not rise");

    // March C- on every memory
    reg_write(REG_PROG_SEL, 32'(PROG_MARCH_CM));
    reg_write(REG_MEM_EN, 32'((1 << NUM_MEMS) - 1));
    reg_write(REG_BUDGET, 32'hFFFF);
    reg_write(REG_CTRL, CMD_START);
    polls = 0;
    do begin
      repeat (200) @(posedge clk);
      reg_read(REG_STATUS, status);
      polls++;
    end while (status[ST_DONE] !== 1'b1 && polls < 1000);
    if (status[ST_DONE] !== 1'b1) fail($sformatf("march not done (STATUS %h)", status));
    else if (status[ST_PASS] !== 1'b1 || status[ST_FAIL] !== 1'b0)
      fail($sformatf("march did not pass (STATUS %h)", status));
    else $display("march done and passing after %0d polls (STATUS %h)", polls, status);

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
