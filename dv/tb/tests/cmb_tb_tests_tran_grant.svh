// Request and grant, the period timer, mixed latencies and issue efficiency of transparent runs

// Handshake at the top's ports: the macro is taken in the cycle after the grant is sampled
// high with the request high, and the request's last rise and fall are kept
longint tran_req_rise [NUM_MEMS];
longint tran_req_fall [NUM_MEMS];
longint tran_grant_fall [NUM_MEMS];  // first fall after the last forget
longint tran_test_rise [NUM_MEMS];
longint tran_take_due [NUM_MEMS];
bit     tran_took [NUM_MEMS];
logic [NUM_MEMS-1:0] tran_req_last = '0;
logic [NUM_MEMS-1:0] tran_grant_last = '0;
logic [NUM_MEMS-1:0] tran_test_last = '0;
longint tran_irq_rise = -1;
logic   tran_irq_last = 1'b0;

initial begin
  for (int m = 0; m < NUM_MEMS; m++) begin
    tran_req_rise[m]   = -1;
    tran_req_fall[m]   = -1;
    tran_grant_fall[m] = -1;
    tran_test_rise[m]  = -1;
    tran_take_due[m]   = -1;
    tran_took[m]       = 1'b0;
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      tran_take_due[m] = -1;
      tran_took[m]     = 1'b0;
    end
  end else if (check_en && tran_watch) begin
    if (irq === 1'b1 && !tran_irq_last) tran_irq_rise = cycle;
    tran_irq_last = irq === 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (mem_req[m] === 1'b1 && !tran_req_last[m]) tran_req_rise[m] = cycle;
      if (mem_req[m] !== 1'b1 && tran_req_last[m]) begin
        tran_req_fall[m] = cycle;
        tran_took[m]     = 1'b0;
      end
      if (mem_grant[m] !== 1'b1 && tran_grant_last[m] && tran_grant_fall[m] < 0) tran_grant_fall[m] = cycle;
      if (mem_test[m] === 1'b1 && !tran_test_last[m]) begin
        tran_test_rise[m] = cycle;
        tran_took[m]      = 1'b1;
      end
      if (tb_mode[MODE_INFIELD] && tran_take_due[m] == cycle && mem_test[m] !== 1'b1) begin
        fail($sformatf("mem %0d: grant sampled high with the request at cycle %0d, mem_test still low at %0d",
                       m, cycle - 1, cycle));
      end
      if (tran_take_due[m] <= cycle) tran_take_due[m] = -1;
      if (tb_mode[MODE_INFIELD] && mem_req[m] === 1'b1 && mem_grant[m] === 1'b1 &&
          mem_test[m] !== 1'b1 && !tran_took[m] && tran_take_due[m] < 0) begin
        tran_take_due[m] = cycle + 1;
      end
      tran_req_last[m]   = mem_req[m] === 1'b1;
      tran_grant_last[m] = mem_grant[m] === 1'b1;
      tran_test_last[m]  = mem_test[m] === 1'b1;
    end
  end
end

function automatic void tran_handshake_forget();
  for (int m = 0; m < NUM_MEMS; m++) begin
    tran_req_rise[m]   = -1;
    tran_req_fall[m]   = -1;
    tran_grant_fall[m] = -1;
    tran_test_rise[m]  = -1;
  end
endfunction

// A transparent run whose grants follow the behaviours already set. Memories in timeouts
// never take their macro, and those in lost see their grant drop; both show in the results,
// ERROR.GRANT_ERR, IRQ_STATUS.ERROR, STATUS.PASS and GRANT_ERRS.
task automatic tran_grant_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                              input logic [NUM_MEMS-1:0] timeouts,
                              input logic [NUM_MEMS-1:0] lost, input int grant_timeout,
                              input string what);
  logic [31:0] status;
  longint      limit;
  int          errors;

  predict_and_arm(enables & ~timeouts, 1'b0);
  monitor_exact_gaps = 1'b1;
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode(DIAG_FIRST_FAIL));
  reg_write(REG_GRANT_TIMEOUT, 32'(grant_timeout));
  tran_clear();
  diag_forget();
  tran_handshake_forget();
  for (int m = 0; m < NUM_MEMS; m++) grant_result_expected[m] = {lost[m], timeouts[m]};
  grant_arm();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  // A short deadline can pass before this read
  if (grant_timeout >= 64) reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS right after START"});

  limit = 4 * model_total_ops(enables) + 40000 + 2 * longint'(grant_timeout);
  diag_drain(limit, 1'b0, what);
  check_results(enables & ~timeouts, 1'b0, what);

  errors = $countones(enables & (timeouts | lost));
  reg_expect(REG_ERROR, errors > 0 ? 32'h80 : 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_IRQ_STATUS, errors > 0 ? 32'h5 : 32'h1, 32'h5, {what, ": IRQ_STATUS"});
  reg_expect(REG_GRANT_ERRS, 32'(errors), '1, {what, ": GRANT_ERRS"});
  reg_read(REG_STATUS, status);
  if (status[ST_ERROR] !== (errors > 0)) fail($sformatf("%s: STATUS %h", what, status));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (timeouts[m] && enables[m] && (op_seen[m] != 0 || tran_test_rise[m] >= 0)) begin
      fail($sformatf("%s: mem %0d timed out and still issued %0d ops", what, m, op_seen[m]));
    end
  end
  content_check(enables, '0, what);
  if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));
  for (int m = 0; m < NUM_MEMS; m++) grant_result_expected[m] = 2'b00;
  monitor_exact_gaps = 1'b0;
  $display("%s: %0d grant errors", what, errors);
endtask

// Request high time of a memory that timed out. The request rises a few cycles after the
// launch, which the ports do not show, and falls GRANT_TIMEOUT + 1 cycles after it (0 counts
// as 1), so it is high for at most GRANT_TIMEOUT cycles and, with a deadline of 8 or more,
// at least GRANT_TIMEOUT - 3.
function automatic void tran_check_timeout(input int mem, input int grant_timeout,
                                           input string what);
  longint deadline;
  longint high;
  bit     rose;
  deadline = grant_timeout < 1 ? 1 : grant_timeout;
  rose     = tran_req_rise[mem] >= 0;
  high     = rose ? tran_req_fall[mem] - tran_req_rise[mem] : 0;
  $display("%s: mem %0d request high for %0d cycles, GRANT_TIMEOUT %0d", what, mem, high,
           grant_timeout);
  if ((rose && tran_req_fall[mem] < tran_req_rise[mem]) || high > deadline ||
      (deadline >= 8 && high < deadline - 3)) begin
    fail($sformatf("%s: mem %0d request from cycle %0d to %0d, GRANT_TIMEOUT %0d", what, mem,
                   tran_req_rise[mem], tran_req_fall[mem], grant_timeout));
  end
endfunction

// Late, missing, dropped and stale grants on select 12, with a clean run between
task automatic test_tran_grants(input int seed);
  logic [NUM_MEMS-1:0] none;
  logic [NUM_MEMS-1:0] one;
  logic [NUM_MEMS-1:0] two;
  power_up();
  none = '0;

  // Late grants within the deadline
  tran_model_setup(int'(PROG_TRANS_CM), seed);
  grant_set_all(GRANT_LATE, 2, 40);
  tran_grant_run(int'(PROG_TRANS_CM), tran_mems(), none, none, 32'h1000, "late grants");

  // A missing grant: GRANT_TIMEOUT, TESTED clear and no op at that memory
  tran_model_setup(int'(PROG_TRANS_CM), seed + 1);
  grant_set_all(GRANT_PROMPT);
  grant_set(1, GRANT_NEVER);
  one = NUM_MEMS'(1) << 1;
  tran_grant_run(int'(PROG_TRANS_CM), tran_mems(), one, none, 64, "mem 1 never granted");
  tran_check_timeout(1, 64, "mem 1 never granted");

  // GRANT_ERRS clears at START
  tran_model_setup(int'(PROG_TRANS_LR), seed + 2);
  grant_set_all(GRANT_PROMPT);
  tran_grant_run(int'(PROG_TRANS_LR), tran_mems(), none, none, 64, "clean run after a timeout");

  // Dropped grants: GRANT_LOST, and the pass still runs to its end
  tran_model_setup(int'(PROG_TRANS_LR), seed + 3);
  grant_set_all(GRANT_PROMPT);
  grant_set(2, GRANT_DROPPED, 2, 30);
  grant_set(4, GRANT_DROPPED, 2, 200);
  two = (NUM_MEMS'(1) << 2) | (NUM_MEMS'(1) << 4);
  tran_grant_run(int'(PROG_TRANS_LR), tran_mems(), none, two, 32'h1000, "grants dropped in mid-pass");

  // Stale grants high before the request: nothing is taken until each has been low
  tran_model_setup(int'(PROG_TRANS_CM), seed + 4);
  grant_set_all(GRANT_STALE, 2, 60);
  tran_grant_run(int'(PROG_TRANS_CM), tran_mems(), none, none, 32'h1000, "stale grants");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!tran_mems()[m]) continue;
    if (tran_grant_fall[m] < 0 || tran_req_rise[m] <= tran_grant_fall[m] ||
        tran_test_rise[m] <= tran_req_rise[m]) begin
      fail($sformatf("stale grants: mem %0d stale grant fell at %0d, request rose at %0d, mem_test at %0d",
                     m, tran_grant_fall[m], tran_req_rise[m], tran_test_rise[m]));
    end
  end

  // No grant anywhere and GRANT_TIMEOUT 0, which counts as 1
  tran_model_setup(int'(PROG_TRANS_CM), seed + 5);
  grant_set_all(GRANT_NEVER);
  tran_grant_run(int'(PROG_TRANS_CM), tran_mems(), tran_mems(), none, 0, "no grant, GRANT_TIMEOUT 0");
  for (int m = 0; m < NUM_MEMS; m++) if (tran_mems()[m]) tran_check_timeout(m, 0, "no grant");

  // The deadline itself: grants 10 cycles before and after GRANT_TIMEOUT
  tran_model_setup(int'(PROG_TRANS_CM), seed + 6);
  grant_set_all(GRANT_PROMPT, 40);
  grant_set(0, GRANT_PROMPT, 50);
  grant_set(7, GRANT_PROMPT, 70);
  one = NUM_MEMS'(1) << 7;
  tran_grant_run(int'(PROG_TRANS_CM), tran_mems(), one, none, 60, "grants around GRANT_TIMEOUT 60");
  tran_check_timeout(7, 60, "grant 10 cycles late");
  grant_set_all(GRANT_PROMPT);
endtask

// ABORT while one memory still waits for its grant: the request drops, and neither
// GRANT_TIMEOUT nor GRANT_LOST is reported
task automatic test_tran_grant_abort(input int seed);
  logic [NUM_MEMS-1:0] waiting;
  logic [31:0]         status;
  logic [31:0]         result;
  logic [DATA_W-1:0]   col_fail;
  longint              done_by;
  power_up();
  for (int round = 0; round < 2; round++) begin
    string what;
    int    mem;
    mem     = round == 0 ? 1 : 2;
    waiting = NUM_MEMS'(1) << mem;
    what    = $sformatf("ABORT with mem %0d waiting for its grant", mem);
    tran_model_setup(int'(PROG_TRANS_CM), seed + round);
    grant_set_all(GRANT_PROMPT);
    grant_set(mem, GRANT_NEVER);
    predict_and_arm(tran_mems() & ~waiting, 1'b0);
    host_setup(int'(PROG_TRANS_CM), tran_mems());
    reg_write(REG_MODE, tran_mode(DIAG_FIRST_FAIL));
    reg_write(REG_GRANT_TIMEOUT, 32'h1000);
    tran_clear();
    tran_handshake_forget();
    grant_arm();
    tran_abort_cycle      = -1;
    tran_abort_taken      = 1'b0;
    tran_release_on_abort = tran_srams();
    reg_write(REG_CTRL, CMD_START);
    for (int tries = 0; tries < 2000 && mem_req[mem] !== 1'b1; tries++) @(posedge clk);
    repeat (round == 0 ? 1500 : 10) @(posedge clk);
    if (mem_req[mem] !== 1'b1) fail($sformatf("%s: its request is low before the ABORT", what));
    reg_write(REG_CTRL, CMD_ABORT);
    wait_status(ST_DONE, 1'b1, tran_restore_bound(tran_mems()) + 10, status, 2);
    done_by = cycle;
    if (status[ST_ABORTED] !== 1'b1) fail($sformatf("%s: STATUS %h", what, status));
    if (tran_req_fall[mem] < tran_abort_cycle || tran_req_fall[mem] > done_by) begin
      fail($sformatf("%s: request fell at cycle %0d, ABORT at %0d, DONE by %0d", what,
                     tran_req_fall[mem], tran_abort_cycle, done_by));
    end
    monitor_released = '0;
    check_results(tran_mems() & ~waiting, 1'b1, what);
    read_result(mem, result, col_fail);
    if (result[RS_GRANT_LOST:RS_GRANT_TIMEOUT] !== 2'b00) begin
      fail($sformatf("%s: RESULT_STATUS %h", what, result));
    end
    reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
    reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
    content_check(tran_mems(), '0, what);
    if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));
    tran_clear();
  end
  grant_set_all(GRANT_PROMPT);
endtask

// Period timer. An expiry falls PERIOD x 65,536 cycles after the PERIOD write and every such
// span after it; a run it starts shows as BUSY a few cycles later.
localparam longint TRAN_PERIOD_UNIT = 65536;

longint tran_period_start = -1;

function automatic longint tran_expiry(input int number, input int period);
  return tran_period_start + longint'(number) * longint'(period) * TRAN_PERIOD_UNIT;
endfunction

task automatic tran_wait_until(input longint target);
  while (cycle < target) @(posedge clk);
endtask

// The monitors record at the rising edge at which reg_write and reg_read return, and the two
// simulators run the monitor and the test in either order within that edge. The tests therefore
// read a record at the falling edge after it, and a write's record must be of that edge.
task automatic tran_landed(input logic [REG_ADDR_W-1:0] addr, output longint landed);
  @(negedge clk);
  landed = addr == REG_PERIOD ? tran_period_cycle : tran_ctrl_cycle;
  if (landed != cycle - 1) begin
    fail($sformatf("write %03h returned at cycle %0d, recorded at %0d", addr, cycle - 1, landed));
  end
endtask

task automatic tran_timer_counts(input int runs, input int overruns, input string what);
  reg_expect(REG_TIMER_RUNS, 32'(runs), '1, {what, ": TIMER_RUNS"});
  reg_expect(REG_TIMER_OVERRUNS, 32'(overruns), '1, {what, ": TIMER_OVERRUNS"});
endtask

// Model, monitors and host set-up for a run that the timer starts, without START
task automatic tran_timer_prepare(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                                  input logic [NUM_MEMS-1:0] faulty, input diag_mode_e mode);
  predict_and_arm(enables, faulty != '0);
  monitor_exact_gaps = faulty == '0;
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode(mode));
  diag_forget();
  tran_handshake_forget();
  grant_arm();
endtask

// Expiry number: a run must start (BUSY shortly after it, idle just before) or must not
task automatic tran_expect_expiry(input int number, input int period, input bit starts,
                                  input string what, input bit idle_before = 1'b1);
  logic [31:0] status;
  if (idle_before) begin
    tran_wait_until(tran_expiry(number, period) - 40);
    reg_read(REG_STATUS, status);
    if (status[ST_BUSY] !== 1'b0 || mem_req !== '0 || mem_test !== '0) begin
      fail($sformatf("%s: STATUS %h, requests %b before expiry %0d", what, status, mem_req,
                     number));
    end
  end
  tran_wait_until(tran_expiry(number, period) + 30);
  reg_read(REG_STATUS, status);
  if (starts && status[ST_BUSY] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h just after expiry %0d, expected a run", what, status, number));
  end
  if (!starts && (status[ST_BUSY] !== 1'b0 || mem_req !== '0 || mem_test !== '0)) begin
    fail($sformatf("%s: STATUS %h, requests %b after expiry %0d, expected no run", what, status,
                   mem_req, number));
  end
endtask

// Runs back to back: each expiry starts a run once the host has cleared DONE, an expiry
// with DONE still set is an overrun, and so is one whose cycle a host START takes
task automatic test_tran_timer_runs(input int seed);
  logic [31:0] status;
  logic [31:0] result;
  logic [DATA_W-1:0] col_fail;
  longint      start;
  longint      landed;
  int          lead;
  power_up();
  grant_set_all(GRANT_PROMPT);
  tran_model_setup(int'(PROG_TRANS_CM), seed);
  tran_timer_prepare(int'(PROG_TRANS_CM), tran_mems(), '0, DIAG_FIRST_FAIL);
  tran_clear();
  tran_timer_counts(0, 0, "before PERIOD");
  reg_write(REG_PERIOD, 32'h1);
  tran_landed(REG_PERIOD, tran_period_start);
  reg_expect(REG_PERIOD, 32'h1, '1, "PERIOD");

  // Expiries 1 and 2 start runs
  for (int number = 1; number <= 2; number++) begin
    string what;
    what = $sformatf("timer run %0d", number);
    tran_expect_expiry(number, 1, 1'b1, what);
    wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
    check_results(tran_mems(), 1'b0, what);
    content_check(tran_mems(), '0, what);
    tran_timer_counts(number, 0, what);
    if (number == 2) break;
    tran_model_setup(int'(PROG_TRANS_LR), seed + number);
    tran_timer_prepare(int'(PROG_TRANS_LR), tran_mems(), '0, DIAG_FIRST_FAIL);
    tran_clear();
  end

  // Expiry 3 with DONE set: an overrun, and the results stay
  tran_expect_expiry(3, 1, 1'b0, "DONE left set");
  tran_timer_counts(2, 1, "DONE left set");
  reg_expect(REG_STATUS, 32'h92, '1, "STATUS after the overrun");
  read_result(0, result, col_fail);
  if (result[0] !== 1'b1) fail($sformatf("DONE left set: results of mem 0 gone (%h)", result));

  // Expiry 4 in the cycle of a host START: an overrun, and the host's run goes ahead
  tran_model_setup(int'(PROG_TRANS_CM), seed + 7);
  tran_timer_prepare(int'(PROG_TRANS_CM), tran_mems(), '0, DIAG_FIRST_FAIL);
  tran_clear();
  @(posedge clk);
  start = cycle;
  reg_write(REG_CTRL, CMD_RESUME);
  tran_landed(REG_CTRL, landed);
  lead = int'(landed - start);
  tran_wait_until(tran_expiry(4, 1) - lead);
  reg_write(REG_CTRL, CMD_START);
  tran_landed(REG_CTRL, landed);
  if (landed != tran_expiry(4, 1)) begin
    fail($sformatf("START landed at cycle %0d, expiry 4 at %0d", landed, tran_expiry(4, 1)));
  end
  wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
  check_results(tran_mems(), 1'b0, "START in the cycle of expiry 4");
  content_check(tran_mems(), '0, "START in the cycle of expiry 4");
  tran_timer_counts(2, 2, "START in the cycle of expiry 4");

  // Expiry 5 starts a run, and a START one cycle later is refused because BUSY is set
  tran_model_setup(int'(PROG_TRANS_CM), seed + 8);
  tran_timer_prepare(int'(PROG_TRANS_CM), tran_mems(), '0, DIAG_FIRST_FAIL);
  tran_clear();
  tran_wait_until(tran_expiry(5, 1) + 1 - lead);
  reg_write(REG_CTRL, CMD_START, 1'b1);
  wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
  check_results(tran_mems(), 1'b0, "START a cycle after expiry 5");
  content_check(tran_mems(), '0, "START a cycle after expiry 5");
  tran_timer_counts(3, 2, "START a cycle after expiry 5");
  reg_write(REG_PERIOD, 32'h0);
endtask

// After a failing run: expiries while DONE is set (ten cycles after it), while the log holds
// records and while ERROR is set are overruns, and the results of the failing run stay readable
task automatic test_tran_timer_errors(input int seed);
  logic [NUM_MEMS-1:0] faulty;
  logic [NUM_MEMS-1:0] waiting;
  logic [31:0]         status;
  logic [31:0]         result;
  logic [DATA_W-1:0]   col_fail;
  int                  addr;
  longint              length;
  longint              start;
  longint              landed;
  int                  lead;
  power_up();
  grant_set_all(GRANT_PROMPT);

  // Expiry 1: a run that fails in first-fail mode, and its length up to DONE
  tran_model_setup(int'(PROG_TRANS_CM), seed);
  addr = seed % int'(MEM_TYPES[type_of(0)].depth);
  void'(cmb_model_add_fault(0, FAULT_STUCK_AT, addr, seed % 16, 0, 0, 1, 0));
  faulty = NUM_MEMS'(1);
  tran_timer_prepare(int'(PROG_TRANS_CM), tran_mems(), faulty, DIAG_FIRST_FAIL);
  reg_write(REG_PERIOD, 32'h1);
  tran_landed(REG_PERIOD, tran_period_start);
  tran_clear();
  tran_expect_expiry(1, 1, 1'b1, "failing timer run");
  wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
  if (status[ST_FAIL] !== 1'b1) fail($sformatf("failing timer run: STATUS %h", status));
  // IRQ record of the DONE, read at the falling edge as in tran_landed
  @(negedge clk);
  length = tran_irq_rise - tran_expiry(1, 1);
  check_results(tran_mems(), 1'b0, "failing timer run");
  tran_timer_counts(1, 0, "failing timer run");

  // Expiry 2 ten cycles after the DONE of the same failing run started by the host
  diag_drain_now("records of the failing timer run");
  predict_and_arm(tran_mems(), 1'b1);
  tran_clear();
  @(posedge clk);
  start = cycle;
  reg_write(REG_CTRL, CMD_RESUME);
  tran_landed(REG_CTRL, landed);
  lead = int'(landed - start);
  tran_wait_until(tran_expiry(2, 1) - length - 10 - lead);
  reg_write(REG_CTRL, CMD_START);
  tran_expect_expiry(2, 1, 1'b0, "failing run, DONE set", 1'b0);
  $display("failing run started by the host: DONE at cycle %0d, expiry 2 at %0d", tran_irq_rise,
           tran_expiry(2, 1));
  if (tran_irq_rise >= tran_expiry(2, 1) || tran_irq_rise < tran_expiry(2, 1) - 40) begin
    fail($sformatf("failing run started by the host: DONE at cycle %0d, expiry 2 at %0d", tran_irq_rise,
                   tran_expiry(2, 1)));
  end
  tran_timer_counts(1, 1, "failing run, DONE set");
  check_results(tran_mems(), 1'b0, "failing run after the overrun");
  read_result(0, result, col_fail);
  if (result[1] !== 1'b1) fail($sformatf("failing run: mem 0 RESULT_STATUS %h after the overrun", result));

  // Expiry 3 with DONE cleared and the records still in the log
  tran_clear();
  reg_read(REG_LOG_STATUS, status);
  if (status[5:0] == 0) fail("the failing run left no record in the log");
  tran_expect_expiry(3, 1, 1'b0, "records left in the log");
  tran_timer_counts(1, 2, "records left in the log");

  // Expiry 4 with the log drained: a run in which one grant never comes, so ERROR is set
  diag_drain_now("records of the failing run");
  tran_model_setup(int'(PROG_TRANS_CM), seed + 1);
  waiting = NUM_MEMS'(1) << 1;
  grant_set(1, GRANT_NEVER);
  predict_and_arm(tran_mems() & ~waiting, 1'b0);
  monitor_exact_gaps = 1'b1;
  host_setup(int'(PROG_TRANS_CM), tran_mems());
  reg_write(REG_GRANT_TIMEOUT, 32'd64);
  for (int m = 0; m < NUM_MEMS; m++) grant_result_expected[m] = {1'b0, waiting[m]};
  grant_arm();
  tran_clear();
  tran_expect_expiry(4, 1, 1'b1, "timer run with a missing grant");
  wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
  check_results(tran_mems() & ~waiting, 1'b0, "timer run with a missing grant");
  reg_expect(REG_ERROR, 32'h80, '1, "ERROR after the missing grant");
  tran_timer_counts(2, 2, "timer run with a missing grant");
  for (int m = 0; m < NUM_MEMS; m++) grant_result_expected[m] = 2'b00;
  grant_set_all(GRANT_PROMPT);

  // Expiry 5 with DONE cleared and ERROR still set
  reg_write(REG_IRQ_STATUS, 32'h7);
  diag_drain_now("records of the run with a missing grant");
  tran_expect_expiry(5, 1, 1'b0, "ERROR left set");
  tran_timer_counts(2, 3, "ERROR left set");

  // Expiry 6 once ERROR is cleared too
  tran_model_setup(int'(PROG_TRANS_LR), seed + 2);
  tran_timer_prepare(int'(PROG_TRANS_LR), tran_mems(), '0, DIAG_FIRST_FAIL);
  tran_clear();
  tran_expect_expiry(6, 1, 1'b1, "timer run after ERROR is cleared");
  wait_done(4 * model_total_ops(tran_mems()) + 20000, status);
  check_results(tran_mems(), 1'b0, "timer run after ERROR is cleared");
  content_check(tran_mems(), '0, "timer run after ERROR is cleared");
  tran_timer_counts(3, 3, "timer run after ERROR is cleared");
  reg_write(REG_PERIOD, 32'h0);
  monitor_exact_gaps = 1'b0;
endtask

// Shortest run of whole memories over budget parallel slots, every memory of weight 1: the
// model's bound splits memories, which no schedule can do, so at budget 2 the best split of
// tf, tg and th (736, 648 and 496 cycles) is 1,144 against a bound of 940
function automatic longint tran_best_split(input logic [NUM_MEMS-1:0] enables, input int budget);
  longint lengths [$];
  longint best;
  int     slots;
  int     choices;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) lengths.push_back(cmb_model_cycles_per_memory(int'(type_of(m))));
  end
  slots   = budget < lengths.size() ? budget : lengths.size();
  choices = 1;
  for (int i = 0; i < lengths.size(); i++) choices *= slots;
  best = -1;
  for (int choice = 0; choice < choices; choice++) begin
    longint load [$];
    longint longest;
    int     code;
    for (int k = 0; k < slots; k++) load.push_back(0);
    code = choice;
    for (int i = 0; i < lengths.size(); i++) begin
      load[code % slots] += lengths[i];
      code /= slots;
    end
    longest = 0;
    foreach (load[k]) if (load[k] > longest) longest = load[k];
    if (best < 0 || longest < best) best = longest;
  end
  return best;
endfunction

// Mixed latencies in group 0 (tf, tg, th: L 1, 2, 3) under selects 12 to 14: each memory's
// issue span is its own type's ops and gaps at its own G (and under select 14 its own loop
// count), and the run keeps to the model's bound at each budget
task automatic test_tran_mixed(input int seed);
  logic [NUM_MEMS-1:0] group0;
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         word;
  longint              cycles;
  longint              bound;
  int                  budgets [3];
  power_up();
  group0 = '0;
  for (int m = 0; m < NUM_COLLARS; m++) if (is_transparent(type_of(m)) && !is_rom(type_of(m))) group0[m] = 1'b1;
  budgets = '{16'hFFFF, 2, 1};

  for (int prog = 0; prog < 3; prog++) begin
    int prog_sel;
    prog_sel = int'(PROG_TRANS_CM) + prog;
    foreach (budgets[b]) begin
      string what;
      what = $sformatf("select %0d on group 0 at budget %0d", prog_sel, budgets[b]);
      tran_model_setup(prog_sel, seed * 3 + b);
      for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(group0[m]));
      cmb_model_set_budget(budgets[b]);
      predict_and_arm(group0, 1'b0);
      monitor_exact_gaps = 1'b1;
      grant_set_all(GRANT_PROMPT);
      grant_arm();
      host_setup(prog_sel, group0, budgets[b]);
      reg_write(REG_MODE, tran_mode(DIAG_FIRST_FAIL));
      tran_clear();
      budget_peak = 0;
      reg_write(REG_CTRL, CMD_START);
      wait_done(4 * model_total_ops(group0) + 20000, word);
      check_results(group0, 1'b0, what);
      content_check(group0, '0, what);

      for (int m = 0; m < NUM_MEMS; m++) begin
        longint span;
        longint model_span;
        longint formula;
        if (!group0[m]) continue;
        span       = last_op_cycle[m] - first_op_cycle[m] + 1;
        model_span = cmb_model_cycles_per_memory(int'(type_of(m)));
        formula    = tran_work(prog_sel, type_of(m));
        $display("%s: mem %0d (L %0d) issued from cycle %0d to %0d, span %0d, model %0d, %0d + %0dG per word %0d",
                 what, m, MEM_TYPES[type_of(m)].latency, first_op_cycle[m], last_op_cycle[m],
                 span, model_span, tran_ops_per_word(prog_sel, type_of(m)),
                 tran_gaps_per_word(prog_sel, type_of(m)), formula);
        if (span != model_span || model_span != formula) begin
          fail($sformatf("%s: mem %0d span %0d, model %0d, ops and gaps %0d", what, m, span,
                         model_span, formula));
        end
      end
      reg_read(REG_CYCLES_LO, word);
      cycles = longint'(word);
      bound  = cmb_model_schedule_bound(budgets[b]);
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (group0[m] && MEM_TYPES[type_of(m)].weight != 1) fail($sformatf("mem %0d weighs more than 1", m));
      end
      if (tran_best_split(group0, budgets[b]) > bound) bound = tran_best_split(group0, budgets[b]);
      $display("FIGURE transparent-schedule select %0d budget %0d: %0d cycles, model bound %0d, best split %0d, ratio %0.3f, peak weight %0d: %s",
               prog_sel, budgets[b], cycles, cmb_model_schedule_bound(budgets[b]), bound,
               real'(cycles) / real'(bound), budget_peak,
               tran_text(real'(cycles) <= 1.15 * real'(bound), "met", "MISSED"));
      if (real'(cycles) > 1.15 * real'(bound)) begin
        fail($sformatf("%s: %0d cycles, %0.3f of the bound %0d", what, cycles,
                       real'(cycles) / real'(bound), bound));
      end
      monitor_exact_gaps = 1'b0;
      tran_clear();
    end
  end

  // A bit stuck at 0 in every word of the latency-1 and latency-3 memories, so that their
  // verify reads of not D fail, in the same cycle now and then
  for (int mode = DIAG_GONOGO; mode <= DIAG_FULL_LOG; mode += 2) begin
    tran_model_setup(int'(PROG_TRANS_CM), seed + 20 + mode);
    for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(group0[m]));
    faulty = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!group0[m] || MEM_TYPES[type_of(m)].latency == 2) continue;
      faulty[m] = 1'b1;
      for (int addr = 0; addr < int'(MEM_TYPES[type_of(m)].depth); addr++) begin
        void'(cmb_model_add_fault(m, FAULT_STUCK_AT, addr, (seed + m) % int'(MEM_TYPES[type_of(m)].width),
                                  0, 0, 0, 0));
      end
      session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;
    end
    fail_coincidences = 0;
    tran_run(int'(PROG_TRANS_CM), group0, diag_mode_e'(mode), faulty,
             $sformatf("latency 1 and 3 failing, mode %0d", mode));
    $display("mode %0d: %0d cycles with latency-1 and latency-3 fails together", mode,
             fail_coincidences);
    if (mode == DIAG_GONOGO && fail_coincidences == 0) begin
      fail("no cycle with latency-1 and latency-3 fails together");
    end
  end
endtask

// Issue efficiency of the transparent selects on each transparent-capable SRAM of 1,024 words
// or more, one memory at a time: cycles within 0.5% of the ops and gaps plus a fill under 64.
// +SELECTS takes a list of 12, 13 and 14, and +TYPE the name of one type, since a run of
// select 14 on cache takes about 750,000 cycles.
function automatic string tran_type_name(input int unsigned type_id);
  case (type_id)
    TYPE_SPAD:  return "spad";
    TYPE_CACHE: return "cache";
    TYPE_BUF:   return "buf";
    TYPE_FIFO:  return "fifo";
    default:    return $sformatf("type %0d", type_id);
  endcase
endfunction

task automatic test_tran_efficiency(input int seed);
  string selects;
  string type_name;
  int    prog_list [$];
  int    runs;
  power_up();
  if (!$value$plusargs("SELECTS=%s", selects)) selects = "12,13";
  if (!$value$plusargs("TYPE=%s", type_name)) type_name = "";
  for (int k = 0; k + 1 < selects.len(); k += 3) begin
    int prog_sel;
    prog_sel = selects.substr(k, k + 1).atoi();
    if (prog_sel < int'(PROG_TRANS_CM) || prog_sel > int'(PROG_TRANS_UCF)) begin
      fail($sformatf("SELECTS=%s names select %0d", selects, prog_sel));
    end else begin
      prog_list.push_back(prog_sel);
    end
  end
  if (prog_list.size() == 0) fail($sformatf("SELECTS=%s names no transparent select", selects));

  runs = 0;
  foreach (prog_list[p]) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      logic [NUM_MEMS-1:0] enables;
      logic [31:0]         word;
      longint              cycles;
      longint              work;
      longint              allowed;
      string               what;
      if (is_rom(type_of(m)) || !is_transparent(type_of(m)) || MEM_TYPES[type_of(m)].depth < 1024) continue;
      if (type_name != "" && type_name != tran_type_name(type_of(m))) continue;
      runs++;
      enables    = '0;
      enables[m] = 1'b1;
      what = $sformatf("select %0d on mem %0d alone", prog_list[p], m);
      model_setup(prog_list[p]);
      cmb_model_set_transparent(1);
      cmb_model_set_infield(1);
      cmb_model_set_collars(NUM_COLLARS);
      for (int k = 0; k < NUM_MEMS; k++) cmb_model_set_enable(k, int'(enables[k]));
      cmb_model_set_budget(16'hFFFF);
      content_seed(seed * 31 + m + p);
      predict_and_arm(enables, 1'b0);
      monitor_exact_gaps = 1'b1;
      grant_set_all(GRANT_PROMPT, 1);
      grant_arm();
      host_setup(prog_list[p], enables);
      reg_write(REG_MODE, tran_mode(DIAG_FIRST_FAIL));
      tran_clear();
      budget_peak = 0;
      reg_write(REG_CTRL, CMD_START);
      wait_done(4 * model_total_ops(enables) + 20000, word);
      check_results(enables, 1'b0, what);
      content_check(enables, '0, what);
      monitor_exact_gaps = 1'b0;

      reg_read(REG_CYCLES_LO, word);
      cycles = longint'(word);
      reg_read(REG_CYCLES_HI, word);
      cycles += longint'(word[7:0]) << 32;
      work    = tran_work(prog_list[p], type_of(m));
      allowed = work + work / 200 + 63;
      if (cmb_model_cycles_per_memory(int'(type_of(m))) != work) begin
        fail($sformatf("%s: model counts %0d cycles of ops and gaps, %0d + %0dG per word gives %0d", what,
                       cmb_model_cycles_per_memory(int'(type_of(m))),
                       tran_ops_per_word(prog_list[p], type_of(m)),
                       tran_gaps_per_word(prog_list[p], type_of(m)), work));
      end
      if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth) * tran_ops_per_word(prog_list[p], type_of(m))) begin
        fail($sformatf("%s: %0d ops, %0d per word gives %0d", what, op_seen[m],
                       tran_ops_per_word(prog_list[p], type_of(m)),
                       int'(MEM_TYPES[type_of(m)].depth) * tran_ops_per_word(prog_list[p], type_of(m))));
      end
      $display("FIGURE transparent-efficiency select %0d mem %0d (%s) depth %0d G %0d: %0d ops and %0d gaps per word, %0d cycles for %0d of ops and gaps, fill %0d (%0.3f%% over), limit %0d: %s",
               prog_list[p], m, tran_type_name(type_of(m)), MEM_TYPES[type_of(m)].depth, tran_gap(m),
               tran_ops_per_word(prog_list[p], type_of(m)), tran_gaps_per_word(prog_list[p], type_of(m)),
               cycles, work, cycles - work, 100.0 * real'(cycles - work) / real'(work), allowed,
               tran_text(cycles <= allowed, "met", "MISSED"));
      if (cycles > allowed) fail($sformatf("%s: issue efficiency missed", what));
      tran_clear();
    end
  end
  if (runs == 0) fail($sformatf("no memory of the build matches TYPE=%s", type_name));
endtask

`CMB_TEST("tran_grants",         test_tran_grants(test_seed))
`CMB_TEST("tran_grant_abort",    test_tran_grant_abort(test_seed))
`CMB_TEST("tran_timer_runs",     test_tran_timer_runs(test_seed))
`CMB_TEST("tran_timer_errors",   test_tran_timer_errors(test_seed))
`CMB_TEST("tran_mixed",          test_tran_mixed(test_seed))
`CMB_TEST("tran_efficiency",     test_tran_efficiency(test_seed))
