// Requests that meet the diagnosis log, the fuse controller and each reset

// START and BURN around the rise of repair_ready, and STATUS read there
task automatic test_collide_ready(input int seed);
  logic [31:0] status;
  logic [31:0] value;
  logic        error;
  longint      release_edge;
  longint      ready;
  longint      done;
  int          ready_at;

  power_up();
  collide_calibrate();
  model_setup(2);

  // The load's length from release to repair_ready
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  @(posedge clk);
  release_edge = cycle;
  rst_n <= 1'b1;
  wait_change(2, release_edge, 200000, ready, "load calibration");
  ready_at = int'(ready - release_edge);
  $display("collide: repair_ready rises %0d edges after the release", ready_at);

  for (int command = 0; command < 3; command++) begin
    for (int k = ready_at - 3; k <= ready_at + 3; k++) begin
      longint landing;
      string  what;
      what = $sformatf("%s landing at %0d from repair_ready",
                       command == 0 ? "START" : command == 1 ? "BURN" : "STATUS read", k - ready_at);
      rst_n = 1'b0;
      repeat (5) @(posedge clk);
      @(posedge clk);
      release_edge = cycle;
      rst_n <= 1'b1;
      predict_and_arm(ALL_MEMS, 1'b0);
      while (cycle < release_edge + k - apb_effect) @(posedge clk);
      if (command == 2) apb.read(REG_STATUS, value, error);
      else apb.write(REG_CTRL, command == 0 ? CMD_START : CMD_BURN, error);
      landing = release_edge + k;
      wait_change(2, release_edge, 200000, ready, what);
      $display("%s: repair_ready at %0d, error %b, read %h", what, ready - release_edge, error, value);
      if (ready != release_edge + ready_at) fail($sformatf("%s: load of %0d edges, %0d before",
                                                           what, ready - release_edge, ready_at));

      // An access landing at edge L is decided in the cycle from L - 2 to L - 1. repair_ready
      // has no output register, so the first cycle in which it reads high (from its rising
      // edge on) is the one decided for an access landing two edges after the rise.
      ready = ready + 2;

      // In the cycle in which repair_ready rises the outcome is not given
      if (command < 2) begin
        if (landing < ready && error !== 1'b1) fail($sformatf("%s: accepted before repair-ready", what));
        if (landing > ready && error !== 1'b0) fail($sformatf("%s: refused after repair-ready", what));
        reg_read(REG_ERROR, value);
        if (value[ERR_NOT_READY] !== error) fail($sformatf("%s: ERROR %h, refused %b", what, value, error));
        reg_write(REG_ERROR, 32'h3F);
        if (command == 0 && error === 1'b0) begin
          wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
          check_results(ALL_MEMS, 1'b0, what);
        end else if (command == 0) begin
          repeat (200) @(posedge clk);
          reg_expect(REG_STATUS, 32'h0, 32'h3, {what, ": STATUS after a refused START"});
          reg_expect(REG_SESSIONS, 32'h0, '1, {what, ": SESSIONS"});
          for (int m = 0; m < NUM_MEMS; m++) begin
            if (op_seen[m] != 0) fail($sformatf("%s: mem %0d issued %0d ops", what, m, op_seen[m]));
          end
        end else if (error === 1'b0) begin
          wait_status(ST_FUSE_BUSY, 1'b0, 20000, status, 20);
          reg_expect(REG_FUSE_STATUS, 32'h2 << 25, 32'h7 << 25, {what, ": BURN_RESULT NOTHING"});
        end
      end else begin
        if (error !== 1'b0) fail($sformatf("%s: refused", what));
        if (landing >= ready && value[ST_REPAIR_READY] !== 1'b1) fail($sformatf("%s: REPAIR_READY clear",
                                                                                what));
        if (landing < ready && value[ST_REPAIR_READY] !== 1'b0) fail($sformatf("%s: REPAIR_READY early",
                                                                               what));
        if (value[ST_FUSE_BUSY] !== !value[ST_REPAIR_READY]) fail($sformatf("%s: STATUS %h", what, value));
      end
    end
  end
endtask

// The diagnosis log meeting its readers: an empty-log read as the first record
// arrives, pops of both masters in one cycle, and a JTAG pop against START
task automatic collide_log_run(input logic [NUM_MEMS-1:0] enables);
  logic [31:0] status;
  predict_and_arm(enables, 1'b1);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_CTRL, CMD_START);
  wait_status(ST_DONE, 1'b1, 5000, status, 5);
endtask

task automatic test_collide_log(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         value;
  logic [31:0]         words [3];
  logic [31:0]         unused;
  logic                error;
  logic                apb_error;
  longint              start;
  longint              done;
  int                  lone;
  int                  first_valid;
  int                  empty_reads;
  int                  valid_reads;
  int                  count;
  jtag_status_e        jstatus;
  bit          [95:0]  expected;
  elem_t               elem;

  power_up();
  collide_calibrate();

  // The smallest memory alone fails every read of its second pass, fewer
  // records than the log holds
  lone = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (MEM_TYPES[type_of(m)].depth < MEM_TYPES[type_of(lone)].depth) lone = m;
  enables = NUM_MEMS'(1) << lone;
  collide_program(1'b1);
  model_setup(0);
  host_setup(0, enables);
  set_diag_mode(DIAG_FULL_LOG);

  // First record: LOG_DATA0 polled from START on
  predict_and_arm(enables, 1'b1);
  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  cmb_model_set_session(lone, 0);
  void'(cmb_model_get_log(lone, 0, expected));
  if (cmb_model_log_count(lone) >= 32) fail("collide log: the run fills the log");
  @(posedge clk);
  start = cycle;
  apb.write(REG_CTRL, CMD_START, error);
  first_valid = -1;
  while (first_valid < 0 && cycle - start < 5000) begin
    apb.read(REG_LOG_DATA0, value, error);
    if (value[31] === 1'b1) first_valid = int'(cycle - start);
  end
  wait_status(ST_DONE, 1'b1, 5000, value, 5);
  $display("collide: first record read %0d edges after the START call", first_valid);

  // Empty-log read in each cycle around the arrival: a valid word 0 comes with a
  // live snapshot, an empty one with none. The poll above read every apb_complete
  // edges, so the arrival lies within that many edges before first_valid.
  empty_reads = 0;
  valid_reads = 0;
  for (int k = first_valid - 2 * apb_complete - 2; k <= first_valid - apb_complete + 1; k++) begin
    string what;
    what = $sformatf("LOG_DATA0 read completing at %0d from the first valid one",
                     k + apb_complete - first_valid);
    predict_and_arm(enables, 1'b1);
    @(posedge clk);
    start = cycle;
    apb.write(REG_CTRL, CMD_START, error);
    while (cycle < start + k) @(posedge clk);
    apb.read(REG_LOG_DATA0, words[0], error);
    done = cycle;
    apb.read(REG_LOG_DATA1, words[1], error);
    apb.read(REG_LOG_DATA2, words[2], error);
    apb.write(REG_LOG_POP, 32'h1, apb_error);
    $display("%s: %0d, word 0 %h, pop %s", what, done - start, words[0], apb_error ? "refused" : "accepted");
    if (words[0][31] === 1'b1) begin
      if (apb_error !== 1'b0) fail($sformatf("%s: pop refused after a valid read", what));
      if ({words[2], words[1], words[0]} !== expected) begin
        fail($sformatf("%s: record %s, model %s", what, record_text({words[2], words[1], words[0]}),
                       record_text(expected)));
      end
    end else begin
      if (words[0] !== '0 || words[1] !== '0 || words[2] !== '0) begin
        fail($sformatf("%s: empty log read %h %h %h", what, words[0], words[1], words[2]));
      end
      if (apb_error !== 1'b1) fail($sformatf("%s: pop accepted after an empty read", what));
    end
    if (done - start >= first_valid && words[0][31] !== 1'b1) begin
      fail($sformatf("%s: empty, one run earlier it was not", what));
    end
    if (words[0][31] === 1'b1) valid_reads++;
    else if (valid_reads > 0) fail($sformatf("%s: empty after a valid read one edge earlier", what));
    else empty_reads++;
    wait_status(ST_DONE, 1'b1, 5000, value, 5);
    diag_status_read(value);
    if (int'(value[5:0]) != cmb_model_log_count(lone) - (apb_error ? 0 : 1)) begin
      fail($sformatf("%s: LOG_STATUS %h at DONE", what, value));
    end
  end
  if (empty_reads == 0 || valid_reads == 0) begin
    fail($sformatf("empty-log reads: %0d empty and %0d valid, the sweep missed the arrival", empty_reads,
                   valid_reads));
  end

  // Pops of both masters, each with a live snapshot of the head record: exactly
  // one is accepted, APB's when they meet
  diag_forget();
  collide_log_run(enables);
  for (int k = host_tie - 3; k <= host_tie + 3; k++) begin
    logic [31:0] jtag_words [3];
    logic [31:0] count_before;
    logic [31:0] count_after;
    bit          apb_wins;
    string       what;
    what = $sformatf("pops, APB at %0d from the tie", k - host_tie);
    diag_status_read(count_before);
    for (int w = 0; w < 3; w++) begin
      reg_read(REG_LOG_DATA0 + 12'(4 * w), words[w]);
      jtag.read(REG_LOG_DATA0 + 12'(4 * w), jtag_words[w], jstatus);
    end
    if (words[0] !== jtag_words[0] || words[0][31] !== 1'b1) fail($sformatf("%s: heads %h and %h",
                                                                            what, words[0], jtag_words[0]));
    meet(REG_LOG_POP, 32'h1, 1'b1, REG_LOG_POP, 32'h1, k, start, apb_error, unused, done);
    jtag_answer(jstatus, unused);
    diag_status_read(count_after);
    apb_wins = k <= host_tie;
    $display("%s: APB %s, JTAG %s, COUNT %0d to %0d", what, apb_error ? "refused" : "accepted",
             jstatus.name(), count_before[5:0], count_after[5:0]);
    if (apb_error !== !apb_wins) fail($sformatf("%s: APB pop %s", what, apb_error ? "refused" : "accepted"));
    if (jstatus != (apb_wins ? JST_ERR : JST_OK)) fail($sformatf("%s: JTAG pop %s", what, jstatus.name()));
    if (count_after[5:0] != count_before[5:0] - 1) fail($sformatf("%s: COUNT %0d to %0d",
                                                                  what, count_before[5:0], count_after[5:0]));
    if (apb_error === 1'b0 || jstatus == JST_OK) diag_take({words[2], words[1], words[0]});
  end
  diag_drain_now("pops of both masters");
  diag_compare(enables, DIAG_FULL_LOG, "pops of both masters");

  // A JTAG pop against an APB START: the pop is accepted only when it goes first
  for (int k = host_tie - 3; k <= host_tie + 3; k++) begin
    string what;
    what = $sformatf("JTAG pop, APB START at %0d from the tie", k - host_tie);
    diag_forget();
    for (int w = 0; w < 3; w++) jtag.read(REG_LOG_DATA0 + 12'(4 * w), words[w], jstatus);
    predict_and_arm(enables, 1'b1);
    reg_write(REG_IRQ_STATUS, 32'h7);
    meet(REG_LOG_POP, 32'h1, 1'b1, REG_CTRL, CMD_START, k, start, apb_error, unused, done);
    jtag_answer(jstatus, unused);
    $display("%s: START %s, JTAG pop %s", what, apb_error ? "refused" : "accepted", jstatus.name());
    if (apb_error !== 1'b0) fail($sformatf("%s: START refused", what));
    if (jstatus != (k <= host_tie ? JST_ERR : JST_OK)) fail($sformatf("%s: JTAG pop %s",
                                                                      what, jstatus.name()));
    wait_status(ST_DONE, 1'b1, 5000, value, 5);
    if (k == host_tie + 3) begin
      diag_drain_now("JTAG pop against START");
      check_results(enables, 1'b0, "JTAG pop against START");
      diag_compare(enables, DIAG_FULL_LOG, "JTAG pop against START");
    end else begin
      diag_status_read(value);
      count = cmb_model_log_count(lone);
      if (int'(value[5:0]) != count) fail($sformatf("%s: COUNT %0d after the run, model %0d",
                                                    what, value[5:0], count));
    end
  end

  // The last record popped by JTAG against CONTINUE by APB, at every fill of a
  // long run: CONTINUE takes effect only behind the pop, since DRAINED needs an
  // empty log
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd8;
  program_add(elem);
  program_add(end_elem());
  enables = NUM_MEMS'(1);
  model_setup(0);
  host_setup(0, enables);
  set_diag_mode(DIAG_FULL_LOG);
  diag_forget();
  predict_and_arm(enables, 1'b1);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  for (int k = host_tie - 3; k <= host_tie + 3; k++) begin
    logic [31:0] status;
    bit          continued;
    int          held;
    int          tries;
    string       what;
    what = $sformatf("JTAG pop of the last record, APB CONTINUE at %0d from the tie", k - host_tie);
    wait_status(ST_LOG_FULL, 1'b1, 20000, status, 5);

    // Down to one record with nothing queued behind it
    tries = 0;
    do begin
      diag_status_read(value);
      if (value[5:0] > 1) diag_pop(int'(value[5:0]) - 1);
      repeat (100) @(posedge clk);
      diag_status_read(value);
      tries++;
    end while (value[5:0] != 1 && tries < 20);
    if (value[5:0] != 1 || value[LOG_DRAINED] !== 1'b0) fail($sformatf("%s: LOG_STATUS %h before the pop",
                                                                       what, value));
    for (int w = 0; w < 3; w++) jtag.read(REG_LOG_DATA0 + 12'(4 * w), words[w], jstatus);
    held = op_seen[0];
    meet(REG_LOG_POP, 32'h1, 1'b1, REG_CTRL, CMD_CONTINUE, k, start, apb_error, unused, done);
    jtag_answer(jstatus, unused);
    if (jstatus == JST_OK) diag_take({words[2], words[1], words[0]});

    // The log may have filled again since, so the ops tell whether CONTINUE took
    continued = op_seen[0] != held;
    $display("%s: JTAG pop %s, %0d ops behind it", what, jstatus.name(), op_seen[0] - held);
    if (jstatus != JST_OK || apb_error !== 1'b0) fail($sformatf("%s: pop %s, CONTINUE error %b",
                                                                what, jstatus.name(), apb_error));
    if (continued !== (k > host_tie)) begin
      fail($sformatf("%s: CONTINUE %s",
                     what, continued ? "took effect ahead of the pop" : "had no effect behind the pop"));
    end
    if (!continued) begin
      diag_status_read(value);
      if (value[5:0] != 0 || value[LOG_DRAINED] !== 1'b1) fail($sformatf("%s: LOG_STATUS %h after the pop",
                                                                         what, value));
      reg_write(REG_CTRL, CMD_CONTINUE);
      reg_expect(REG_STATUS, 32'h0, 32'h40, {what, ": LOG_FULL after a second CONTINUE"});
    end
  end
  collide_drain_to_done("pop against CONTINUE");
  check_results(enables, 1'b0, "pop against CONTINUE");
  diag_compare(enables, DIAG_FULL_LOG, "pop against CONTINUE");
endtask

// A pop landing around the cycle in which the 32nd record arrives, so that the
// count reaches 32 or stops at 31 and LOG_FULL follows a record later. The log
// may remove the head some cycles after the pop's access, so the sweep is wide
// and only checks that no record is lost or taken twice and that LOG_FULL
// never comes earlier than without the pop.
task automatic collide_fill_run(input logic [NUM_MEMS-1:0] enables, input int pop_at,
                                output longint start, input string what);
  logic [31:0] words [3];
  logic        error;
  predict_and_arm(enables, 1'b1);
  diag_forget();
  reg_write(REG_IRQ_STATUS, 32'h7);
  @(posedge clk);
  start = cycle;
  apb.write(REG_CTRL, CMD_START, error);

  // Snapshot of the first record as soon as it is in
  do apb.read(REG_LOG_DATA0, words[0], error); while (words[0][31] !== 1'b1 && cycle - start < 5000);
  apb.read(REG_LOG_DATA1, words[1], error);
  apb.read(REG_LOG_DATA2, words[2], error);
  if (pop_at > 0) begin
    if (cycle >= start + pop_at - apb_effect) fail($sformatf("%s: the first record came too late", what));
    while (cycle < start + pop_at - apb_effect) @(posedge clk);
    apb.write(REG_LOG_POP, 32'h1, error);
    if (error !== 1'b0) fail($sformatf("%s: pop of a live snapshot refused", what));
    else diag_take({words[2], words[1], words[0]});
  end
  collide_drain_to_done(what);
  check_results(enables, 1'b0, what);
  diag_compare(enables, DIAG_FULL_LOG, what);
endtask

task automatic test_collide_fill(input int seed);
  logic [NUM_MEMS-1:0] enables;
  longint              start;
  longint              at_edge;
  int                  full_at;

  power_up();
  collide_calibrate();
  enables = NUM_MEMS'(1);
  collide_program(1'b1);
  model_setup(0);
  host_setup(0, enables);
  set_diag_mode(DIAG_FULL_LOG);
  reg_write(REG_IRQ_EN, 32'h2);

  // LOG_FULL shows at irq at full_at, so the 32nd record arrived in the cycle
  // that a pop landing at full_at - 1 is decided in
  collide_fill_run(enables, 0, start, "fill calibration");
  full_at = int'(change_after(0, start) - start);
  $display("collide: LOG_FULL shows at irq %0d edges after the START call", full_at);
  for (int offset = -8; offset <= 2; offset++) begin
    string what;
    what = $sformatf("pop landing %0d from the 32nd record", offset);
    collide_fill_run(enables, full_at - 1 + offset, start, what);
    at_edge = change_after(0, start);
    $display("%s: LOG_FULL at irq %0d", what, at_edge - start);
    if (at_edge < start + full_at) begin
      fail($sformatf("%s: LOG_FULL at %0d, %0d without the pop", what, at_edge - start, full_at));
    end
  end
endtask

// TRST on each side of the TCK edge that hands a JTAG write over, while APB
// keeps writing and reading another register
bit collide_traffic = 1'b0;

task automatic collide_apb_traffic(input string what);
  logic [31:0] value;
  logic        error;
  int          accesses;
  accesses = 0;
  while (collide_traffic) begin
    logic [31:0] written;
    written = 32'(1 + $urandom_range(16'hFFFE));
    apb.write(REG_BUDGET, written, error);
    apb.read(REG_BUDGET, value, error);
    if (error !== 1'b0 || value !== written) fail($sformatf("%s: BUDGET read %h after writing %h",
                                                            what, value, written));
    accesses++;
  end
  if (accesses == 0) fail($sformatf("%s: no APB access during the reset", what));
endtask

task automatic test_collide_trst(input int seed);
  real          offsets [8] = '{2.0, 8.0, 14.0, 18.0, 19.5, 20.5, 24.0, 36.0};
  logic [31:0]  data;
  logic [31:0]  value;
  logic [11:0]  captured;
  jtag_status_e status;

  power_up();
  apb.idle_max = 0;
  reg_write(REG_IRQ_EN, 32'h0);
  foreach (offsets[i]) begin
    logic [31:0] written;
    bit          handed;
    string       what;
    what    = $sformatf("TRST %0.1f ns after Update-DR", offsets[i]);
    written = 32'(1 + i % 7);
    handed  = offsets[i] > 20.0;
    reg_write(REG_IRQ_EN, 32'h0);
    collide_traffic = 1'b1;
    fork
      collide_apb_traffic(what);
      begin
        fork
          jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, written, status, captured, data);
          begin
            @(jtag.update_dr);
            #(offsets[i]);
            jtag.pulse_trst(30.0);
          end
        join
        repeat (50) @(posedge clk);
        collide_traffic = 1'b0;
      end
    join
    jtag.select_regacc();
    jtag_answer(status, data);
    repeat (100) @(posedge clk);
    reg_read(REG_IRQ_EN, value);
    $display("%s: IRQ_EN %h, first answer %s", what, value, status.name());
    if (status != JST_NONE) fail($sformatf("%s: answer %s, expected not done", what, status.name()));
    if (value !== (handed ? written : 32'h0)) begin
      fail($sformatf("%s: IRQ_EN %h, expected %h", what, value, handed ? written : 32'h0));
    end

    // Never run again
    reg_write(REG_IRQ_EN, 32'h0);
    repeat (300) @(posedge clk);
    reg_expect(REG_IRQ_EN, 32'h0, '1, {what, ": IRQ_EN after an APB write"});
    use_jtag = 1'b1;
    reg_expect(REG_ID, ID_VALUE, '1, {what, ": first access after TRST"});
    use_jtag = 1'b0;
  end
endtask

// A JTAG write whose Update-DR falls on either side of the end of a system
// reset, and APB writes held or started across it
task automatic test_collide_reset(input int seed);
  real          offsets [13] = '{-200.0, -100.0, -60.0, -40.0, -30.0, -20.0, -10.0, -2.0, 2.0, 10.0,
                                19.0, 21.0, 29.0};
  logic [31:0]  data;
  logic [31:0]  value;
  logic [11:0]  captured;
  logic         error;
  jtag_status_e status;
  realtime      scan_start;
  realtime      update_lead;

  power_up();
  apb.idle_max = 0;

  // Time from the start of a scan to its Update-DR
  @(posedge clk);
  scan_start = $realtime;
  fork
    jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h0, status, captured, data);
    begin
      @(jtag.update_dr);
      update_lead = $realtime - scan_start;
    end
  join
  jtag_answer(status, data);

  foreach (offsets[i]) begin
    logic [31:0] written;
    string       what;
    what    = $sformatf("system reset released %0.1f ns from Update-DR", offsets[i]);
    written = 32'(1 + i % 7);
    @(posedge clk);
    rst_n = 1'b0;
    fork
      jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, written, status, captured, data);
      begin
        #(update_lead + offsets[i]);
        rst_n = 1'b1;
      end
    join

    // First access after the release, from both masters
    apb.read(REG_ID, data, error);
    if (error !== 1'b0 || data !== ID_VALUE) fail($sformatf("%s: APB ID %h error %b", what, data, error));
    jtag_answer(status, data);
    wait_repair_ready();
    repeat (50) @(posedge clk);
    reg_read(REG_IRQ_EN, value);
    $display("%s: answer %s, IRQ_EN %h", what, status.name(), value);
    if (status != JST_OK && status != JST_NONE) fail($sformatf("%s: answer %s", what, status.name()));
    if (offsets[i] > 0.0 && status != JST_NONE) fail($sformatf("%s: an access open in reset answered %s",
                                                               what, status.name()));
    if (offsets[i] <= -100.0 && status != JST_OK) fail($sformatf("%s: an access after the reset answered %s",
                                                                 what, status.name()));
    if (value !== (status == JST_OK ? written : 32'h0)) fail($sformatf("%s: IRQ_EN %h", what, value));
    reg_write(REG_IRQ_EN, 32'h0);
  end

  // APB writes across the release: a write that completes without error takes effect
  for (int k = -3; k <= 3; k++) begin
    longint release_edge;
    string  what;
    what = $sformatf("APB write called %0d edges from the release", k);
    @(posedge clk);
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    release_edge = cycle + 3;
    fork
      begin
        while (cycle < release_edge) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        while (cycle < release_edge + k) @(posedge clk);
        apb.write(REG_IRQ_EN, 32'h5, error);
      end
    join
    wait_repair_ready();
    reg_read(REG_IRQ_EN, value);
    $display("%s: error %b, IRQ_EN %h", what, error, value);
    if (error === 1'b0 && value !== 32'h5) fail($sformatf("%s: completed, but IRQ_EN %h", what, value));
    if (error === 1'b1 && value !== 32'h0) fail($sformatf("%s: refused, but IRQ_EN %h", what, value));
  end

  // An APB write whose setup phase meets the fall of reset waits for the release
  fork
    begin
      apb.write(REG_IRQ_EN, 32'h6, error);
    end
    begin
      @(posedge clk);
      #0.1;
      rst_n = 1'b0;
      repeat (10) @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  wait_repair_ready();
  reg_read(REG_IRQ_EN, value);
  $display("APB write open across a reset: error %b, IRQ_EN %h", error, value);
  if (error === 1'b0 && value !== 32'h6) fail($sformatf("APB write open across a reset: completed, IRQ_EN %h",
                                                        value));
  if (error === 1'b1 && value !== 32'h0) fail($sformatf("APB write open across a reset: refused, IRQ_EN %h",
                                                        value));

  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after the resets");
endtask

// Load results against the model's decode of the array
task automatic collide_load_check(input int images, input string what);
  logic [31:0] fuse_status;
  logic [31:0] error;
  reg_read(REG_FUSE_STATUS, fuse_status);
  if (fuse_status[7:0] != 8'(images) || fuse_status[15:8] != 8'(cmb_fuse_bad_images()) ||
      fuse_status[24:16] != 9'(cmb_fuse_next_word()) || fuse_status[27:25] != 3'(MODEL_BURN_NONE)) begin
    fail($sformatf("%s: FUSE_STATUS %h, model images %0d bad %0d next word %0d", what, fuse_status, images,
                   cmb_fuse_bad_images(), cmb_fuse_next_word()));
  end
  reg_read(REG_ERROR, error);
  if (error[ERR_IMAGE] !== (cmb_fuse_bad_images() > 0)) fail($sformatf("%s: ERROR %h", what, error));
  repair_compare(what);
  repair_results_compare(what);
  reg_write(REG_ERROR, 32'h3F);
endtask

// Commands of both masters during a burn, START and BURN around its end, and
// a system reset at points of the power-up load up to its last cycle
task automatic test_collide_fuse(input int seed);
  logic [31:0]  status;
  logic [31:0]  value;
  logic         error;
  longint       start;
  longint       release_edge;
  longint       ready;
  int           images;
  int           ready_at;
  int           end_at;
  int           coarse;
  int           ta;

  power_up();
  collide_calibrate();
  ta = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == TYPE_TA) ta = m;

  // A soft repair on ta gives a burn bits to program, each pulse 200 cycles long
  model_setup(2);
  clear_spare_faults();
  stuck_word(ta, 3, 1, 4);
  repair_start(NUM_MEMS'(1) << ta, 3);
  repair_finish(NUM_MEMS'(1) << ta, 1'b0, "soft repair for the burn");
  tb_repair_mode  = 1'b0;
  monitor_repeats = 1'b0;
  reg_write(REG_FUSE_PULSE, 32'd200);

  // During the burn: START and BURN refused from both masters without an
  // ERROR bit, the other commands change nothing, other registers work
  reg_write(REG_CTRL, CMD_BURN);
  reg_write(REG_CTRL, CMD_START, 1'b1);
  reg_write(REG_CTRL, CMD_BURN, 1'b1);
  use_jtag = 1'b1;
  reg_write(REG_CTRL, CMD_START, 1'b1);
  reg_write(REG_CTRL, CMD_BURN, 1'b1);
  use_jtag = 1'b0;
  reg_write(REG_CTRL, CMD_ABORT);
  reg_write(REG_CTRL, CMD_PAUSE);
  reg_write(REG_CTRL, CMD_RESUME);
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_write(REG_IRQ_EN, 32'h5);
  reg_expect(REG_IRQ_EN, 32'h5, '1, "IRQ_EN during a burn");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after commands refused in a burn");
  reg_expect(REG_STATUS, 32'h100, 32'h10D, "STATUS during a burn");
  wait_status(ST_FUSE_BUSY, 1'b0, 400000, status, 20);
  reg_expect(REG_FUSE_STATUS, 32'(MODEL_BURN_GOOD) << 25, 32'h7 << 25, "BURN_RESULT after commands in a burn");
  reg_expect(REG_STATUS, 32'h0, 32'h10D, "STATUS after commands in a burn");
  reg_write(REG_IRQ_STATUS, 32'h7);

  // An image of random spares in the array instead, so a load restores spares
  // and a BURN finds nothing new
  model_setup(2);
  cmb_fuse_clear();
  void'(random_image(0, 60));
  efuse_from_model();
  images = cmb_fuse_load();
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  @(posedge clk);
  release_edge = cycle;
  rst_n <= 1'b1;
  wait_change(2, release_edge, 200000, ready, "load calibration");
  ready_at = int'(ready - release_edge);
  collide_load_check(images, "load of the image");

  // End of a burn with nothing to burn: STATUS polled, then read in each cycle
  // around the first read that shows FUSE_BUSY clear
  @(posedge clk);
  start = cycle;
  apb.write(REG_CTRL, CMD_BURN, error);
  coarse = -1;
  while (coarse < 0 && cycle - start < 200000) begin
    longint called;
    @(posedge clk);
    called = cycle;
    apb.read(REG_STATUS, value, error);
    if (value[ST_FUSE_BUSY] === 1'b0) coarse = int'(called + apb_effect - start);
  end
  end_at = -1;
  for (int k = coarse - apb_complete - 1; k <= coarse && end_at < 0; k++) begin
    @(posedge clk);
    start = cycle;
    apb.write(REG_CTRL, CMD_BURN, error);
    while (cycle < start + k - apb_effect) @(posedge clk);
    apb.read(REG_STATUS, value, error);
    if (value[ST_FUSE_BUSY] === 1'b0) end_at = k;
    wait_status(ST_FUSE_BUSY, 1'b0, 200000, status, 20);
  end
  $display("collide: a burn with nothing to burn ends in the cycle of a landing %0d edges after its call",
           end_at);
  if (end_at < 0 || end_at == coarse - apb_complete - 1) fail("burn end not found between the polls");

  for (int command = 0; command < 2; command++) begin
    for (int k = end_at - 3; k <= end_at + 3; k++) begin
      string what;
      what = $sformatf("%s landing at %0d from the end of a burn",
                       command == 0 ? "START" : "BURN", k - end_at);
      predict_and_arm(ALL_MEMS, 1'b0);
      clear_irq();
      @(posedge clk);
      start = cycle;
      apb.write(REG_CTRL, CMD_BURN, error);
      while (cycle < start + k - apb_effect) @(posedge clk);
      apb.write(REG_CTRL, command == 0 ? CMD_START : CMD_BURN, error);
      $display("%s: %s", what, error ? "refused" : "accepted");
      if (k < end_at && error !== 1'b1) fail($sformatf("%s: accepted while the burn runs", what));
      if (k > end_at && error !== 1'b0) fail($sformatf("%s: refused after the burn", what));
      reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
      if (command == 0 && error === 1'b0) begin
        wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
        check_results(ALL_MEMS, 1'b0, what);
      end
      wait_status(ST_FUSE_BUSY, 1'b0, 200000, status, 20);
      reg_expect(REG_FUSE_STATUS, 32'(MODEL_BURN_NOTHING) << 25, 32'h7 << 25, {what, ": BURN_RESULT"});
    end
  end

  // System reset during the load, up to the cycles around its end: a whole
  // new load follows the second release
  for (int index = 0; index < 8; index++) begin
    int    offset;
    string what;
    offset = index < 3 ? (index == 0 ? 1 : index == 1 ? 100 : 700) : ready_at - 5 + index;
    what = $sformatf("system reset %0d edges into the load", offset);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(posedge clk);
    release_edge = cycle;
    rst_n <= 1'b1;
    while (cycle < release_edge + offset) @(posedge clk);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(posedge clk);
    release_edge = cycle;
    rst_n <= 1'b1;
    wait_change(2, release_edge, 200000, ready, what);
    $display("%s: the next load took %0d edges", what, ready - release_edge);
    if (ready != release_edge + ready_at) fail($sformatf("%s: load of %0d edges, %0d whole",
                                                         what, ready - release_edge, ready_at));
    collide_load_check(images, what);
  end
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after the loads");
endtask
