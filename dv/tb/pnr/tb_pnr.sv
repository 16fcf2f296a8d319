// Testbench of the layout top with its macro models, for the RTL and the
// synthesized netlist alike. It starts from unknown state and drives the top
// through APB and the functional ports, as the chip's host and functional
// logic would. The macro models carry the stuck cells, and the grant of each
// memory follows its request after a fixed delay.

// Counts of the monitors bound into the macro models
package tb_pnr_monitor_pkg;
  // Cycles in which the register file macro saw a read and a write
  int unsigned paired_cycles = 0;
  int unsigned same_address = 0;

  // Accesses to the lb macro while its grant was low in the INFIELD run
  bit          lb_guard = 1'b0;
  logic        lb_grant = 1'b0;
  int unsigned lb_ungranted = 0;
endpackage

module tb_pnr;
  timeunit 1ns;
  timeprecision 1ps;

  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  localparam real CLK_HALF = 1.1765;
  localparam real TCK_HALF = 10.0;

  localparam logic [REG_ADDR_W-1:0] REG_CTRL           = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS         = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_ERROR          = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_MODE           = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_BUDGET         = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_SEL       = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_MEM_EN         = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA0      = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA1      = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA2      = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_STATUS     = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_POP        = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_GRANT_ERRS     = 12'h078;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_SEL     = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_STATUS  = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ROW0    = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ROW1    = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_COL     = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ECC0    = 12'h094;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ECC1    = 12'h098;
  localparam logic [31:0] CMD_START = 32'h01;
  localparam int ST_BUSY = 0, ST_DONE = 1, ST_PASS = 4, ST_FAIL = 5;
  localparam int RS_TESTED = 0, RS_FAIL = 1, RS_REPAIRED = 2, RS_UNREPAIRABLE = 3;
  localparam int RS_GRANT_TIMEOUT = 8, RS_GRANT_LOST = 9;
  localparam int ERR_GRANT = 7;
  localparam int PROG_MARCH_CM = 2;
  localparam int PROG_INTER_PORT = 11;
  localparam int PROG_TRANSPARENT_CM = 12;
  // MAX_PASSES 3 with REPAIR_MODE, TRANSPARENT, TRANSPARENT and INFIELD, or
  // full log with ECC_LOG
  localparam logic [31:0] MODE_REPAIR      = 32'h0000_0310;
  localparam logic [31:0] MODE_PLAIN       = 32'h0000_0300;
  localparam logic [31:0] MODE_TRANSPARENT = 32'h0000_0320;
  localparam logic [31:0] MODE_INFIELD     = 32'h0000_0360;
  localparam logic [31:0] MODE_ECC_LOG     = 32'h0000_0382;

  // The transparent-capable memory, type lb with its (39, 32) code
  localparam int LB_MEM = 1;
  localparam int LB_DEPTH = 2048;
  localparam int LB_WIDTH = 39;
  localparam int LB_DATA_BITS = 32;
  localparam int LB_CHECK_BITS = LB_WIDTH - LB_DATA_BITS;
  // The grant comes 40 cycles after the request. A collar that took the macro
  // without it would reach the macro about five cycles after the request.
  localparam int GRANT_DELAY = 40;

  // Stuck cells of the lb memory (word, bit, value): a data bit stuck at 1 and a
  // check bit stuck at 0, each a correctable codeword under March C-
  localparam int ECC_CELLS = 2;
  localparam int ECC_WORD[ECC_CELLS] = '{1234, 77};
  localparam int ECC_BIT[ECC_CELLS] = '{5, 35};
  localparam bit ECC_VALUE[ECC_CELLS] = '{1, 0};

  // Stuck cells of the memory with spares (word, IO, value). IO 7 fails in six
  // rows, more than the spare rows; row 20 fails in three IOs, more than the
  // spare columns; two single cells take what is left.
  localparam int STUCK_CELLS = 11;
  localparam int STUCK_WORD[STUCK_CELLS]  = '{10, 50, 90, 130, 170, 210, 40, 40, 40, 101, 201};
  localparam int STUCK_IO[STUCK_CELLS]    = '{7, 7, 7, 7, 7, 7, 1, 2, 3, 30, 12};
  localparam bit STUCK_VALUE[STUCK_CELLS] = '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 1};

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;
  int   errors = 0;
  bit   check_outputs = 1'b0;
  bit   infield_run = 1'b0;
  int   handshakes = 0;
  logic [LB_WIDTH-1:0] lb_content[LB_DEPTH];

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
  logic [NUM_MEMS-1:0]                      mem_req;
  logic [NUM_MEMS-1:0]                      mem_grant = '0;
  logic [MAX_SPARE_ROWS-1:0]                rep_row_en;
  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0]     rep_row;
  logic [MAX_SPARE_COLS-1:0]                rep_col_en;
  logic [MAX_SPARE_COLS-1:0][IO_W-1:0]      rep_col_io;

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
    .func_rd_data(func_rd_data),
    .mem_req     (mem_req),
    .mem_grant   (mem_grant),
    .rep_row_en  (rep_row_en),
    .rep_row     (rep_row),
    .rep_col_en  (rep_col_en),
    .rep_col_io  (rep_col_io)
  );

  // The platform macro has no repair pins, so its model takes the port here
  always @* begin
    cmb_macro_repair_pkg::rep_row_en = rep_row_en;
    cmb_macro_repair_pkg::rep_row    = rep_row;
    cmb_macro_repair_pkg::rep_col_en = rep_col_en;
    cmb_macro_repair_pkg::rep_col_io = rep_col_io;
  end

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

  // Functional side of the handshake: grant GRANT_DELAY cycles after the
  // request rises, and release in the cycle after it falls
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_grant
    int waited = 0;

    always @(posedge clk) begin
      if (rst_n !== 1'b1 || mem_req[m] !== 1'b1) begin
        mem_grant[m] <= 1'b0;
        waited = 0;
      end else if (waited >= GRANT_DELAY) begin
        if (mem_grant[m] !== 1'b1) handshakes++;
        mem_grant[m] <= 1'b1;
      end else begin
        waited++;
      end
    end
  end

  always @* tb_pnr_monitor_pkg::lb_grant = mem_grant[LB_MEM];

  // Control outputs from two clocks after reset release on. Only the lb
  // memory is launched in INFIELD mode, and only in its own run.
  always @(posedge clk) begin
    if (check_outputs && !infield_run && mem_req !== '0) begin
      fail($sformatf("request %b outside INFIELD mode", mem_req));
    end
    if (check_outputs && infield_run && mem_req !== NUM_MEMS'(mem_req[LB_MEM]) << LB_MEM) begin
      fail($sformatf("request %b in the INFIELD run of memory %0d", mem_req, LB_MEM));
    end
    if (check_outputs && $isunknown({pready, pslverr, irq, repair_ready, tdo_en, efuse_rd, efuse_pgm,
                                     rep_row_en, rep_col_en, mem_req})) begin
      fail($sformatf("unknown control output: pready %b pslverr %b irq %b repair_ready %b tdo_en %b efuse_rd %b efuse_pgm %b rep_row_en %b rep_col_en %b mem_req %b",
                     pready, pslverr, irq, repair_ready, tdo_en, efuse_rd, efuse_pgm, rep_row_en, rep_col_en,
                     mem_req));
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

  task automatic run_program(input logic [31:0] mode, input logic [NUM_MEMS-1:0] enables,
                             input int select, input string what, output logic [31:0] status,
                             input bit expect_pass = 1'b1);
    int polls;
    reg_write(REG_MODE, mode);
    reg_write(REG_PROG_SEL, 32'(select));
    reg_write(REG_MEM_EN, 32'(enables));
    reg_write(REG_BUDGET, 32'hFFFF);
    reg_write(REG_CTRL, CMD_START);
    polls = 0;
    do begin
      repeat (200) @(posedge clk);
      reg_read(REG_STATUS, status);
      polls++;
    end while (status[ST_DONE] !== 1'b1 && polls < 1000);
    if (status[ST_DONE] !== 1'b1) fail($sformatf("%s: not done (STATUS %h)", what, status));
    else if (status[ST_PASS] !== expect_pass || status[ST_FAIL] !== !expect_pass)
      fail($sformatf("%s: PASS %b, FAIL %b, expected %s (STATUS %h)", what, status[ST_PASS],
                     status[ST_FAIL], expect_pass ? "a pass" : "a fail", status));
    else
      $display("%s: done and %s after %0d polls (STATUS %h)", what, expect_pass ? "passing" : "failing",
               polls, status);
  endtask

  // Functional writes of random words into the whole lb memory
  task automatic preload_lb();
    for (int word = 0; word < LB_DEPTH; word++) begin
      lb_content[word] = {7'($urandom), $urandom};
      @(posedge clk);
      func_wr_en[LB_MEM]   <= 1'b1;
      func_wr_addr[LB_MEM] <= ADDR_W'(word);
      func_wr_data[LB_MEM] <= DATA_W'(lb_content[word]);
    end
    @(posedge clk);
    func_wr_en[LB_MEM] <= 1'b0;
  endtask

  // Functional reads of the whole lb memory against what was preloaded. The
  // macro registers the address at the next edge, so each word is sampled two
  // edges after its address was driven.
  task automatic check_lb_content(input string what);
    int mismatches = 0;
    for (int step = 0; step < LB_DEPTH + 2; step++) begin
      @(posedge clk);
      if (step >= 2 && func_rd_data[LB_MEM][LB_WIDTH-1:0] !== lb_content[step-2]) begin
        if (mismatches < 5) begin
          fail($sformatf("%s: lb word %0d reads %h, held %h", what, step - 2,
                         func_rd_data[LB_MEM][LB_WIDTH-1:0], lb_content[step-2]));
        end
        mismatches++;
      end
      func_rd_en[LB_MEM]   <= step < LB_DEPTH;
      func_rd_addr[LB_MEM] <= ADDR_W'(step);
    end
    func_rd_en[LB_MEM] <= 1'b0;
    if (mismatches != 0) fail($sformatf("%s: %0d lb words changed", what, mismatches));
    else $display("%s: every lb word holds its preloaded content", what);
  endtask

  // Results of the lb memory after a transparent run
  task automatic check_lb_tested(input string what);
    logic [31:0] result;
    reg_write(REG_RESULT_SEL, 32'(LB_MEM));
    reg_read(REG_RESULT_STATUS, result);
    if (result[RS_TESTED] !== 1'b1 || result[RS_FAIL] !== 1'b0 || result[RS_GRANT_TIMEOUT] !== 1'b0 ||
        result[RS_GRANT_LOST] !== 1'b0) begin
      fail($sformatf("%s: RESULT_STATUS %h, expected tested without a fail or grant error", what, result));
    end
  endtask

  // Column of data bit i of H: the i-th r-bit value of weight three, then of
  // weight five, in increasing order
  function automatic logic [7:0] data_column(input int bit_index);
    int found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << LB_CHECK_BITS); value++) begin
        if ($countones(value) == weight) begin
          if (found == bit_index) return 8'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

  // March C- on the lb memory in full-log mode with ECC_LOG, with two stuck
  // cells. Solid D is zero, so a cell stuck at 1 fails the rD reads of
  // elements 1, 3 and 5 and a cell stuck at 0 the r¬D reads of elements 2 and
  // 4, each a single failing bit and so a CE codeword. The records arrive in
  // read order.
  task automatic run_ecc_fault();
    localparam int RECORDS = 5;
    localparam int RECORD_CELL[RECORDS] = '{0, 1, 0, 1, 0};
    localparam int RECORD_ELEMENT[RECORDS] = '{1, 2, 3, 4, 5};
    logic [31:0] status;
    logic [31:0] words[3];
    logic [31:0] counters[2];
    logic [ 7:0] syndrome;
    int          stuck;

    for (int index = 0; index < ECC_CELLS; index++) begin
      cmb_macro_fault_pkg::stick_lb(11'(ECC_WORD[index]), 6'(ECC_BIT[index]), ECC_VALUE[index]);
    end
    run_program(MODE_ECC_LOG, NUM_MEMS'(1) << LB_MEM, PROG_MARCH_CM, "March C- on lb with stuck cells",
                status, 1'b0);

    reg_read(REG_LOG_STATUS, status);
    if (status[5:0] !== 6'(RECORDS)) fail($sformatf("ECC fault: %0d records, expected %0d", status[5:0], RECORDS));
    for (int record = 0; record < RECORDS; record++) begin
      stuck = RECORD_CELL[record];
      syndrome = ECC_BIT[stuck] < LB_DATA_BITS ? data_column(ECC_BIT[stuck]) : 8'(1) << (ECC_BIT[stuck] - LB_DATA_BITS);
      reg_read(REG_LOG_DATA0, words[0]);
      reg_read(REG_LOG_DATA1, words[1]);
      reg_read(REG_LOG_DATA2, words[2]);
      reg_write(REG_LOG_POP, 32'h1);
      $display("ECC record %0d: %h %h %h", record, words[0], words[1], words[2]);
      if (words[0][31] !== 1'b1 || words[0][17:10] !== 8'(LB_MEM) || words[0][30:18] !== 13'(ECC_WORD[stuck]) ||
          words[1][5:0] !== 6'(RECORD_ELEMENT[record]) || words[1][19:6] !== '0) begin
        fail($sformatf("ECC record %0d: %h %h, expected memory %0d word %0d element %0d op 0", record, words[0],
                       words[1], LB_MEM, ECC_WORD[stuck], RECORD_ELEMENT[record]));
      end
      if (words[2][19:0] !== {10'b0, 2'd1, syndrome}) begin
        fail($sformatf("ECC record %0d: word 2 %h, expected class 1 (CE) and syndrome %h", record, words[2],
                       syndrome));
      end
    end

    reg_write(REG_RESULT_SEL, 32'(LB_MEM));
    reg_read(REG_RESULT_ECC0, counters[0]);
    reg_read(REG_RESULT_ECC1, counters[1]);
    $display("lb counters: RESULT_ECC %h %h", counters[0], counters[1]);
    if (counters[0] !== 32'(RECORDS) || counters[1] !== '0) begin
      fail($sformatf("ECC fault: RESULT_ECC %h %h, expected CE %0d and no other class", counters[0],
                     counters[1], RECORDS));
    end
    cmb_macro_fault_pkg::clear_lb();
  endtask

  // Every stuck cell lies in a live spare row (its row, word / 2) or a live
  // spare column (its IO), and the register window agrees with the pins
  task automatic check_repair();
    logic [31:0] result;
    logic [31:0] rows [2];
    logic [31:0] cols;
    logic [11:0] row_field;
    logic [ 9:0] col_field;
    bit          covered;
    reg_write(REG_RESULT_SEL, 32'(SPARE_MEM));
    reg_read(REG_RESULT_STATUS, result);
    reg_read(REG_RESULT_ROW0, rows[0]);
    reg_read(REG_RESULT_ROW1, rows[1]);
    reg_read(REG_RESULT_COL, cols);
    $display("repair of memory %0d: RESULT_STATUS %h, rows %h %h, columns %h", SPARE_MEM, result,
             rows[0], rows[1], cols);
    if (result[RS_TESTED] !== 1'b1 || result[RS_FAIL] !== 1'b1 || result[RS_REPAIRED] !== 1'b1 ||
        result[RS_UNREPAIRABLE] !== 1'b0 || result[7:4] < 2) begin
      fail($sformatf("memory %0d: RESULT_STATUS %h, expected tested, failed and repaired after a re-test",
                     SPARE_MEM, result));
    end
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      row_field = rows[k/2][(k%2)*16+:12];
      if (rep_row_en[k] !== (row_field[10] && !row_field[11]) ||
          (rep_row_en[k] === 1'b1 && rep_row[k] !== ROW_W'(row_field[9:0]))) begin
        fail($sformatf("spare row %0d: pins %b %0d, register %h", k, rep_row_en[k], rep_row[k], row_field));
      end
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      col_field = cols[k*16+:10];
      if (rep_col_en[k] !== (col_field[8] && !col_field[9]) ||
          (rep_col_en[k] === 1'b1 && rep_col_io[k] !== IO_W'(col_field[7:0]))) begin
        fail($sformatf("spare column %0d: pins %b %0d, register %h", k, rep_col_en[k], rep_col_io[k], col_field));
      end
    end
    for (int index = 0; index < STUCK_CELLS; index++) begin
      covered = 1'b0;
      for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
        if (rep_row_en[k] === 1'b1 && rep_row[k] == ROW_W'(STUCK_WORD[index] / 2)) covered = 1'b1;
      end
      for (int k = 0; k < MAX_SPARE_COLS; k++) begin
        if (rep_col_en[k] === 1'b1 && rep_col_io[k] == IO_W'(STUCK_IO[index])) covered = 1'b1;
      end
      if (!covered) fail($sformatf("stuck cell word %0d IO %0d under no live spare", STUCK_WORD[index], STUCK_IO[index]));
    end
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
    run_program(MODE_PLAIN, '1, PROG_MARCH_CM, "March C- on every memory", status);
    if (tb_pnr_monitor_pkg::paired_cycles != 0) fail("read and write in one cycle under March C-");

    // Inter-port program on every memory: the register file reads each write's neighbour
    run_program(MODE_PLAIN, '1, PROG_INTER_PORT, "inter-port program on every memory", status);
    $display("register file: %0d cycles with a read and a write", tb_pnr_monitor_pkg::paired_cycles);
    if (tb_pnr_monitor_pkg::paired_cycles == 0) fail("register file saw no paired read");
    if (tb_pnr_monitor_pkg::same_address != 0) begin
      fail($sformatf("register file: %0d paired reads at the written address",
                     tb_pnr_monitor_pkg::same_address));
    end

    // Transparent March C- on lb over random content, once plain and once
    // with the request and grant handshake
    preload_lb();
    check_lb_content("preload");
    run_program(MODE_TRANSPARENT, NUM_MEMS'(1) << LB_MEM, PROG_TRANSPARENT_CM, "transparent March C- on lb",
                status);
    check_lb_tested("transparent March C-");
    check_lb_content("after transparent March C-");

    infield_run = 1'b1;
    handshakes  = 0;
    tb_pnr_monitor_pkg::lb_guard = 1'b1;
    run_program(MODE_INFIELD, NUM_MEMS'(1) << LB_MEM, PROG_TRANSPARENT_CM,
                "transparent March C- on lb in INFIELD mode", status);
    repeat (4) @(posedge clk);
    infield_run = 1'b0;
    tb_pnr_monitor_pkg::lb_guard = 1'b0;
    check_lb_tested("INFIELD run");
    if (handshakes != 1) fail($sformatf("INFIELD run: %0d grants, expected 1", handshakes));
    if (tb_pnr_monitor_pkg::lb_ungranted != 0) begin
      fail($sformatf("INFIELD run: %0d lb macro accesses without the grant", tb_pnr_monitor_pkg::lb_ungranted));
    end
    reg_read(REG_ERROR, status);
    if (status[ERR_GRANT] !== 1'b0) fail($sformatf("INFIELD run: ERROR %h has GRANT_ERR", status));
    reg_read(REG_GRANT_ERRS, status);
    if (status[7:0] !== '0) fail($sformatf("INFIELD run: GRANT_ERRS %0d", status[7:0]));
    check_lb_content("after the INFIELD run");

    // Repair run with stuck cells in the memory with spares, then a plain re-test
    for (int index = 0; index < STUCK_CELLS; index++) begin
      cmb_macro_repair_pkg::stick(STUCK_WORD[index], STUCK_IO[index], STUCK_VALUE[index]);
    end
    run_program(MODE_REPAIR, '1, PROG_MARCH_CM, "March C- in repair mode", status);
    check_repair();
    run_program(MODE_PLAIN, NUM_MEMS'(1) << SPARE_MEM, PROG_MARCH_CM, "re-test with the soft repair",
                status);

    // Correctable fails on lb, logged with their syndromes and counted
    run_ecc_fault();

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

// Paired-read counter on the register file macro, bound into its model so that it also runs on the netlist
module tb_pnr_pair_monitor (
  input logic       clk,
  input logic       ren,
  input logic       wen,
  input logic [6:0] raddr,
  input logic [6:0] waddr
);
  always @(posedge clk) begin
    if (ren === 1'b1 && wen === 1'b1) begin
      tb_pnr_monitor_pkg::paired_cycles++;
      if (raddr === waddr) tb_pnr_monitor_pkg::same_address++;
    end
  end
endmodule

bind fakeregfile_128x64 tb_pnr_pair_monitor u_pair_monitor (
  .clk  (rclk),
  .ren  (ren_in),
  .wen  (wen_in),
  .raddr(raddr_in),
  .waddr(waddr_in)
);

// Accesses to the lb macro while the guard is on and the grant is low
module tb_pnr_grant_monitor (
  input logic clk,
  input logic ce
);
  always @(posedge clk) begin
    if (tb_pnr_monitor_pkg::lb_guard && ce === 1'b1 && tb_pnr_monitor_pkg::lb_grant !== 1'b1) begin
      tb_pnr_monitor_pkg::lb_ungranted++;
    end
  end
endmodule

bind fakeram7_2048x39 tb_pnr_grant_monitor u_grant_monitor (
  .clk(clk),
  .ce (ce_in)
);
