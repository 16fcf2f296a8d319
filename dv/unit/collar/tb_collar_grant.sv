// Request and grant handshake of a collar: stale, late, missing and dropped grants, an ABORT while
// waiting, and INFIELD clear
module tb_collar_grant;
  import cmb_pkg::*;

  localparam int unsigned TYPE = TYPE_TG;
  localparam int unsigned DEPTH = MEM_TYPES[TYPE].depth;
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
  } sample_t;

  logic        clk;
  logic        rst_n;
  logic        test_mode;
  logic        mem_req;
  logic        mem_grant;
  int unsigned cycle;
  int          errors;
  sample_t     trace    [TRACE];

  cmb_op_if op_bus ();
  cmb_mem_if func_bus ();
  cmb_mem_if mem_bus ();
  cmb_fail_if fail_bus ();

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
  assign op_bus.repair_mode  = 1'b0;
  assign op_bus.max_passes   = '0;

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
          pins: mem_bus.rd_en || mem_bus.wr_en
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

  // Functional side: the grant follows the request after a delay, or as a scenario asks
  typedef enum int {
    PROMPT,
    STALE,
    NEVER,
    DROPPED
  } side_e;

  side_e side;
  int    delay;
  int    drop_after;
  int    stale_cycles;

  always @(posedge clk) begin
    int held;
    if (!rst_n) begin
      mem_grant <= 1'b0;
      held = 0;
    end else begin
      case (side)
        NEVER: mem_grant <= 1'b0;
        STALE: begin
          if (stale_cycles > 0) begin
            mem_grant <= 1'b1;
            stale_cycles--;
          end else begin
            mem_grant <= 1'b0;
            side = PROMPT;
          end
        end
        default: begin
          if (!mem_req) begin
            mem_grant <= 1'b0;
            held = 0;
          end else begin
            held++;
            if (held > delay) mem_grant <= 1'b1;
            if (side == DROPPED && held > delay + drop_after) mem_grant <= 1'b0;
          end
        end
      endcase
    end
  end

  // One read pass over the depth once the collar no longer waits, or after the deadline
  task automatic launch_and_run(input logic infield, input int expire_after, input logic abort,
                                output int launch_cycle, output int expire_cycle,
                                output int end_cycle);
    desc_t    desc;
    op_word_t word;
    int       waited;
    op_bus.infield <= infield;
    @(posedge clk);
    op_bus.clear <= 1'b1;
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
    while ((op_bus.grant_wait || waited < 4) && !(abort && waited == expire_after)) begin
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
    repeat (12) @(posedge clk);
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

  initial begin
    int launch_cycle;
    int expire_cycle;
    int end_cycle;
    int pins;

    errors              = 0;
    cycle               = 0;
    side                = PROMPT;
    delay               = 2;
    drop_after          = 5;
    stale_cycles        = 0;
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
    stale_cycles = 10;
    side         = STALE;
    repeat (4) @(posedge clk);
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    if (first_cycle(launch_cycle, end_cycle, 0) <= launch_cycle) report("stale: grant not high at launch");
    check_take("stale", launch_cycle, end_cycle);
    check_release("stale", launch_cycle, end_cycle);
    check_results("stale", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);

    // Late grant, 40 cycles after the request
    side  = PROMPT;
    delay = 40;
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    check_take("late", launch_cycle, end_cycle);
    check_release("late", launch_cycle, end_cycle);
    check_results("late", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);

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

    // Grant dropped 5 cycles after it rose, while the macro is taken
    side       = DROPPED;
    delay      = 2;
    drop_after = 5;
    launch_and_run(1'b1, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    check_take("dropped", launch_cycle, end_cycle);
    check_release("dropped", launch_cycle, end_cycle);
    check_results("dropped", 1'b1, 1'b0, 1'b1, 1, launch_cycle, end_cycle);

    // ABORT while waiting: the request falls with neither flag
    side = NEVER;
    launch_and_run(1'b1, 10, 1'b1, launch_cycle, expire_cycle, end_cycle);
    if (trace[expire_cycle].req !== 1'b1 || trace[expire_cycle+1].req !== 1'b0) begin
      report("abort: request not dropped in the cycle after the ABORT");
    end
    check_results("abort", 1'b0, 1'b0, 1'b0, 0, launch_cycle, end_cycle);

    // INFIELD clear: the request stays low, a high grant is ignored, the macro is taken at launch
    side         = STALE;
    stale_cycles = 1000;
    launch_and_run(1'b0, 1000, 1'b0, launch_cycle, expire_cycle, end_cycle);
    for (int c = launch_cycle; c < end_cycle; c++) begin
      if (trace[c].req || trace[c].wait_flag) report($sformatf("infield clear: request or wait in %0d", c));
    end
    if (first_cycle(launch_cycle, end_cycle, 3) != launch_cycle + 1) report("infield clear: macro not taken after the launch");
    check_results("infield clear", 1'b1, 1'b0, 1'b0, 0, launch_cycle, end_cycle);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
