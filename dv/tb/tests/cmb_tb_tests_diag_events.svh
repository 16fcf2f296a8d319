// Diagnosis log meeting retention delays, commands, resets and repair re-tests

// Every memory in its retention delay
task automatic wait_in_delay(input logic [NUM_MEMS-1:0] enables, input int ops_before_factor,
                             input longint limit);
  bit     in_delay;
  longint start;
  start = cycle;
  do begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (enables[m] && op_seen[m] != ops_before_factor * int'(MEM_TYPES[type_of(m)].depth)) begin
        in_delay = 1'b0;
      end
    end
  end while (!in_delay && cycle - start < limit);
  if (!in_delay) fail($sformatf("memories never reached the retention delay, ops %p", op_seen));
endtask

// PAUSE and TRST during a retention delay with records on their way, and a
// log that fills on the last read before a delay
task automatic test_diag_delay(input int seed);
  logic [31:0] status;
  int          held [NUM_MEMS];
  int unsigned depth;
  int          write;
  int          addr;
  bit [255:0]  data;
  bit [31:0]   mask;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(delay_elem(5000, 2));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());

  // PAUSE in the delay: PAUSED only once the delay has run out
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  fork
    diag_drain(400000, 1'b0, "PAUSE in a delay");
    begin
      wait_in_delay(ALL_MEMS, 2, 100000);
      reg_write(REG_CTRL, CMD_PAUSE);
      $display("PAUSE written at cycle %0d, ops %p", cycle, op_seen);
      repeat (500) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (status[ST_PAUSED] !== 1'b0) fail($sformatf("PAUSED in a delay that has not run out: %h", status));
      wait_status(ST_PAUSED, 1'b1, 30000, status, 10);
      for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
      repeat (300) @(posedge clk);
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused after a delay", m));
      end
      reg_write(REG_CTRL, CMD_RESUME);
    end
  join
  check_results(ALL_MEMS, 1'b0, "PAUSE in a delay");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "PAUSE in a delay");
  clear_irq();

  // TRST in the delay while JTAG drains, right after a LOG_POP went out.
  // Stuck-at cells give a few records, so the log does not fill, and the
  // drain starts only once every memory sits in the delay.
  diag_via_jtag = 1'b1;
  program_elems[1] = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  program_elems[2] = delay_elem(50000, 3);
  model_setup(0);
  inject_stuck_faults(seed, 6);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_program(0);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  fork
    begin
      wait (diag_trst_request);
      diag_drain(4000000, 1'b0, "TRST in a delay");
    end
    begin
      wait_in_delay(ALL_MEMS, 2, 400000);
      diag_trst_request = 1'b1;
    end
  join
  if (diag_trst_request) fail("TRST never happened");
  check_results(ALL_MEMS, 1'b0, "TRST in a delay");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "TRST in a delay");
  diag_via_jtag = 1'b0;
  clear_irq();

  // The log fills on the last read before the delay; the delay runs out
  // during the hold and nothing is issued until CONTINUE
  program_elems[2] = delay_elem(5000, 2);
  depth = MEM_TYPES[type_of(0)].depth;
  model_setup(0);
  for (int step = int'(depth) - 32; step < int'(depth); step++) begin
    cmb_model_get_op(0, int'(depth) + step, write, addr, data, mask);
    void'(cmb_model_add_fault(0, FAULT_STUCK_AT, addr, step % int'(MEM_TYPES[type_of(0)].width), 0,
                              0, 1, 0));
  end
  run_diag(0, NUM_MEMS'(1), DIAG_FULL_LOG, "log full before a delay", 1'b0, 1'b1, 25000);
  if (diag_fills == 0) fail("log full before a delay: the log never filled");
endtask

// LOG_FULL meeting PAUSE, ABORT, the end of the test, START and each reset
task automatic test_diag_full_events(input int seed);
  logic [31:0]         status;
  logic [31:0]         value;
  int                  held [NUM_MEMS];
  logic [NUM_MEMS-1:0] lone;
  int unsigned         smallest;
  power_up();
  build_failing_program(2);

  // PAUSE while full: PAUSED sets, CONTINUE drops only the log hold
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "PAUSE while full");
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 2000, status, 5);
  diag_drain_now("PAUSE while full");
  for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_read(REG_STATUS, status);
  if (status[ST_LOG_FULL] !== 1'b0 || status[ST_PAUSED] !== 1'b1) begin
    fail($sformatf("STATUS %h after CONTINUE while paused", status));
  end
  repeat (300) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved after CONTINUE while paused", m));
  end
  reg_write(REG_CTRL, CMD_RESUME);
  diag_drain(2000000, 1'b0, "PAUSE while full");
  check_results(ALL_MEMS, 1'b0, "PAUSE while full");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "PAUSE while full");
  clear_irq();

  // ABORT while full: DONE and ABORTED at once, LOG_FULL and the records stay
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "ABORT while full");
  reg_write(REG_CTRL, CMD_ABORT);
  wait_status(ST_DONE, 1'b1, 2000, status, 5);
  if (status[ST_ABORTED] !== 1'b1 || status[ST_LOG_FULL] !== 1'b1) begin
    fail($sformatf("STATUS %h after ABORT while full", status));
  end
  diag_drain_now("ABORT while full");
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after draining an aborted test");
  check_results(ALL_MEMS, 1'b1, "ABORT while full");
  diag_compare_prefix(ALL_MEMS, "ABORT while full");
  clear_irq();

  // START clears a full log; IRQ_STATUS.LOG_FULL stays
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  reg_write(REG_IRQ_STATUS, 32'h2);
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "START after a full log");
  reg_write(REG_CTRL, CMD_ABORT);
  wait_status(ST_DONE, 1'b1, 2000, status, 5);
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_program(2);
  reg_write(REG_CTRL, CMD_START);
  diag_status_read(value);
  if (value[5:0] != 0 || value[LOG_IS_FULL] !== 1'b0) fail($sformatf("LOG_STATUS %h after START", value));
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.LOG_FULL after START");
  diag_forget();
  diag_drain(400000, 1'b0, "March C- after a full log");
  check_results(ALL_MEMS, 1'b0, "March C- after a full log");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "March C- after a full log");
  clear_irq();

  // The last read of the test fills the log: DONE with LOG_FULL set
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND),
                         op_r(SRC_ND)));
  program_add(end_elem());
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (MEM_TYPES[type_of(m)].depth != 16) continue;
    model_setup(0);
    predict_and_arm(NUM_MEMS'(1) << m, 1'b1);
    host_setup(0, NUM_MEMS'(1) << m);
    set_diag_mode(DIAG_FULL_LOG);
    diag_forget();
    reg_write(REG_CTRL, CMD_START);
    wait_status(ST_DONE, 1'b1, 5000, status, 5);
    if (status[ST_LOG_FULL] !== 1'b1) fail($sformatf("STATUS %h at the end of a test that fills the log", status));
    diag_drain_now("log full at the end");
    reg_write(REG_CTRL, CMD_CONTINUE);
    reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after CONTINUE at the end");
    check_results(NUM_MEMS'(1) << m, 1'b0, "log full at the end");
    diag_compare(NUM_MEMS'(1) << m, DIAG_FULL_LOG, "log full at the end");
    clear_irq();
    break;
  end

  // TRST while full: the hold stays, JTAG drains and continues. The
  // smallest memory alone keeps the JTAG drain short.
  lone = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (lone == '0 || MEM_TYPES[type_of(m)].depth < smallest) begin
      lone    = NUM_MEMS'(1) << m;
      smallest = MEM_TYPES[type_of(m)].depth;
    end
  end
  build_failing_program(2);
  model_setup(0);
  predict_and_arm(lone, 1'b1);
  host_setup(0, lone);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "TRST while full");
  repeat (40) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
  jtag.pulse_trst(30.0);
  jtag.select_regacc();
  repeat (300) @(posedge clk);
  reg_expect(REG_STATUS, 32'h40, 32'h40, "LOG_FULL after TRST");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved after TRST while full", m));
  end
  use_jtag      = 1'b1;
  diag_via_jtag = 1'b1;
  diag_drain(4000000, 1'b0, "TRST while full");
  use_jtag      = 1'b0;
  diag_via_jtag = 1'b0;
  check_results(lone, 1'b0, "TRST while full");
  diag_compare(lone, DIAG_FULL_LOG, "TRST while full");
  clear_irq();

  // System reset while full: log, LOG_FULL and IRQ_STATUS clear
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "system reset while full");
  rst_n = 1'b0;
  repeat (10) @(posedge clk);
  rst_n <= 1'b1;
  wait_repair_ready();
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after system reset");
  reg_expect(REG_LOG_DATA0, 32'h0, '1, "LOG_DATA0 after system reset");
  reg_expect(REG_LOG_DATA1, 32'h0, '1, "LOG_DATA1 after system reset");
  reg_expect(REG_LOG_DATA2, 32'h0, '1, "LOG_DATA2 after system reset");
  reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after system reset");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after system reset");
  model_setup(0);
  run_diag(0, ALL_MEMS, DIAG_FULL_LOG, "full log after system reset");
endtask

// Records still queued when a repair pass relaunches their memory keep their
// own session, and first-fail mode logs one fail per pass. Stuck-at-1 cells
// on one IO of the last 36 addresses read make a pass end just after the log
// fills, with fails left in the collar queue, and one spare column covers
// them, so the re-test is clean.
task automatic diag_repair_run(input diag_mode_e mode);
  localparam int FAILS = 36;
  logic [NUM_MEMS-1:0] lone;
  logic [31:0]         result;
  logic [31:0]         log_status;
  logic [DATA_W-1:0]   col_fail;
  bit   [95:0]         expected;
  int                  target;
  int unsigned         depth;
  int                  write;
  int                  addr;
  bit [255:0]          data;
  bit [31:0]           mask;
  int                  passes;
  int                  session;
  int                  previous;
  int                  per_pass;
  int                  failing;
  target = -1;
  for (int m = 0; m < NUM_MEMS && target < 0; m++) begin
    if (MEM_TYPES[type_of(m)].spare_cols > 0 && MEM_TYPES[type_of(m)].depth >= FAILS + 4) target = m;
  end
  lone  = NUM_MEMS'(1) << target;
  depth = MEM_TYPES[type_of(target)].depth;

  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  for (int step = int'(depth) - FAILS; step < int'(depth); step++) begin
    cmb_model_get_op(target, int'(depth) + step, write, addr, data, mask);
    void'(cmb_model_add_fault(target, FAULT_STUCK_AT, addr, 3, 0, 0, 1, 0));
  end
  predict_and_arm(lone, 1'b1);
  monitor_repeats = 1'b1;
  host_setup(0, lone);
  reg_write(REG_MODE, 32'h0000_0310 | 32'(mode));
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  cmb_model_set_diag_mode(int'(mode));
  per_pass = cmb_model_log_count(target);
  if (per_pass != (mode == DIAG_FULL_LOG ? FAILS : 1)) fail($sformatf("model predicts %0d records", per_pass));

  // The re-test launches while the first pass's last fails are queued
  if (mode == DIAG_FULL_LOG) begin
    diag_wait_full(20000, "repair sessions");
    repeat (2000) @(posedge clk);
    reg_write(REG_RESULT_SEL, 32'(target));
    reg_read(REG_RESULT_STATUS, result);
    diag_status_read(log_status);
    $display("repair sessions: at the fill, PASSES %0d SESSION %0d, LOG_STATUS %h", result[7:4],
             result[25:16], log_status);
    if (result[7:4] < 2) fail($sformatf("repair sessions: no re-test launched while full (RESULT_STATUS %h)", result));
    if (log_status[LOG_DRAINED] !== 1'b0) fail("repair sessions: nothing queued behind the full log");
  end
  diag_drain(400000, 1'b0, "repair sessions");

  // Each pass: the model's records under one session, sessions rising
  read_result(target, result, col_fail);
  passes = int'(result[7:4]);
  // A repaired memory's last pass is clean, and every other pass fails the
  // same reads, since the spares take effect only after the pass that chose them
  failing = passes - int'(result[2]);
  if (passes < 2) fail($sformatf("repair sessions: %0d passes", passes));
  if (diag_seen[target].size() != failing * per_pass) begin
    fail($sformatf("repair sessions: %0d records for %0d failing passes of %0d", diag_seen[target].size(),
                   failing, per_pass));
  end
  previous = -1;
  for (int r = 0; r < diag_seen[target].size() && r < failing * per_pass; r++) begin
    session = int'(diag_seen[target][r][9:0]);
    if (r % per_pass == 0) begin
      if (session <= previous) fail($sformatf("repair sessions: pass %0d has session %0d after %0d", r / per_pass + 1, session, previous));
      previous = session;
    end else if (session != previous) begin
      fail($sformatf("repair sessions: record %0d has session %0d inside pass session %0d", r, session, previous));
    end
    cmb_model_set_session(target, session);
    void'(cmb_model_get_log(target, r % per_pass, expected));
    if (diag_seen[target][r] !== expected) begin
      fail($sformatf("repair sessions: record %0d is %s, model %s", r, record_text(diag_seen[target][r]),
                     record_text(expected)));
    end
  end
  if (result[2] ? previous >= int'(result[25:16]) : previous != int'(result[25:16])) begin
    fail($sformatf("repair sessions: last logged session %0d, SESSION %0d, REPAIRED %b", previous,
                   result[25:16], result[2]));
  end
  $display("repair sessions, %s: mem %0d, %0d passes, %0d records, RESULT_STATUS %h", mode.name(),
           target, passes, diag_seen[target].size(), result);
  monitor_repeats = 1'b0;
  clear_irq();
endtask

task automatic test_diag_repair_sessions(input int seed);
  power_up();
  diag_repair_run(DIAG_FULL_LOG);
  power_up();
  diag_repair_run(DIAG_FIRST_FAIL);
endtask
