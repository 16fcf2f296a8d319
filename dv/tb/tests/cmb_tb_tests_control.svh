// Commands, resets and refused requests in mid-test

// Waits until the deepest memory is a quarter into element e of March C- at its pins, less
// the cycles that the command to follow takes, so that the command lands in that element
task automatic wait_in_element(input int element, input int lead = 0);
  int starts [7] = '{0, 1, 3, 5, 7, 9, 10};
  int deepest;
  int depth;
  int target;
  deepest = 0;
  for (int m = 1; m < NUM_MEMS; m++) begin
    if (MEM_TYPES[type_of(m)].depth > MEM_TYPES[type_of(deepest)].depth) deepest = m;
  end
  depth  = int'(MEM_TYPES[type_of(deepest)].depth);
  target = depth * starts[element] + depth * (starts[element + 1] - starts[element]) / 4 - lead;
  for (int tries = 0; tries < 1000000 && op_seen[deepest] < target; tries++) @(posedge clk);
  if (op_seen[deepest] < target) fail($sformatf("mem %0d never reached element %0d", deepest, element));
endtask

// ABORT in mid-test, then a full run
task automatic test_abort(input int seed);
  logic [31:0] status;
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_in_element(seed % 6);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "aborted March C-");
  reg_write(REG_CTRL, CMD_ABORT);
  clear_irq();

  // PAUSE, then ABORT while paused
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  reg_write(REG_CTRL, CMD_START);
  wait_in_element((seed + 3) % 6);
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "March C- aborted while paused");
  clear_irq();

  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after ABORT");
endtask

