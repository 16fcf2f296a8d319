// Commands, program writes and repair passes that meet the running engine

// ABORT and PAUSE around the end of a run
task automatic test_collide_end(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         status;
  logic [31:0]         unused;
  logic                error;
  longint              start;
  longint              done;
  longint              at_edge;
  int                  done_at;
  jtag_status_e        jstatus;

  power_up();
  collide_calibrate();
  enables = NUM_MEMS'(1);
  collide_program(1'b0);
  model_setup(0);
  host_setup(0, enables);
  reg_write(REG_IRQ_EN, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'h7);
  predict_and_arm(enables, 1'b0);
  jtag_at_edge(REG_CTRL, CMD_START, start);
  wait_change(0, start, 5000, at_edge, "DONE calibration");
  done_at = int'(at_edge - start);
  jtag_answer(jstatus, unused);
  check_results(enables, 1'b0, "command calibration run");

  // ABORT, then PAUSE, from well before the last op to after DONE
  for (int command = 0; command < 2; command++) begin
    for (int k = done_at - apb_effect - 40; k <= done_at - apb_effect + 3;
         k += (k < done_at - apb_effect - 4) ? 12 : 1) begin
      longint command_at;
      string  what;
      what = $sformatf("%s at %0d from DONE", command == 0 ? "ABORT" : "PAUSE",
                       k + apb_effect - done_at);
      reg_write(REG_IRQ_STATUS, 32'h1);
      predict_and_arm(enables, 1'b0);
      meet(REG_CTRL, CMD_START, 1'b1, REG_CTRL, command == 0 ? CMD_ABORT : CMD_PAUSE, k, start,
           error, unused, done);
      jtag_answer(jstatus, unused);
      repeat (300) @(posedge clk);
      reg_read(REG_STATUS, status);
      command_at = start + k + apb_effect;
      $display("%s: STATUS %h, %0d of %0d ops", what, status, op_seen[0], op_expected[0]);
      if (error !== 1'b0 || jstatus != JST_OK) fail($sformatf("%s: APB error %b, JTAG %s",
                                                              what, error, jstatus.name()));

      if (command == 0) begin
        if (status[ST_DONE] !== 1'b1 || status[ST_BUSY] !== 1'b0 || status[ST_PAUSED] !== 1'b0) begin
          fail($sformatf("%s: STATUS %h", what, status));
        end
        if (command_at < start + done_at && status[ST_ABORTED] !== 1'b1) begin
          fail($sformatf("%s: ABORT while busy left ABORTED clear", what));
        end
        if (command_at > start + done_at && status[ST_ABORTED] !== 1'b0) begin
          fail($sformatf("%s: ABORT after DONE aborted", what));
        end
        if (status[ST_PASS] !== !status[ST_ABORTED]) fail($sformatf("%s: PASS and ABORTED in %h",
                                                                    what, status));
        if (status[ST_ABORTED] !== 1'b1 && op_seen[0] != op_expected[0]) begin
          fail($sformatf("%s: %0d of %0d ops without ABORTED", what, op_seen[0], op_expected[0]));
        end
      end else begin
        if (status[ST_PAUSED] === 1'b1) begin
          if (command_at > start + done_at) fail($sformatf("%s: PAUSE after DONE paused", what));
          if (status[ST_BUSY] !== 1'b1 || status[ST_DONE] !== 1'b0) fail($sformatf("%s: STATUS %h",
                                                                                   what, status));
          reg_write(REG_CTRL, CMD_RESUME);
          wait_status(ST_DONE, 1'b1, 2000, status, 5);
        end else if (status[ST_DONE] !== 1'b1) begin
          fail($sformatf("%s: neither PAUSED nor DONE 300 cycles on (STATUS %h)", what, status));
          reg_write(REG_CTRL, CMD_RESUME);
          wait_status(ST_DONE, 1'b1, 2000, status, 5);
        end else if (command_at + 6 < last_op_cycle[0]) begin
          fail($sformatf("%s: PAUSE before the last op did not pause (last op at %0d)", what,
                         last_op_cycle[0] - start));
        end
        if (status[ST_PAUSED] !== 1'b0 || status[ST_ABORTED] !== 1'b0 || status[ST_PASS] !== 1'b1) begin
          fail($sformatf("%s: STATUS %h at the end", what, status));
        end
        if (op_seen[0] != op_expected[0]) fail($sformatf("%s: %0d of %0d ops",
                                                         what, op_seen[0], op_expected[0]));
      end
      if (changes_between(0, start, cycle) != 1 || changes_between(1, start, cycle) != 0) begin
        fail($sformatf("%s: irq rose %0d and fell %0d times", what, changes_between(0, start, cycle),
                       changes_between(1, start, cycle)));
      end
    end
  end

  // PAUSE then ABORT, the ABORT landing before, while and after PAUSED sets
  for (int gap = apb_complete; gap <= apb_complete + 12; gap++) begin
    string what;
    what = $sformatf("ABORT %0d edges behind PAUSE", gap);
    reg_write(REG_IRQ_STATUS, 32'h1);
    predict_and_arm(enables, 1'b0);
    reg_write(REG_CTRL, CMD_START);
    repeat (60) @(posedge clk);
    @(posedge clk);
    apb.write(REG_CTRL, CMD_PAUSE, error);
    repeat (gap - apb_complete) @(posedge clk);
    apb.write(REG_CTRL, CMD_ABORT, error);
    repeat (300) @(posedge clk);
    reg_read(REG_STATUS, status);
    $display("%s: STATUS %h, %0d of %0d ops", what, status, op_seen[0], op_expected[0]);
    if (status[ST_DONE] !== 1'b1 || status[ST_ABORTED] !== 1'b1 || status[ST_BUSY] !== 1'b0 ||
        status[ST_PAUSED] !== 1'b0 || status[ST_PASS] !== 1'b0) begin
      fail($sformatf("%s: STATUS %h, expected DONE and ABORTED", what, status));
    end
    if (op_seen[0] >= op_expected[0]) fail($sformatf("%s: every op ran", what));
  end
endtask

// PAUSE and RESUME from the two masters in one cycle, and RESUME at every
// distance behind PAUSE, in one long run
task automatic test_collide_commands(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         status;
  logic [31:0]         unused;
  logic                error;
  longint              start;
  longint              done;
  jtag_status_e        jstatus;
  elem_t               elem;

  power_up();
  collide_calibrate();

  // 200 rounds of four ops on every memory
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 4, op_r(SRC_D), op_w(SRC_ND),
                    op_r(SRC_ND), op_w(SRC_D));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd200;
  program_add(elem);
  program_add(end_elem());
  enables = ALL_MEMS;
  model_setup(0);
  predict_and_arm(enables, 1'b0);
  host_setup(0, enables);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  repeat (200) @(posedge clk);

  // Results of a running memory as they stand: launched once, no fail yet
  begin
    logic [31:0]       result;
    logic [DATA_W-1:0] col_fail;
    read_result(0, result, col_fail);
    if (result[7:0] !== 8'h11 || col_fail !== '0) fail($sformatf("RESULT_STATUS %h of a running memory",
                                                                 result));
  end

  // PAUSE and RESUME from different masters: the later one decides, and in
  // one cycle APB goes first
  for (int order = 0; order < 2; order++) begin
    for (int k = host_tie - 3; k <= host_tie + 3; k++) begin
      bit    paused;
      int    held [NUM_MEMS];
      string what;
      what = $sformatf("%s by JTAG, %s by APB at %0d from the tie", order == 0 ? "PAUSE" : "RESUME",
                       order == 0 ? "RESUME" : "PAUSE", k - host_tie);
      meet(REG_CTRL, order == 0 ? CMD_PAUSE : CMD_RESUME, 1'b1, REG_CTRL,
           order == 0 ? CMD_RESUME : CMD_PAUSE, k, start, error, unused, done);
      jtag_answer(jstatus, unused);
      repeat (200) @(posedge clk);
      reg_read(REG_STATUS, status);
      for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
      repeat (100) @(posedge clk);

      // JTAG's command goes last unless APB's arrives strictly later
      paused = (order == 0) == (k <= host_tie);
      $display("%s: STATUS %h", what, status);
      if (error !== 1'b0 || jstatus != JST_OK) fail($sformatf("%s: APB error %b, JTAG %s",
                                                              what, error, jstatus.name()));
      if (status[ST_BUSY] !== 1'b1) begin
        fail($sformatf("%s: test ended (STATUS %h), the loop is too short", what, status));
        break;
      end
      if (status[ST_PAUSED] !== paused) fail($sformatf("%s: PAUSED %b, expected %b",
                                                       what, status[ST_PAUSED], paused));
      if (paused && op_seen[0] != held[0]) fail($sformatf("%s: ops went on while paused", what));
      if (!paused && op_seen[0] == held[0]) fail($sformatf("%s: no op while running", what));
      if (status[ST_PAUSED] === 1'b1) reg_write(REG_CTRL, CMD_RESUME);
      repeat (50) @(posedge clk);
    end
  end

  // RESUME landing 0 to 20 edges behind the earliest one that APB allows after
  // PAUSE, before, while and after PAUSED sets
  for (int gap = apb_complete; gap <= apb_complete + 20; gap++) begin
    int held;
    @(posedge clk);
    apb.write(REG_CTRL, CMD_PAUSE, error);
    repeat (gap - apb_complete) @(posedge clk);
    apb.write(REG_CTRL, CMD_RESUME, error);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0 || status[ST_BUSY] !== 1'b1) begin
      fail($sformatf("RESUME %0d edges behind PAUSE: STATUS %h", gap, status));
    end
    held = op_seen[0];
    repeat (60) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0 || op_seen[0] == held) begin
      fail($sformatf("RESUME %0d edges behind PAUSE: STATUS %h, %0d ops on", gap, status, op_seen[0] - held));
    end
  end
  wait_done(4 * model_total_ops(enables) + 20000, status);
  check_results(enables, 1'b0, "loop with commands from both masters");
endtask

// START at every distance behind ABORT: refused while the abort drains, then
// a whole new run
task automatic arm_monitors();
  @(posedge clk);
  monitor_arm <= 1'b1;
  @(posedge clk);
  monitor_arm <= 1'b0;
endtask

task automatic test_collide_restart(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         status;
  logic [31:0]         value;
  logic                error;
  longint              start;
  longint              at_edge;
  int                  drain;
  int                  accepted_from;

  power_up();
  collide_calibrate();
  enables = ALL_MEMS;
  model_setup(2);
  host_setup(2, enables);
  reg_write(REG_IRQ_EN, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'h3F);
  accepted_from = -1;

  // ABORT alone: DONE follows it by drain edges
  predict_and_arm(enables, 1'b0);
  reg_write(REG_CTRL, CMD_START);
  repeat (150) @(posedge clk);
  @(posedge clk);
  start = cycle;
  apb.write(REG_CTRL, CMD_ABORT, error);
  wait_change(0, start, 5000, at_edge, "ABORT calibration");
  drain = int'(at_edge - start);
  check_results(enables, 1'b1, "ABORT calibration");
  $display("collide: DONE shows at irq %0d edges after the ABORT call", drain);

  for (int k = drain - apb_effect - 5; k <= drain - apb_effect + 3; k++) begin
    longint abort_done;
    longint landing;
    string  what;
    what = $sformatf("START landing at %0d from the ABORT's DONE", k + apb_effect - drain);
    reg_write(REG_IRQ_STATUS, 32'h1);
    predict_and_arm(enables, 1'b0);
    reg_write(REG_CTRL, CMD_START);
    repeat (150) @(posedge clk);
    @(posedge clk);
    start = cycle;
    apb.write(REG_CTRL, CMD_ABORT, error);
    repeat (k - apb_complete) @(posedge clk);
    apb.write(REG_CTRL, CMD_START, error);
    landing = start + k + apb_effect;
    if (!error) arm_monitors();
    wait_change(0, start, 5000, abort_done, what);
    $display("%s: START %s, ABORT's DONE at irq %0d",
             what, error ? "refused" : "accepted", abort_done - start);
    if (abort_done != start + drain) fail($sformatf("%s: DONE at %0d, %0d alone",
                                                    what, abort_done - start, drain));

    // In the cycle of DONE itself the order is not given
    if (landing < abort_done && error !== 1'b1) fail($sformatf("%s: START accepted while busy", what));
    if (landing > abort_done && error !== 1'b0) fail($sformatf("%s: START refused after DONE", what));
    if (error === 1'b0 && accepted_from < 0) accepted_from = k;
    if (error === 1'b1 && accepted_from >= 0) fail($sformatf("%s: refused after an earlier START was accepted",
                                                             what));
    reg_read(REG_ERROR, value);
    if (value !== 32'h0) fail($sformatf("%s: ERROR %h", what, value));
    if (error === 1'b1) begin
      reg_read(REG_STATUS, status);
      if (status[ST_ABORTED] !== 1'b1 || status[ST_DONE] !== 1'b1 || status[ST_BUSY] !== 1'b0) begin
        fail($sformatf("%s: STATUS %h after a refused START", what, status));
      end
    end else begin
      wait_done(4 * model_total_ops(enables) + 20000, status);
      check_results(enables, 1'b0, what);
    end
  end
endtask

// Program RAM against START: a JTAG write that turns element 1 into END meets
// an APB START, so the run has one element or two
task automatic test_collide_program(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         status;
  logic [31:0]         value;
  logic [31:0]         unused;
  logic [31:0]         read_word;
  logic [31:0]         end_word;
  logic                error;
  longint              start;
  longint              done;
  longint              at_edge;
  int                  done_at;
  jtag_status_e        jstatus;
  elem_t               stop;

  power_up();
  collide_calibrate();
  enables = ALL_MEMS;
  collide_program(1'b0);
  read_word = program_word(1, 0);
  stop      = end_elem();
  end_word  = stop[31:0];
  model_setup(0);
  host_setup(0, enables);
  reg_write(REG_IRQ_EN, 32'h1);

  for (int k = host_tie - 3; k <= host_tie + 3; k++) begin
    bit    first;
    string what;
    what = $sformatf("PROG_RAM by JTAG, START by APB at %0d from the tie", k - host_tie);
    reg_write(REG_PROG_RAM + 12'h10, read_word);
    predict_and_arm(enables, 1'b0);
    clear_irq();
    meet(REG_PROG_RAM + 12'h10, end_word, 1'b1, REG_CTRL, CMD_START, k, start, error, unused, done);
    jtag_answer(jstatus, unused);
    wait_done(20000, status);
    reg_read(REG_PROG_RAM + 12'h10, value);
    first = k <= host_tie;
    $display("%s: JTAG %s, PROG_RAM[1] %h, ops %0d of %0d",
             what, jstatus.name(), value, op_seen[0], op_expected[0]);
    if (error !== 1'b0) fail($sformatf("%s: START refused", what));
    if (jstatus != (first ? JST_ERR : JST_OK)) fail($sformatf("%s: JTAG write %s", what, jstatus.name()));
    if (value !== (jstatus == JST_OK ? end_word : read_word)) fail($sformatf("%s: PROG_RAM[1] %h",
                                                                             what, value));
    for (int m = 0; m < NUM_MEMS; m++) begin
      int depth;
      depth = int'(MEM_TYPES[type_of(m)].depth);
      if (op_seen[m] != (jstatus == JST_OK ? depth : 2 * depth)) begin
        fail($sformatf("%s: mem %0d issued %0d ops", what, m, op_seen[m]));
      end
    end
    if (status[ST_PASS] !== 1'b1 || status[ST_ABORTED] !== 1'b0) fail($sformatf("%s: STATUS %h",
                                                                                what, status));
  end

  // A write and START back to back by one master: the run takes the new word
  reg_write(REG_PROG_RAM + 12'h10, read_word);
  predict_and_arm(enables, 1'b0);
  clear_irq();
  @(posedge clk);
  apb.write(REG_PROG_RAM + 12'h10, end_word, error);
  apb.write(REG_CTRL, CMD_START, error);
  wait_done(20000, status);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth)) begin
      fail($sformatf("write then START: mem %0d issued %0d ops", m, op_seen[m]));
    end
  end

  // Writes around DONE: refused while busy, taken from the cycle BUSY clears
  reg_write(REG_PROG_RAM + 12'h10, read_word);
  model_setup(0);
  predict_and_arm(enables, 1'b0);
  clear_irq();
  jtag_at_edge(REG_CTRL, CMD_START, start);
  wait_change(0, start, 20000, at_edge, "DONE calibration");
  done_at = int'(at_edge - start);
  jtag_answer(jstatus, unused);
  check_results(enables, 1'b0, "program calibration run");
  for (int k = done_at - apb_effect - 3; k <= done_at - apb_effect + 3; k++) begin
    logic [31:0] word;
    longint      landing;
    string       what;
    what = $sformatf("PROG_RAM write landing at %0d from DONE", k + apb_effect - done_at);
    word = 32'h1000 + k;
    predict_and_arm(enables, 1'b0);
    clear_irq();
    meet(REG_CTRL, CMD_START, 1'b1, REG_PROG_RAM + 12'h1F4, word, k, start, error, unused, done);
    jtag_answer(jstatus, unused);
    wait_done(20000, status);
    at_edge = change_after(0, start);
    reg_read(REG_PROG_RAM + 12'h1F4, value);
    landing = start + k + apb_effect;
    $display("%s: DONE at irq %0d, %s", what, at_edge - start, error ? "refused" : "accepted");
    if (at_edge != start + done_at) fail($sformatf("%s: DONE at %0d, %0d alone",
                                                   what, at_edge - start, done_at));
    if (landing < at_edge && error !== 1'b1) fail($sformatf("%s: accepted while busy", what));
    if (landing > at_edge && error !== 1'b0) fail($sformatf("%s: refused after DONE", what));
    if ((value === word) !== (error === 1'b0)) fail($sformatf("%s: PROG_RAM %h, refused %b",
                                                              what, value, error));
  end
endtask

// ABORT around the end of a repair pass on ta: a pass that has not ended is
// dropped, one that has ended keeps its soft repair, and a re-test already
// launched is cut short
task automatic test_collide_repair(input int seed);
  logic [31:0] status;
  logic [31:0] result;
  logic [31:0] words [3];
  logic        error;
  longint      start;
  longint      pass_end;
  longint      retest;
  logic [31:0] fetched;
  logic [31:0] first_live;
  logic [31:0] live;
  bit   [67:0] solution;
  int          ta;

  ta = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == TYPE_TA) ta = m;

  // Whole run: edges of pass 1's last op and the re-test's first op. Beside it
  // the host fetches ta's results in pass 1 and reads its repair row word on
  // and on. Whether that word follows the register or keeps the value of the
  // fetch is not given, so either is taken, and the window's RESULT_STATUS
  // must keep the fetch.
  power_up();
  collide_calibrate();
  model_setup(2);
  clear_spare_faults();
  stuck_word(ta, 3, 1, 4);
  repair_start(NUM_MEMS'(1) << ta, 3);
  start = cycle;
  fork
    begin
      while (!(ra_passes[ta] == 1 && op_seen[ta] == op_expected[ta]) && cycle - start < 100000) begin
        @(posedge clk);
      end
      pass_end = last_op_cycle[ta] - start;
      while (ra_passes[ta] < 2 && cycle - start < 100000) @(posedge clk);
      retest = cycle - start;
    end
    begin
      reg_write(REG_RESULT_SEL, 32'(ta));
      reg_read(REG_RESULT_STATUS, fetched);
      reg_read(REG_RESULT_SEL + 12'h8, first_live);
      live = first_live;
      while (ra_passes[ta] < 2 && cycle - start < 100000) reg_read(REG_RESULT_SEL + 12'h8, live);
      reg_read(REG_RESULT_STATUS, result);
    end
  join
  if (result !== fetched) fail($sformatf("RESULT_STATUS %h in the re-test, %h when fetched in pass 1", result, fetched));
  repair_finish(NUM_MEMS'(1) << ta, 1'b0, "repair pass calibration");
  solution = ra_repair[ta];
  $display("collide: pass 1 ends at the pins %0d edges after START, the re-test begins at %0d",
           pass_end, retest);
  if (ra_repaired[ta] !== 1'b1 || solution == '0) fail("repair pass calibration: no soft repair");
  $display("collide: RESULT_REPAIR_ROW[0] reads %h after the fetch and %h at the re-test, the register holds %h",
           first_live, live, repair_word(solution, 0));
  if (live !== first_live && live !== repair_word(solution, 0)) begin
    fail($sformatf("RESULT_REPAIR_ROW[0] read %h at the re-test, neither the fetch's %h nor the register's %h", live,
                   first_live, repair_word(solution, 0)));
  end

  for (int offset = -40; offset <= retest - pass_end + 8; offset += (offset < -8 || offset > 8) ? 8 : 2) begin
    longint landing;
    bit     dropped;
    string  what;
    what = $sformatf("ABORT landing %0d edges from the last op of pass 1", offset);
    power_up();
    model_setup(2);
    clear_spare_faults();
    stuck_word(ta, 3, 1, 4);
    repair_start(NUM_MEMS'(1) << ta, 3);
    start = cycle;
    while (cycle < start + pass_end + offset - apb_effect) @(posedge clk);
    apb.write(REG_CTRL, CMD_ABORT, error);
    landing = start + pass_end + offset;
    wait_done(20000, status);
    reg_write(REG_RESULT_SEL, 32'(ta));
    reg_read(REG_RESULT_STATUS, result);
    for (int w = 0; w < 3; w++) reg_read(REG_RESULT_SEL + 12'(8 + 4 * w), words[w]);
    dropped = words[0] == '0 && words[1] == '0 && words[2] == '0;
    $display("%s: STATUS %h, RESULT_STATUS %h, %s",
             what, status, result, dropped ? "dropped" : "soft repair kept");
    if (status[ST_ABORTED] !== 1'b1 || status[ST_PASS] !== 1'b0 || status[ST_FAIL] !== 1'b1) begin
      fail($sformatf("%s: STATUS %h", what, status));
    end
    if (result[3:0] !== 4'b0011) fail($sformatf("%s: RESULT_STATUS %h, expected TESTED and FAIL only",
                                                what, result));
    if (!dropped && (words[0] !== repair_word(solution, 0) || words[1] !== repair_word(solution, 1) ||
                     words[2] !== repair_word(solution, 2))) begin
      fail($sformatf("%s: repair words %h %h %h, neither cleared nor the solution",
                     what, words[0], words[1], words[2]));
    end
    if (result[7:4] == 2 && dropped) fail($sformatf("%s: re-test launched without the soft repair", what));
    if (result[7:4] != 1 && result[7:4] != 2) fail($sformatf("%s: PASSES %0d", what, result[7:4]));
    if (offset <= -20 && (!dropped || result[7:4] != 1)) fail($sformatf("%s: a pass ABORT cut short was analysed",
                                                                        what));
    if (landing > start + retest && result[7:4] != 2) fail($sformatf("%s: the re-test ran, PASSES %0d",
                                                                     what, result[7:4]));
    clear_irq();
  end
endtask
