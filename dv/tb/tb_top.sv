// Top-level testbench of cmb_top, one build per file list
module tb_top;
  timeunit 1ns;
  timeprecision 1ps;

  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_model_dpi_pkg::*;
  import cmb_tb_grant_pkg::*;

  // 425 MHz
  localparam real CLK_HALF = 1.1765;

  // Register map
  localparam logic [REG_ADDR_W-1:0] REG_ID             = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL           = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS         = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_ERROR          = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_MODE           = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_BUDGET         = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_SEL       = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_EN         = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS     = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_CYCLES_LO      = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_CYCLES_HI      = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_SESSIONS       = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_GROUP_FAIL     = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_PERIOD         = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_TIMER_RUNS     = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_TIMER_OVERRUNS = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] REG_MEM_EN         = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA0      = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA1      = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_DATA2      = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_STATUS     = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_POP        = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_GRANT_TIMEOUT  = 12'h074;
  localparam logic [REG_ADDR_W-1:0] REG_GRANT_ERRS     = 12'h078;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_SEL     = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_STATUS  = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_COLFAIL = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_PULSE     = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_STATUS    = 12'h0C4;
  localparam logic [REG_ADDR_W-1:0] REG_PROG_RAM       = 12'h400;

  localparam logic [31:0] ID_VALUE = 32'h434D_0100;

  // STATUS, ERROR and CTRL bits
  localparam int ST_BUSY = 0, ST_DONE = 1, ST_PAUSED = 2, ST_ABORTED = 3, ST_PASS = 4;
  localparam int ST_FAIL = 5, ST_LOG_FULL = 6, ST_REPAIR_READY = 7, ST_FUSE_BUSY = 8;
  localparam int ST_ERROR = 9;
  localparam int LOG_DRAINED = 8, LOG_IS_FULL = 9;
  localparam int ERR_PROG = 0, ERR_BUDGET = 1, ERR_NOT_READY = 2, ERR_CMD = 3;
  localparam int ERR_BURN = 4, ERR_IMAGE = 5, ERR_MODE = 6, ERR_GRANT = 7;
  localparam int MODE_REPAIR = 4, MODE_TRANSPARENT = 5, MODE_INFIELD = 6;
  localparam int RS_GRANT_TIMEOUT = 8, RS_GRANT_LOST = 9;
  localparam logic [31:0] CMD_START = 32'h01, CMD_ABORT = 32'h02, CMD_PAUSE = 32'h04;
  localparam logic [31:0] CMD_RESUME = 32'h08, CMD_CONTINUE = 32'h10, CMD_BURN = 32'h20;

  localparam logic [NUM_MEMS-1:0] ALL_MEMS = '1;

  function automatic int unsigned type_of(input int unsigned mem);
    return mem_type(mem / NUM_COLLARS, mem % NUM_COLLARS);
  endfunction

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  logic   check_en = 1'b0;

  always #(CLK_HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic                                     tck;
  logic                                     trst_n;
  logic                                     tms;
  logic                                     tdi;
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
  logic [31:0]                              efuse_rdata;
  logic                                     efuse_pgm;
  logic [4:0]                               efuse_bit;
  wire  [NUM_MEMS-1:0]                      func_rd_en;
  wire  [NUM_MEMS-1:0][ADDR_W-1:0]          func_rd_addr;
  wire  [NUM_MEMS-1:0]                      func_wr_en;
  wire  [NUM_MEMS-1:0][ADDR_W-1:0]          func_wr_addr;
  wire  [NUM_MEMS-1:0][DATA_W-1:0]          func_wr_data;
  wire  [NUM_MEMS-1:0][MASK_W-1:0]          func_wr_mask;
  wire  [NUM_MEMS-1:0][DATA_W-1:0]          func_rd_data;
  wire  [NUM_MEMS-1:0]                      mem_test;
  wire  [NUM_MEMS-1:0]                      mem_req;
  wire  [NUM_MEMS-1:0]                      mem_grant;
  wire  [NUM_MEMS-1:0]                      mem_rd_en;
  wire  [NUM_MEMS-1:0][ADDR_W-1:0]          mem_rd_addr;
  wire  [NUM_MEMS-1:0]                      mem_wr_en;
  wire  [NUM_MEMS-1:0][ADDR_W-1:0]          mem_wr_addr;
  wire  [NUM_MEMS-1:0][DATA_W-1:0]          mem_wr_data;
  wire  [NUM_MEMS-1:0][MASK_W-1:0]          mem_wr_mask;
  wire  [NUM_MEMS-1:0][DATA_W-1:0]          mem_rd_data;
  wire  [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0]  mem_rep_row_en;
  wire  [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rep_row;
  wire  [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0]  mem_rep_col_en;
  wire  [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0][IO_W-1:0] mem_rep_col_io;

  cmb_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .tck           (tck),
    .trst_n        (trst_n),
    .tms           (tms),
    .tdi           (tdi),
    .tdo           (tdo),
    .tdo_en        (tdo_en),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .irq           (irq),
    .repair_ready  (repair_ready),
    .efuse_addr    (efuse_addr),
    .efuse_rd      (efuse_rd),
    .efuse_rdata   (efuse_rdata),
    .efuse_pgm     (efuse_pgm),
    .efuse_bit     (efuse_bit),
    .func_rd_en    (func_rd_en),
    .func_rd_addr  (func_rd_addr),
    .func_wr_en    (func_wr_en),
    .func_wr_addr  (func_wr_addr),
    .func_wr_data  (func_wr_data),
    .func_wr_mask  (func_wr_mask),
    .func_rd_data  (func_rd_data),
    .mem_test      (mem_test),
    .mem_req       (mem_req),
    .mem_grant     (mem_grant),
    .mem_rd_en     (mem_rd_en),
    .mem_rd_addr   (mem_rd_addr),
    .mem_wr_en     (mem_wr_en),
    .mem_wr_addr   (mem_wr_addr),
    .mem_wr_data   (mem_wr_data),
    .mem_wr_mask   (mem_wr_mask),
    .mem_rd_data   (mem_rd_data),
    .mem_rep_row_en(mem_rep_row_en),
    .mem_rep_row   (mem_rep_row),
    .mem_rep_col_en(mem_rep_col_en),
    .mem_rep_col_io(mem_rep_col_io)
  );

  // Host drivers
  cmb_tb_jtag jtag (
    .tck   (tck),
    .trst_n(trst_n),
    .tms   (tms),
    .tdi   (tdi),
    .tdo   (tdo),
    .tdo_en(tdo_en)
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

  // eFuse array
  cmb_tb_efuse efuse (
    .clk        (clk),
    .rst_n      (rst_n),
    .check_en   (check_en),
    .efuse_addr (efuse_addr),
    .efuse_rd   (efuse_rd),
    .efuse_rdata(efuse_rdata),
    .efuse_pgm  (efuse_pgm),
    .efuse_bit  (efuse_bit)
  );

  // Per-memory state seen by the tests
  logic                     monitor_arm = 1'b0;
  logic [NUM_MEMS-1:0]      monitor_enabled = '0;
  logic                     monitor_faulty = 1'b0;
  logic                     monitor_repeats = 1'b0;
  logic                     monitor_quiet = 1'b0;
  bit                       func_random = 1'b0;
  int                       storage_epoch = 0;
  bit                       soft_poke [NUM_MEMS];
  repair_t                  soft_poke_value [NUM_MEMS];
  int                       op_seen [NUM_MEMS];
  int                       op_expected [NUM_MEMS];
  int                       monitor_errors [NUM_MEMS];
  int                       sram_errors [NUM_MEMS];
  bit                       seen_fail [NUM_MEMS];
  bit [DATA_W-1:0]          seen_col_fail [NUM_MEMS];
  bit [DATA_W-1:0]          seen_signature [NUM_MEMS];
  longint                   first_op_cycle [NUM_MEMS];
  longint                   last_op_cycle [NUM_MEMS];
  longint                   test_mode_cycles [NUM_MEMS];
  logic                     tb_repair_mode = 1'b0;
  int                       tb_max_passes = 3;
  int                       ra_passes [NUM_MEMS];
  bit                       ra_repaired [NUM_MEMS];
  bit                       ra_unrepairable [NUM_MEMS];
  bit                       ra_pass_open [NUM_MEMS];
  bit [67:0]                ra_repair [NUM_MEMS];

  // Bad cells in the macro models' spares: one request at a time, mem -1 clears every spare
  typedef struct {
    int mem;
    bit column_spare;
    int spare;
    int position;
    int column;
    int io;
    bit value;
  } spare_cell_t;
  spare_cell_t spare_request;
  event        spare_event;
  int                       fail_reads [NUM_MEMS];
  longint                   fail_cycle [NUM_MEMS];

  // MODE as last written and accepted, back to its reset value in a system reset
  logic [31:0]              tb_mode = 32'h0000_0300;
  logic                     monitor_exact_gaps = 1'b0;
  logic [NUM_MEMS-1:0]      monitor_released = '0;
  int                       released_ops [NUM_MEMS];

  // Grant model settings per memory (see cmb_tb_grant); a new epoch re-arms every model
  grant_behaviour_e         grant_behaviour [NUM_MEMS];
  int                       grant_delay [NUM_MEMS];
  int                       grant_param [NUM_MEMS];
  int                       grant_seed = 1;
  int                       grant_epoch = 0;
  logic [NUM_MEMS-1:0]      grant_functional_check = '1;
  logic [1:0]               grant_result_expected [NUM_MEMS];

  initial begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      grant_behaviour[m] = GRANT_PROMPT;
      grant_delay[m]     = 2;
      grant_param[m]     = 4;
      grant_result_expected[m] = 2'b00;
    end
  end

  // Content requests to the macro models: seed, snapshot or check, one memory or all (mem -1)
  typedef enum int {
    CONTENT_SEED     = 0,
    CONTENT_SNAPSHOT = 1,
    CONTENT_CHECK    = 2
  } content_action_e;

  typedef struct {
    int              mem;
    content_action_e action;
    int              seed;
    logic [NUM_MEMS-1:0] against_model;
  } content_request_t;

  content_request_t content_request;
  string            content_what = "";
  event             content_event;
  int               content_answers = 0;
  int               content_differ [NUM_MEMS];

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned TYPE = mem_type(m / NUM_COLLARS, m % NUM_COLLARS);
    localparam mem_type_t   KIND = MEM_TYPES[TYPE];

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [DATA_W-1:0] wr_data;
    logic [MASK_W-1:0] wr_mask;

    assign func_rd_en[m]   = rd_en;
    assign func_rd_addr[m] = rd_addr;
    assign func_wr_en[m]   = wr_en;
    assign func_wr_addr[m] = wr_addr;
    assign func_wr_data[m] = wr_data;
    assign func_wr_mask[m] = wr_mask;

    // Functional traffic: idle, or random within the macro's rules
    always @(posedge clk) begin
      logic read;
      logic write;
      read  = func_random && rst_n && ($urandom_range(3) == 0);
      write = func_random && rst_n && ($urandom_range(3) == 0);
      if (KIND.kind != MEM_1R1W && read && write) write = 1'b0;
      rd_en   <= read;
      wr_en   <= write;
      rd_addr <= ADDR_W'($urandom_range(KIND.depth - 1));
      wr_addr <= ADDR_W'($urandom_range(KIND.depth - 1));
      for (int word = 0; word < DATA_W / 32; word++) wr_data[word*32 +: 32] <= $urandom;
      wr_mask <= $urandom;
    end

    cmb_tb_grant #(
      .MEM(m)
    ) grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (mem_req[m]),
      .grant    (mem_grant[m]),
      .behaviour(grant_behaviour[m]),
      .delay    (grant_delay[m]),
      .param    (grant_param[m]),
      .seed     (grant_seed),
      .epoch    (grant_epoch)
    );

    cmb_tb_sram #(
      .MEM (m),
      .TYPE(TYPE)
    ) sram (
      .clk       (clk),
      .check_en  (check_en && rst_n),
      .test_mode (mem_test[m]),
      .cycle     (cycle),
      .rd_en     (mem_rd_en[m]),
      .rd_addr   (mem_rd_addr[m]),
      .wr_en     (mem_wr_en[m]),
      .wr_addr   (mem_wr_addr[m]),
      .wr_data   (mem_wr_data[m]),
      .wr_mask   (mem_wr_mask[m]),
      .rd_data   (mem_rd_data[m]),
      .epoch     (storage_epoch),
      .rep_row_en(mem_rep_row_en[m]),
      .rep_row   (mem_rep_row[m]),
      .rep_col_en(mem_rep_col_en[m]),
      .rep_col_io(mem_rep_col_io[m])
    );

    cmb_tb_op_monitor #(
      .MEM (m),
      .TYPE(TYPE)
    ) monitor (
      .clk         (clk),
      .cycle       (cycle),
      .rst_n       (rst_n),
      .check_en    (check_en),
      .arm         (monitor_arm),
      .enabled     (monitor_enabled[m]),
      .faulty      (monitor_faulty),
      .repeats     (monitor_repeats),
      .quiet       (monitor_quiet),
      .transparent (tb_mode[MODE_TRANSPARENT]),
      .exact_gaps  (monitor_exact_gaps),
      .released    (monitor_released[m]),
      .func_rd_en  (func_rd_en[m]),
      .func_rd_addr(func_rd_addr[m]),
      .func_wr_en  (func_wr_en[m]),
      .func_wr_addr(func_wr_addr[m]),
      .func_wr_data(func_wr_data[m]),
      .func_wr_mask(func_wr_mask[m]),
      .func_rd_data(func_rd_data[m]),
      .mem_test    (mem_test[m]),
      .mem_rd_en   (mem_rd_en[m]),
      .mem_rd_addr (mem_rd_addr[m]),
      .mem_wr_en   (mem_wr_en[m]),
      .mem_wr_addr (mem_wr_addr[m]),
      .mem_wr_data (mem_wr_data[m]),
      .mem_wr_mask (mem_wr_mask[m]),
      .mem_rd_data (mem_rd_data[m]),
      .seen        (op_seen[m]),
      .expected    (op_expected[m]),
      .errors      (monitor_errors[m]),
      .read_fail   (seen_fail[m]),
      .col_fail    (seen_col_fail[m]),
      .first_cycle (first_op_cycle[m]),
      .last_cycle  (last_op_cycle[m]),
      .test_cycles (test_mode_cycles[m]),
      .released_ops(released_ops[m]),
      .rep_row_en  (mem_rep_row_en[m]),
      .rep_row     (mem_rep_row[m]),
      .rep_col_en  (mem_rep_col_en[m]),
      .rep_col_io  (mem_rep_col_io[m]),
      .repair_mode (tb_repair_mode),
      .max_passes  (tb_max_passes),
      .passes      (ra_passes[m]),
      .repaired    (ra_repaired[m]),
      .unrepairable(ra_unrepairable[m]),
      .pass_open   (ra_pass_open[m]),
      .repair      (ra_repair[m]),
      .fail_reads  (fail_reads[m]),
      .fail_cycle  (fail_cycle[m]),
      .signature   (seen_signature[m])
    );

    assign sram_errors[m] = sram.errors;

    always @(content_event) begin
      if (content_request.mem < 0 || content_request.mem == m) begin
        content_differ[m] = 0;
        case (content_request.action)
          CONTENT_SEED:     sram.content_seed(content_request.seed);
          CONTENT_SNAPSHOT: sram.snapshot_take();
          default: begin
            content_differ[m] = sram.content_check(content_request.against_model[m], content_what);
          end
        endcase
        content_answers++;
      end
    end

    always @(spare_event) begin
      if (spare_request.mem < 0) begin
        sram.clear_spares();
      end else if (spare_request.mem == m && spare_request.column_spare) begin
        sram.bad_spare_col_cell(spare_request.spare, spare_request.position, spare_request.column,
                                spare_request.value);
      end else if (spare_request.mem == m) begin
        sram.bad_spare_row_cell(spare_request.spare, spare_request.column, spare_request.io,
                                spare_request.value);
      end
    end

    // Soft repair stand-in for the fuse tests: a value written to the repair
    // register through its soft-load port for one clock edge
    if (KIND.spare_rows + KIND.spare_cols > 0) begin : g_soft
      always @(negedge clk) begin
        if (soft_poke[m]) begin
          force dut.g_group[m / NUM_COLLARS].u_group.g_collar[m % NUM_COLLARS].g_sram.u_collar.u_repair.g_repair.u_repair_reg.soft_value = soft_poke_value[m];
          force dut.g_group[m / NUM_COLLARS].u_group.g_collar[m % NUM_COLLARS].g_sram.u_collar.u_repair.g_repair.u_repair_reg.soft_load = 1'b1;
          @(negedge clk);
          release dut.g_group[m / NUM_COLLARS].u_group.g_collar[m % NUM_COLLARS].g_sram.u_collar.u_repair.g_repair.u_repair_reg.soft_load;
          release dut.g_group[m / NUM_COLLARS].u_group.g_collar[m % NUM_COLLARS].g_sram.u_collar.u_repair.g_repair.u_repair_reg.soft_value;
          soft_poke[m] = 1'b0;
        end
      end
    end
  end

  // Checks on every cycle
  int     tb_errors = 0;
  int     budget_shadow = 16'hFFFF;
  int     budget_peak = 0;
  int     reset_edges = 0;
  longint reset_release_cycle = -1;
  longint repair_ready_cycle = -1;

  function automatic void fail(input string message);
    tb_errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Types charged their paired weight under the program of the last set-up, found again
  // whenever a memory enters or leaves test mode
  bit                  charge_paired [NUM_TYPES];
  logic [NUM_MEMS-1:0] charge_mem_test = '0;

  always @(posedge clk) begin
    int weight;

    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (reset_edges > 1 && pready !== 1'b0) fail("pready high during system reset");
    if (reset_edges > 1 && repair_ready !== 1'b0) fail("repair_ready high during system reset");

    if (rst_n && reset_release_cycle < 0) reset_release_cycle = cycle;
    if (!rst_n) tb_mode = 32'h0000_0300;
    if (!rst_n) begin
      reset_release_cycle = -1;
      repair_ready_cycle  = -1;
    end
    if (rst_n && repair_ready === 1'b1 && repair_ready_cycle < 0) repair_ready_cycle = cycle;

    if (check_en && rst_n) begin
      if ($isunknown({pready, irq, repair_ready, tdo_en})) fail("unknown control output");

      // Power budget: every memory in test mode counts its type's charged weight
      if (mem_test !== charge_mem_test) begin
        for (int t = 0; t < NUM_TYPES; t++) charge_paired[t] = type_charged_paired(t);
        charge_mem_test = mem_test;
      end
      weight = 0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (mem_test[m] === 1'b1) weight += type_weight(type_of(m), charge_paired[type_of(m)]);
      end
      if (weight > budget_peak) budget_peak = weight;
      if (weight > budget_shadow) begin
        fail($sformatf("memories in test mode weigh %0d, budget %0d", weight, budget_shadow));
      end
    end
  end

  // Watchdog
  longint watchdog_limit = 3_000_000;

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Test selection
  int test_seed = 1;
  int test_claims = 0;
  bit test_go = 1'b0;

  function automatic string plusarg_test();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    return name;
  endfunction

  // Test bodies and their helpers
  `include "tests/cmb_tb_tests.svh"

  // A two-port type that takes part in a march element with pair set and a write among its
  // ops is charged its paired weight; program 11 pairs every two-port type
  function automatic bit type_charged_paired(input int unsigned type_id);
    if (!is_two_port(type_id)) return 1'b0;
    if (launch_prog_sel == int'(PROG_TWO_PORT)) return 1'b1;
    if (launch_prog_sel != 0) return 1'b0;
    for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
      elem_t elem;
      logic  has_mask;
      logic  has_write;
      elem = program_elems[e];
      if (elem.kind == KIND_END) break;
      if (elem.kind != KIND_MARCH || elem.pair == PAIR_OFF) continue;
      has_mask  = 1'b0;
      has_write = 1'b0;
      for (int k = 0; k < int'(elem.op_count) && k < MAX_OPS; k++) begin
        has_mask  |= elem.ops[k].mask;
        has_write |= elem.ops[k].write;
      end
      if (has_write && elem_takes_part(type_id, elem.intra, elem.intra_invert, has_mask,
                                       elem.signature)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    void'($urandom(test_seed));
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) begin
    end
    $display("tb_top: test '%s' seed %0d, %0d memories in %0d groups", plusarg_test(), test_seed,
             NUM_MEMS, NUM_GROUPS);
    // Reset falls just after time 0 so that its asynchronous assertion is seen
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
    if (test_claims != 1) begin
      fail($sformatf("unknown test '%s'", plusarg_test()));
      finish_test();
    end
    test_go = 1'b1;
  end

endmodule