// PAUSE and RESUME several times; nothing moves while paused
task automatic test_pause(input int seed);
  logic [31:0] status;
  longint      total;
  int          held [NUM_MEMS];
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  total = model_total_ops(ALL_MEMS);
  for (int round = 0; round < 3; round++) begin
    wait_in_element(seed % 2 + 2 * round);
    reg_read(REG_STATUS, status);
    if (status[ST_BUSY] !== 1'b1) break;
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
    monitor_quiet = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
    reg_write(REG_CTRL, CMD_PAUSE);
    repeat (100 + $urandom_range(300)) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b1 || status[ST_BUSY] !== 1'b1) begin
      fail($sformatf("STATUS %h while paused", status));
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused", m));
    end
    $display("paused at ops %p", held);
    monitor_quiet = 1'b0;
    reg_write(REG_CTRL, CMD_RESUME);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0) fail($sformatf("STATUS %h after RESUME", status));

    // RESUME while still pausing
    reg_write(REG_CTRL, CMD_PAUSE);
    reg_write(REG_CTRL, CMD_RESUME);
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0) fail($sformatf("STATUS %h after PAUSE and RESUME", status));
  end
  wait_done(4 * total + 20000, status);
  check_results(ALL_MEMS, 1'b0, "March C- with pauses");
endtask

// PAUSE while every memory sits in a retention delay. The delays keep counting,
// so PAUSED stays clear until the last of them has run out, and every memory
// then holds at its first op after the delay.
task automatic test_pause_delay(input int seed);
  localparam int DelayCount = 5000;
  localparam int DelayShift = 2;
  localparam int Delay = DelayCount << DelayShift;
  // Cycles between a context's last op and the same op at the pins, with room to spare
  localparam int PinLatency = 50;
  logic   [31:0] status;
  bit            in_delay;
  longint        delay_over;
  longint        paused_at;
  int            held       [NUM_MEMS];
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(delay_elem(DelayCount, DelayShift));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);

  // Every memory has run its first two elements
  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != 2 * int'(MEM_TYPES[type_of(m)].depth)) in_delay = 1'b0;
    end
  end
  if (!in_delay) fail("memories never reached the retention delay");
  delay_over = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (last_op_cycle[m] + Delay > delay_over) delay_over = last_op_cycle[m] + Delay;
  end
  repeat (50 + seed % 200) @(posedge clk);
  reg_write(REG_CTRL, CMD_PAUSE);
  $display("PAUSE at cycle %0d, last delay over at about cycle %0d", cycle, delay_over);

  // Pausing while the delays count
  paused_at = -1;
  while (paused_at < 0 && cycle < delay_over + 2000) begin
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] === 1'b1) paused_at = cycle;
    if (status[ST_BUSY] !== 1'b1) fail($sformatf("STATUS %h while pausing", status));
  end
  if (paused_at < 0) begin
    fail($sformatf("PAUSED not set by cycle %0d, delays over at about %0d", cycle, delay_over));
  end else if (paused_at < delay_over - PinLatency) begin
    fail($sformatf("PAUSED at cycle %0d while a retention delay counts until about %0d",
                   paused_at, delay_over));
  end else begin
    $display("PAUSED at cycle %0d", paused_at);
  end

  // Held at the first op after the delay
  monitor_quiet = 1'b1;
  for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
  repeat (300) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (held[m] != 2 * int'(MEM_TYPES[type_of(m)].depth)) begin
      fail($sformatf("mem %0d at op %0d when paused, not at the first op after the delay", m,
                     held[m]));
    end
    if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused", m));
  end
  monitor_quiet = 1'b0;
  reg_write(REG_CTRL, CMD_RESUME);
  wait_done(100000, status);
  check_results(ALL_MEMS, 1'b0, "retention test paused in its delay");
endtask

// System reset alone in mid-test, with a JTAG access in flight and another
// started during reset, then accesses in the first cycle after reset
task automatic test_system_reset(input int seed);
  logic [31:0]  status;
  logic [31:0]  data;
  logic         error;
  jtag_status_e jstatus;
  longint       started;
  int           lead;
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);

  // Cycles from the start of a JTAG write to its Update-DR
  started = cycle;
  fork
    jtag.write(REG_IRQ_EN, 32'h0, jstatus);
    begin
      @(jtag.update_dr);
      lead = int'(cycle - started);
    end
  join
  if (jstatus != JST_OK) fail($sformatf("JTAG write of IRQ_EN: %s", jstatus.name()));
  reg_write(REG_CTRL, CMD_START);
  wait_in_element(seed % 6, lead);

  // Reset lands just after Update-DR of a JTAG write
  fork
    jtag.write(REG_IRQ_EN, 32'h7, jstatus);
    begin
      @(jtag.update_dr);
      #(1.0 + $urandom_range(3));
      rst_n = 1'b0;
    end
  join
  if (jstatus != JST_NONE) fail($sformatf("JTAG write cut by system reset: %s", jstatus.name()));
  repeat (2) @(posedge clk);
  if (mem_test !== '0) fail($sformatf("mem_test %b in system reset", mem_test));

  // A JTAG access started during reset is not done either
  jtag.write(REG_IRQ_EN, 32'h6, jstatus);
  if (jstatus != JST_NONE) fail($sformatf("JTAG write during system reset: %s", jstatus.name()));
  repeat (10) @(posedge clk);

  // Release; APB and JTAG accesses start in the first cycle after it
  apb.idle_max = 0;
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.read(REG_ID, data, error);
      if (error !== 1'b0 || data !== ID_VALUE) begin
        fail($sformatf("APB read in the first cycle after reset: %h error %b", data, error));
      end
    end
    begin
      @(posedge clk);
      jtag.read(REG_ID, data, jstatus);
      if (jstatus != JST_OK) fail($sformatf("JTAG read right after system reset: %s", jstatus.name()));
      else if (data !== ID_VALUE) fail($sformatf("JTAG read right after system reset: %h", data));
    end
  join
  wait_repair_ready();

  // Nothing of the old test or of the dropped writes is left
  reg_expect(REG_IRQ_EN, 32'h0, '1, "IRQ_EN after the dropped writes");
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after reset");
  reg_expect(REG_MODE, 32'h300, '1, "MODE after reset");
  reg_expect(REG_PROG_SEL, 32'h2, '1, "PROG_SEL after reset");
  reg_expect(REG_CYCLES_LO, 32'h0, '1, "CYCLES_LO after reset");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS after reset");
  reg_write(REG_RESULT_SEL, 32'h0);
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS after reset");
  if (mem_test !== '0) fail("mem_test after reset");

  // A full test still runs
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after system reset");
endtask

// START and BURN in the first cycle after a system reset: the power-up load is
// still running, so both are refused with NOT_READY
task automatic test_start_after_reset(input int seed);
  logic        error;
  longint      start_cycle;
  power_up();
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  apb.idle_max = 0;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.write(REG_CTRL, CMD_START, error);
      start_cycle = cycle;
    end
  join
  if (error !== 1'b1) fail("START accepted right after reset");
  if (repair_ready === 1'b1) fail("repair_ready high right after reset");
  reg_expect(REG_ERROR, 32'h4, 32'h4, "ERROR.NOT_READY after an early START");
  reg_expect(REG_STATUS, 32'h100, 32'h181, "STATUS.FUSE_BUSY during the load");
  $display("START right after reset refused at cycle %0d", start_cycle);
  wait_repair_ready();
  reg_write(REG_ERROR, 32'hF);

  // BURN in the first cycle: always refused, with NOT_READY while not ready
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.write(REG_CTRL, CMD_BURN, error);
      start_cycle = cycle;
    end
  join
  if (error !== 1'b1) fail("BURN accepted right after reset");
  reg_expect(REG_ERROR, 32'h4, 32'h4, "ERROR.NOT_READY after an early BURN");
  $display("BURN right after reset refused at cycle %0d", start_cycle);
  wait_repair_ready();
  reg_write(REG_ERROR, 32'hF);

  // START again once ready runs the whole test
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after an early START");
endtask

// TRST alone during a JTAG access and during a retention delay
task automatic test_trst(input int seed);
  logic [31:0]  status;
  logic [31:0]  data;
  logic [11:0]  captured;
  jtag_status_e jstatus;
  int           depth_max;
  bit           in_delay;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 1, op_w(SRC_D)));
  // 16,000 cycles of delay, about twice what the TRST sequence below takes
  program_add(delay_elem(1000, 4));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);

  // Wait until every memory has written its first element and sits in the delay
  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth)) in_delay = 1'b0;
    end
  end
  if (!in_delay) fail("memories never reached the retention delay");
  repeat (50) @(posedge clk);

  // JTAG write handed over, TCK stopped, then TRST
  jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h1, jstatus, captured, data);
  #(200.0);
  jtag.pulse_trst(30.0);

  // Access in the first TCK cycles after TRST: pending until the
  // acknowledge is seen low, then the answer of the old access is gone
  jtag.select_regacc();
  jtag.regacc_scan(JCMD_NOP, '0, '0, jstatus, captured, data);
  if (jstatus != JST_NONE && jstatus != JST_PENDING) begin
    fail($sformatf("first capture after TRST: %s", jstatus.name()));
  end
  use_jtag = 1'b1;
  reg_expect(REG_ID, ID_VALUE, '1, "ID right after TRST");
  reg_expect(REG_IRQ_EN, 32'h1, '1, "IRQ_EN written once before TRST");

  // TRST right after Update-DR of a write of the same value
  jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h1, jstatus, captured, data);
  jtag.pulse_trst(20.0);
  jtag.select_regacc();
  reg_expect(REG_IRQ_EN, 32'h1, '1, "IRQ_EN after a write cut by TRST");

  // Test-Logic-Reset by TMS alone
  jtag.reset_tap();
  jtag.select_regacc();
  reg_expect(REG_STATUS, 32'h1, 32'h1, "STATUS.BUSY during the delay");
  use_jtag = 1'b0;

  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail("test ended during the TRST sequence, delay too short");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth)) fail($sformatf("mem %0d left the delay early", m));
  end
  wait_done(200000, status);
  check_results(ALL_MEMS, 1'b0, "retention test across TRST");
endtask

// Each case of the program check, the budget check and busy refusals
task automatic expect_start_error(input int error_bit, input string what);
  logic [31:0] status;
  logic [31:0] data;
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_status(ST_BUSY, 1'b0, 2000, status, 2);
  reg_read(REG_ERROR, data);
  if (data !== 32'(1 << error_bit)) begin
    fail($sformatf("%s: ERROR %h, expected bit %0d", what, data, error_bit));
  end
  if (status[ST_DONE] !== 1'b0 || status[ST_ERROR] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h, expected ERROR without DONE", what, status));
  end
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, {what, ": IRQ_STATUS.ERROR"});
  reg_expect(REG_SESSIONS, 32'h0, '1, {what, ": SESSIONS"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != 0) fail($sformatf("%s: mem %0d issued %0d ops", what, m, op_seen[m]));
  end
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_IRQ_STATUS, 32'h7);
endtask

task automatic try_bad_program(input elem_t bad, input int position, input string what);
  elem_t good;
  good = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D));
  program_clear();
  for (int e = 0; e < position; e++) program_add(good);
  program_add(bad);
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail($sformatf("%s: model accepts the program", what));
  host_program(0);
  expect_start_error(ERR_PROG, what);
endtask

task automatic test_errors(input int seed);
  logic [31:0] last_word;
  elem_t       good;
  elem_t       bad;
  logic [31:0] status;
  logic [31:0] data;
  power_up();
  model_setup(2);
  predict_and_arm('0, 1'b0);
  good = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D));

  // No END within 32 elements
  program_clear();
  for (int e = 0; e < PROG_RAM_ELEMS; e++) program_add(good);
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("no END: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "no END");

  bad = good;
  bad.kind = KIND_RSVD;
  try_bad_program(bad, 1, "reserved kind");
  bad = good;
  bad.order = ORDER_RSVD;
  try_bad_program(bad, 0, "reserved order");
  bad = good;
  bad.bg_mode = BGM_RSVD;
  try_bad_program(bad, 2, "reserved index mode");
  bad = good;
  bad.intra = INTRA_RSVD;
  try_bad_program(bad, 1, "reserved intra-word class");
  bad = good;
  bad.loop_mode = LOOP_RSVD;
  try_bad_program(bad, 1, "reserved loop count mode");
  bad = good;
  bad.bg_set = bg_set_e'(4'd10);
  try_bad_program(bad, 0, "background set 10");
  bad = good;
  bad.bg_set = bg_set_e'(4'd15);
  try_bad_program(bad, 3, "background set 15");
  bad = good;
  bad.op_count = 4'd0;
  try_bad_program(bad, 1, "op count 0");
  bad = good;
  bad.op_count = 4'd9;
  try_bad_program(bad, 1, "op count 9");
  bad = good;
  bad.loop_end = 1'b1;
  try_bad_program(bad, 1, "loop end without begin");
  bad = good;
  bad.loop_begin = 1'b1;
  bad.loop_count = 8'd0;
  bad.loop_end   = 1'b1;
  try_bad_program(bad, 0, "fixed loop count 0");

  program_clear();
  good.loop_begin = 1'b1;
  good.loop_count = 8'd2;
  program_add(good);
  program_add(good);
  good.loop_begin = 1'b0;
  good.loop_end   = 1'b1;
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("loop begin in a loop: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "loop begin inside a loop");

  program_clear();
  good.loop_begin = 1'b1;
  good.loop_end   = 1'b0;
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("END in a loop: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "END inside a loop");

  // Budget below the heaviest enabled type, then just enough
  begin
    int heaviest;
    heaviest = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (MEM_TYPES[type_of(m)].weight > heaviest) heaviest = MEM_TYPES[type_of(m)].weight;
    end
    reg_write(REG_PROG_SEL, 32'h2);
    reg_write(REG_BUDGET, 32'(heaviest - 1));
    expect_start_error(ERR_BUDGET, "budget below the heaviest weight");
    reg_write(REG_BUDGET, 32'h0);
    expect_start_error(ERR_BUDGET, "budget 0");
    model_setup(2);
    run_full(2, ALL_MEMS, 1'b0, "budget equal to the heaviest weight", heaviest);
  end

  // A long test to be busy in: START again and configuration writes are refused
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(delay_elem(4000, 2));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  reg_read(REG_PROG_RAM + 12'h1F0, last_word);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL, CMD_START, 1'b1);
  reg_write(REG_MODE, 32'h1, 1'b1);
  reg_write(REG_BUDGET, 32'h5, 1'b1);
  reg_write(REG_PROG_SEL, 32'h1, 1'b1);
  reg_write(REG_MEM_EN, 32'h1, 1'b1);
  reg_write(REG_PROG_RAM + 12'h10, 32'h0, 1'b1);
  reg_write(REG_PROG_RAM + 12'h1F0, 32'h1234, 1'b1);
  reg_expect(REG_MODE, 32'h300, '1, "MODE after a busy write");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET after a busy write");
  reg_expect(REG_PROG_SEL, 32'h0, '1, "PROG_SEL after a busy write");
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN after a busy write");
  reg_expect(REG_PROG_RAM + 12'h10, program_word(1, 0), '1, "PROG_RAM after a busy write");
  reg_expect(REG_PROG_RAM + 12'h1F0, last_word, '1, "PROG_RAM[31] after a busy write");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after refused busy writes");
  reg_write(REG_IRQ_EN, 32'h3);
  reg_write(REG_IRQ_EN, 32'h7);
  reg_write(REG_RESULT_SEL, 32'h0);
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail("test ended before the busy checks, delay too short");
  wait_done(100000, status);
  check_results(ALL_MEMS, 1'b0, "test with refused writes");
endtask

// Slow TCK with gaps, set-up and results by JTAG while APB traffic runs
task automatic test_jtag_slow(input int seed);
  logic [31:0] status;
  logic [31:0] result;
  bit          stop;
  int          apb_reads;
  power_up();
  jtag.gap_min     = 0.0;
  jtag.gap_max     = 300.0;
  use_jtag         = 1'b1;
  apb.idle_max     = 2;
  stop             = 1'b0;
  apb_reads        = 0;
  model_setup(1);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(1, ALL_MEMS);
  clear_irq();
  budget_peak = 0;

  // START, DONE and one result window at 5 MHz. An access there costs ten
  // times the simulated time of one at 50 MHz, so set-up and the rest of the
  // read-back go at full speed.
  jtag.half_period = 100.0;
  jtag.gap_max     = 1000.0;
  fork
    begin
      reg_write(REG_CTRL, CMD_START);
      wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
      reg_write(REG_RESULT_SEL, 32'h0);
      reg_read(REG_RESULT_STATUS, result);
      if (result[1:0] !== 2'b01) fail($sformatf("slow JTAG: mem 0 RESULT_STATUS %h", result));
      stop = 1'b1;
    end
    begin
      logic [31:0] data;
      logic        error;
      while (!stop) begin
        apb.read(REG_ID, data, error);
        if (data !== ID_VALUE || error !== 1'b0) fail($sformatf("APB ID read %h", data));
        apb.read(REG_BUDGET, data, error);
        apb_reads += 2;
      end
    end
  join
  $display("%0d APB reads beside %0d JTAG scans", apb_reads, jtag.scans);

  // Fast TCK with random gaps
  jtag.half_period = 10.0;
  jtag.gap_max     = 300.0;
  check_results(ALL_MEMS, 1'b0, "MATS+ by slow JTAG beside APB traffic");
  if (irq !== 1'b1) fail("slow JTAG: irq low with IRQ_STATUS.DONE and IRQ_EN.DONE set");
  clear_irq();
endtask
