// Request and grant handshake of an SRAM and a ROM collar: stale, late, missing and dropped
// grants, an ABORT while waiting, INFIELD clear, and a re-test that times out
module tb_collar_grant;
  import cmb_pkg::*;

  localparam int unsigned TYPE = TYPE_TF;
  localparam int unsigned DEPTH = MEM_TYPES[TYPE].depth;

  // ROM test type ra (48 x 24) with a golden value that no read stream of this bench gives
  localparam int unsigned ROM_TYPE = TYPE_RA;
  localparam int unsigned ROM_WIDTH = MEM_TYPES[ROM_TYPE].width;
  localparam logic [DATA_W-1:0] ROM_SEED = (DATA_W'(1) << ROM_WIDTH) - DATA_W'(1);
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned TRACE = 4096;

  typedef struct packed {
    logic test_en;
    logic req;
    logic grant;
    logic test_mode;
    logic wait_flag;
    logic event_flag;
    logic pins;
    logic rom_record;
  } sample_t;

  logic        clk;
  logic        rst_n;
  logic        test_mode;
  logic        mem_req;
  logic        mem_grant;
  logic        rom_test_mode;
  logic        rom_req;
  logic        rom_grant;
  logic        repair_mode;
  int unsigned cycle;
  int          errors;
  sample_t     trace    [TRACE];

  cmb_op_if op_bus ();
  cmb_mem_if func_bus ();
  cmb_mem_if mem_bus ();
  cmb_fail_if fail_bus ();

  cmb_op_if rom_bus ();
  cmb_mem_if rom_func_bus ();
  cmb_mem_if rom_mem_bus ();
  cmb_fail_if rom_fail_bus ();

  cmb_collar #(
      .TYPE(TYPE)
  ) u_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (op_bus.collar),
      .func        (func_bus.slave),
      .mem         (mem_bus.master),
      .fail        (fail_bus.collar),
      .test_mode   (test_mode),
      .mem_req     (mem_req),
      .mem_grant   (mem_grant),
      .chain_update(1'b0),
      .chain_value ('0),
      .repair_value()
  );

  cmb_rom_collar #(
      .TYPE  (ROM_TYPE),
      .GOLDEN('0)
  ) u_rom_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (rom_bus.collar),
      .func        (rom_func_bus.slave),
      .mem         (rom_mem_bus.master),
      .fail        (rom_fail_bus.collar),
      .test_mode   (rom_test_mode),
      .mem_req     (rom_req),
      .mem_grant   (rom_grant),
      .chain_update(1'b0),
      .chain_value ('0),
      .repair_value()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  assign func_bus.rd_en      = 1'b0;
  assign func_bus.rd_addr    = '0;
  assign func_bus.wr_en      = 1'b0;
  assign func_bus.wr_addr    = '0;
  assign func_bus.wr_data    = '0;
  assign func_bus.wr_mask    = '0;
  assign func_bus.rep_row_en = '0;
  assign func_bus.rep_row    = '0;
  assign func_bus.rep_col_en = '0;
  assign func_bus.rep_col_io = '0;
  assign mem_bus.rd_data     = '0;
  assign fail_bus.diag_mode  = DIAG_FULL_LOG;
  assign fail_bus.pop        = fail_bus.valid;

  assign op_bus.transparent  = 1'b0;
  assign op_bus.golden       = 1'b0;
  assign op_bus.session      = '0;
  assign op_bus.repair_mode  = repair_mode;
  assign op_bus.max_passes   = PASS_W'(3);

  assign rom_func_bus.rd_en      = 1'b0;
  assign rom_func_bus.rd_addr    = '0;
  assign rom_func_bus.wr_en      = 1'b0;
  assign rom_func_bus.wr_addr    = '0;
  assign rom_func_bus.wr_data    = '0;
  assign rom_func_bus.wr_mask    = '0;
  assign rom_func_bus.rep_row_en = '0;
  assign rom_func_bus.rep_row    = '0;
  assign rom_func_bus.rep_col_en = '0;
  assign rom_func_bus.rep_col_io = '0;
  assign rom_mem_bus.rd_data     = '0;
  assign rom_fail_bus.diag_mode  = DIAG_FULL_LOG;
  assign rom_fail_bus.pop        = rom_fail_bus.valid;

  // The ROM runs the same launches as a signature element, with a verdict due
  always_comb begin
    rom_bus.desc           = op_bus.desc;
    rom_bus.desc.signature = 1'b1;
  end

  assign rom_bus.op           = op_bus.op;
  assign rom_bus.desc_valid   = op_bus.desc_valid;
  assign rom_bus.test_en      = op_bus.test_en;
  assign rom_bus.session      = op_bus.session;
  assign rom_bus.clear        = op_bus.clear;
  assign rom_bus.aborting     = op_bus.aborting;
  assign rom_bus.repair_mode  = op_bus.repair_mode;
  assign rom_bus.max_passes   = op_bus.max_passes;
  assign rom_bus.golden       = 1'b1;
  assign rom_bus.transparent  = 1'b0;
  assign rom_bus.infield      = op_bus.infield;
  assign rom_bus.grant_expire = op_bus.grant_expire;

  // Trace: entry c holds the values during cycle c
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
    if (cycle < TRACE) begin
      trace[cycle] <= '{
          test_en: op_bus.test_en,
          req: mem_req,
          grant: mem_grant,
          test_mode: test_mode,
          wait_flag: op_bus.grant_wait,
          event_flag: op_bus.grant_event,
          pins: mem_bus.rd_en || mem_bus.wr_en,
          rom_record: rom_fail_bus.valid
      };
    end
  end

  function automatic void report(input string message);
    if (errors < MAX_REPORTS) $error("%s", message);
    errors++;
  endfunction

  // First cycle from start on where the sample matches, or -1
  function automatic int first_cycle(input int from, input int to, input int what);
    for (int c = from; c < to; c++) begin
      case (what)
        0: if (!trace[c].grant) return c;
        1: if (trace[c].req && trace[c].grant) return c;
        2: if (trace[c].req && !trace[c-1].req) return c;
        3: if (trace[c].test_mode && !trace[c-1].test_mode) return c;
        4: if (!trace[c].req && trace[c-1].req) return c;
        5: if (!trace[c].test_mode && trace[c-1].test_mode) return c;
        default: ;
      endcase
    end
    return -1;
  endfunction

  function automatic int events(input int from, input int to);
    int count;
    count = 0;
    for (int c = from; c < to; c++) count += int'(trace[c].event_flag);
    return count;
  endfunction

  function automatic int rom_records(input int from, input int to);
    int count;
    count = 0;
    for (int c = from; c < to; c++) count += int'(trace[c].rom_record);
    return count;
  endfunction

  // Functional side: the grant follows the request after a delay, or as a scenario asks
  typedef enum int {
    PROMPT,
    STALE,
    NEVER,
    DROPPED
  } side_e;

  side_e       side;
  logic        rom_never;
  int          delay;
  int          drop_after;
  logic  [1:0] requests;
  logic  [1:0] grants;
  int          stale_left   [2];
  int          held         [2];

  assign requests  = {rom_req, mem_req};
  assign mem_grant = grants[0];
  assign rom_grant = grants[1];

  // Channel 0 is the SRAM's and channel 1 the ROM's. A stale grant stays high for the cycles
  // that make_stale gives, then the channel acts as a prompt one.
  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (!rst_n) begin
        grants[k] <= 1'b0;
        held[k] = 0;
        stale_left[k] = 0;
      end else if (side == NEVER || (k == 1 && rom_never)) begin
        grants[k] <= 1'b0;
      end else if (side == STALE && stale_left[k] > 0) begin
        grants[k] <= 1'b1;
        stale_left[k]--;
      end else if (!requests[k]) begin
        grants[k] <= 1'b0;
        held[k] = 0;
      end else begin
        held[k]++;
        if (held[k] > delay) grants[k] <= 1'b1;
        if (side == DROPPED && held[k] > delay + drop_after) grants[k] <= 1'b0;
      end
    end
  end

  task automatic make_stale(input int cycles);
    stale_left[0] = cycles;
    stale_left[1] = cycles;
    side = STALE;
  endtask

  // One read pass over the depth once the collar no longer waits, or after the deadline
  task automatic launch_and_run(input logic infield, input int expire_after, input logic abort,
                                output int launch_cycle, output int expire_cycle,
                                output int end_cycle, input logic fresh = 1'b1);
    desc_t    desc;
    op_word_t word;
    int       waited;
    op_bus.infield <= infield;
    @(posedge clk);
    op_bus.clear <= fresh;
    @(posedge clk);
    op_bus.clear <= 1'b0;
    desc        = '0;
    desc.order  = ORDER_UP;
    desc.bg_set = BG_SOLID;
    op_bus.desc       <= desc;
    op_bus.desc_valid <= 1'b1;
    @(posedge clk);
    op_bus.desc_valid <= 1'b0;
    op_bus.test_en    <= 1'b1;
    launch_cycle = cycle + 1;
    expire_cycle = -1;
    waited       = 0;
    @(posedge clk);
    // The group's grant_wait reaches the context through registers, so allow a few cycles
    while ((op_bus.grant_wait || rom_bus.grant_wait || waited < 4) &&
           !(abort && waited == expire_after)) begin
      if (waited == expire_after) begin
        op_bus.grant_expire <= 1'b1;
        expire_cycle = cycle + 1;
      end
      waited++;
      @(posedge clk);
    end
    if (abort) begin
      op_bus.aborting <= 1'b1;
      expire_cycle = cycle + 1;
      repeat (3) @(posedge clk);
    end else begin
      for (int step = 0; step < DEPTH; step++) begin
        word          = '0;
        word.valid    = 1'b1;
        word.first    = (step == 0);
        word.lead     = 1'b1;
        word.last     = 1'b1;
        op_bus.op <= word;
        @(posedge clk);
      end
      op_bus.op <= '0;
    end
    op_bus.test_en <= 1'b0;
    repeat (16) @(posedge clk);
    end_cycle = cycle;
    op_bus.grant_expire <= 1'b0;
    op_bus.aborting     <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // The grant is sampled low before the request rises, and the macro is taken a cycle after the
  // first sample with request and grant high
  task automatic check_take(input string what, input int launch_cycle, input int end_cycle);
    int low;
    int rise;
    int both;
    int take;
    low  = first_cycle(launch_cycle, end_cycle, 0);
    rise = first_cycle(launch_cycle, end_cycle, 2);
    both = first_cycle(launch_cycle, end_cycle, 1);
    take = first_cycle(launch_cycle, end_cycle, 3);
    if (low < 0 || rise != low + 1) begin
      report($sformatf("%s: grant low in %0d, request rose in %0d", what, low, rise));
    end
    if (both < 0 || take != both + 1) begin
      report($sformatf("%s: request and grant high in %0d, macro taken in %0d", what, both, take));
    end
  endtask

  // The request falls in the cycle in which the macro is given back
  task automatic check_release(input string what, input int launch_cycle, input int end_cycle);
    int fall;
    int free;
    fall = first_cycle(launch_cycle + 1, end_cycle, 4);
    free = first_cycle(launch_cycle + 1, end_cycle, 5);
    if (fall < 0 || fall != free) begin
      report($sformatf("%s: request fell in %0d, macro given back in %0d", what, fall, free));
    end
  endtask

  task automatic check_results(input string what, input logic tested, input logic timeout,
                               input logic lost, input int event_count, input int from,
                               input int to);
    if (op_bus.result.tested !== tested || op_bus.result.grant_timeout !== timeout ||
        op_bus.result.grant_lost !== lost) begin
      report($sformatf("%s: tested %b timeout %b lost %b, expected %b %b %b", what,
                       op_bus.result.tested, op_bus.result.grant_timeout, op_bus.result.grant_lost,
                       tested, timeout, lost));
    end
    if (events(from, to) != event_count) begin
      report($sformatf("%s: %0d grant events, expected %0d", what, events(from, to), event_count));
    end
    if (op_bus.fail) report($sformatf("%s: FAIL set", what));
  endtask

  // The golden value never matches, so a ROM that took its macro fails its verdict with one
  // record, and one that did not keeps its seed and makes neither
  task automatic check_rom(input string what, input logic tested, input logic timeout,
                           input logic lost, input int from, input int to);
    logic        verdict;
    logic [DATA_W-1:0] signature;
    verdict = tested;
    if (rom_bus.result.tested !== tested || rom_bus.result.grant_timeout !== timeout ||
        rom_bus.result.grant_lost !== lost) begin
      report($sformatf("%s: ROM tested %b timeout %b lost %b, expected %b %b %b", what,
                       rom_bus.result.tested, rom_bus.result.grant_timeout,
                       rom_bus.result.grant_lost, tested, timeout, lost));
    end
    if (rom_bus.result.fail !== verdict || rom_bus.fail !== verdict) begin
      report($sformatf("%s: ROM FAIL %b, expected %b", what, rom_bus.result.fail, verdict));
    end
    if (rom_bus.result.unrepairable !== (verdict && repair_mode)) begin
      report($sformatf("%s: ROM UNREPAIRABLE %b", what, rom_bus.result.unrepairable));
    end
    if (rom_records(from, to) != int'(verdict)) begin
      report($sformatf("%s: %0d ROM records, expected %0d", what, rom_records(from, to),
                       int'(verdict)));
    end
    signature = rom_bus.result.col_fail;
    if (!tested && signature !== ROM_SEED) begin
      report($sformatf("%s: ROM signature %h, expected the seed", what, signature));
    end
  endtask

  task automatic check_repair(input string what, input logic [PASS_W-1:0] passes,
                              input logic repaired);
    if (op_bus.result.passes !== passes || op_bus.result.repaired !== repaired ||
        op_bus.result.unrepairable !== 1'b0 || op_bus.retest !== 1'b0) begin
      report($sformatf("%s: passes %0d REPAIRED %b UNREPAIRABLE %b retest %b, expected %0d %b 0 0",
                       what, op_bus.result.passes, op_bus.result.repaired,
                       op_bus.result.unrepairable, op_bus.retest, passes, repaired));
    end
  endtask

  initial begin
    int launch_cycle;
    int expire_cycle;
    int end_cycle;
    int pins;

    errors              = 0;
    cycle               = 0;
    side                = PROMPT;
    rom_never           = 1'b0;
    repair_mode         = 1'b0;
    delay               = 2;
    drop_after          = 5;
    rst_n               = 1'b0;
    op_bus.op           = '0;
    op_bus.desc         = '0;
    op_bus.desc_valid   = 1'b0;
    op_bus.test_en      = 1'b0;
    op_bus.clear        = 1'b0;
    op_bus.aborting     = 1'b0;
    op_bus.infield      = 1'b0;
    op_bus.grant_expire = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Stale grant: high from before the launch, low 6 cycles later, then a prompt handshake
    make_stale(10);
    repeat (4) @(posedge clk);
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    if (first_cycle(launch_cycle, end_cycle, 0) <= launch_cycle) report("stale: grant not high at launch");
    check_take("stale", launch_cycle, end_cycle);
    check_release("stale", launch_cycle, end_cycle);
    check_results("stale", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);
    check_rom("stale", 1'b1, 1'b0, 1'b0, launch_cycle, end_cycle);

    // Late grant, 40 cycles after the request
    side  = PROMPT;
    delay = 40;
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    check_take("late", launch_cycle, end_cycle);
    check_release("late", launch_cycle, end_cycle);
    check_results("late", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);
    check_rom("late", 1'b1, 1'b0, 1'b0, launch_cycle, end_cycle);

    // No grant: the deadline drops the request, and the pass after it reaches no pin
    side = NEVER;
    launch_and_run(1'b1, 20, 1'b0, launch_cycle, expire_cycle, end_cycle);
    if (trace[expire_cycle].req !== 1'b1 || trace[expire_cycle+1].req !== 1'b0) begin
      report($sformatf("never: request %b in the deadline cycle %0d and %b after it",
                       trace[expire_cycle].req, expire_cycle, trace[expire_cycle+1].req));
    end
    if (trace[expire_cycle+1].wait_flag !== 1'b0 || trace[expire_cycle].wait_flag !== 1'b1) begin
      report("never: grant_wait not dropped at the deadline");
    end
    pins = 0;
    for (int c = launch_cycle; c < end_cycle; c++) pins += int'(trace[c].pins || trace[c].test_mode);
    if (pins != 0) report($sformatf("never: %0d cycles of test mode or pins", pins));
    check_results("never", 1'b0, 1'b1, 1'b0, 1, launch_cycle, end_cycle);
    check_rom("never", 1'b0, 1'b1, 1'b0, launch_cycle, end_cycle);

    // Grant dropped 5 cycles after it rose, while the macro is taken
    side       = DROPPED;
    delay      = 2;
    drop_after = 5;
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    check_take("dropped", launch_cycle, end_cycle);
    check_release("dropped", launch_cycle, end_cycle);
    check_results("dropped", 1'b1, 1'b0, 1'b1, 1, launch_cycle, end_cycle);
    check_rom("dropped", 1'b1, 1'b0, 1'b1, launch_cycle, end_cycle);

    // ABORT while waiting: the request falls with neither flag
    side = NEVER;
    launch_and_run(1'b1, 10, 1'b1, launch_cycle, expire_cycle, end_cycle);
    if (trace[expire_cycle].req !== 1'b1 || trace[expire_cycle+1].req !== 1'b0) begin
      report("abort: request not dropped in the cycle after the ABORT");
    end
    check_results("abort", 1'b0, 1'b0, 1'b0, 0, launch_cycle, end_cycle);
    check_rom("abort", 1'b0, 1'b0, 1'b0, launch_cycle, end_cycle);

    // INFIELD clear: the request stays low, a high grant is ignored, the macro is taken at launch
    make_stale(1000);
    launch_and_run(1'b0, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    for (int c = launch_cycle; c < end_cycle; c++) begin
      if (trace[c].req || trace[c].wait_flag) report($sformatf("infield clear: request or wait in %0d", c));
    end
    if (first_cycle(launch_cycle, end_cycle, 3) != launch_cycle + 1) report("infield clear: macro not taken after the launch");
    check_results("infield clear", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);
    check_rom("infield clear", 1'b1, 1'b0, 1'b0, launch_cycle, end_cycle);

    // Repair mode: pass 1 is clean on the SRAM while the ROM times out, pass 2 times out on
    // both, and pass 3 is clean again. A pass that never took its macro gives neither REPAIRED
    // nor UNREPAIRABLE and no re-test, while the clean pass 3 is REPAIRED.
    repair_mode = 1'b1;
    side        = PROMPT;
    rom_never   = 1'b1;
    launch_and_run(1'b1, 20, 1'b0, launch_cycle, expire_cycle, end_cycle);
    check_results("re-test pass 1", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);
    check_repair("re-test pass 1", PASS_W'(1), 1'b0);
    check_rom("re-test pass 1", 1'b0, 1'b1, 1'b0, launch_cycle, end_cycle);

    side = NEVER;
    launch_and_run(1'b1, 20, 1'b0, launch_cycle, expire_cycle, end_cycle, 1'b0);
    check_results("re-test pass 2", 1'b0, 1'b1, 1'b0, 1, launch_cycle, end_cycle);
    check_repair("re-test pass 2", PASS_W'(2), 1'b0);
    check_rom("re-test pass 2", 1'b0, 1'b1, 1'b0, launch_cycle, end_cycle);
    if (rom_bus.result.passes !== PASS_W'(2)) report("re-test pass 2: ROM PASSES not 2");

    side = PROMPT;
    launch_and_run(1'b1, 20, 1'b0, launch_cycle, expire_cycle, end_cycle, 1'b0);
    check_results("re-test pass 3", 1'b1, 1'b1, 1'b0, 0, launch_cycle, end_cycle);
    check_repair("re-test pass 3", PASS_W'(3), 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
