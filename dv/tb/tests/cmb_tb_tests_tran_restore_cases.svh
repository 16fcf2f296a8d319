// Transparent ABORT and restore by pattern: the test cases

// Select 14 cut at five points of one loop iteration, at the first, a middle and the last
// level of the trigger memory
task automatic test_tran_restore_loop(input int trigger, input int seed);
  int    count;
  int    depth;
  int    levels [3];
  string names [5];
  int    extras [5];
  int    round;
  power_up();
  restore_select14();
  depth  = int'(MEM_TYPES[type_of(trigger)].depth);
  count  = $clog2(int'(MEM_TYPES[type_of(trigger)].width)) + 1;
  levels = '{0, count / 2, count - 1};
  names  = '{"before its first op", "in the gap of its first step",
             "between the writes of a middle step", "in the gap of its last step",
             "right after it"};
  extras = '{0, 1, 0, 1, 0};
  round  = 0;
  foreach (levels[l]) begin
    for (int point = 0; point < 5; point++) begin
      string what;
      int    base;
      int    targets [5];
      what = $sformatf("select 14, mem %0d, iteration %0d of %0d, ABORT %s", trigger, levels[l],
                       count, names[point]);
      tran_model_setup(int'(PROG_TRANS_UCF), seed * 101 + round);
      grant_set_all(GRANT_PROMPT);
      restore_start(int'(PROG_TRANS_UCF), tran_mems(), diag_mode_e'(round % 3), '0, what);
      base    = restore_first(trigger, 7, levels[l]);
      targets = '{base, base + 1, base + 5 * (depth / 2) + 2, base + 5 * (depth - 1) + 1,
                  base + 5 * depth};
      restore_abort_at(trigger, targets[point], extras[point], 1'b0, what);
      restore_finish(tran_mems(), '0, what);
      round++;
    end
  end
endtask

// Memories with different level counts in the batches of one group: ABORT in the last level
// of tf (iteration 4), with the tg batches held back by their grants so that they stand in
// their own last level, in a down element or in the loop, and th in its elements or done
task automatic test_tran_restore_levels(input int seed);
  int    tf;
  int    tg;
  int    th;
  int    depth;
  int    target;
  int    offset;
  int    tg_delay;
  int    th_delay;
  int    tg_elem [4];
  int    tg_iteration [4];
  int    th_elem [4];
  power_up();
  restore_select14();
  tf = 0;
  tg = 1;
  th = 2;
  if (type_of(tf) != TYPE_TF || type_of(tg) != TYPE_TG || type_of(th) != TYPE_TH) begin
    fail("group 0 of tb_tran is not tf, tg, th");
  end
  depth        = int'(MEM_TYPES[type_of(tf)].depth);
  tg_elem      = '{-1, 7, 4, 7};
  tg_iteration = '{0, 3, 0, 1};
  th_elem      = '{-1, -1, 3, 5};

  for (int round = 0; round < 4; round++) begin
    string what;
    what = $sformatf("select 14, tf in iteration 4, tg %s, th %s%s",
                     tran_text(tg_elem[round] < 0, "done",
                               $sformatf("in element %0d iteration %0d", tg_elem[round],
                                         tg_iteration[round])),
                     tran_text(th_elem[round] < 0, "done",
                               $sformatf("in element %0d", th_elem[round])),
                     tran_text(round == 3, ", PAUSE first", ""));
    tran_model_setup(int'(PROG_TRANS_UCF), seed * 211 + round);

    // Grant delays from the model's issue cycles: tg and th reach the middle of their
    // element when tf reaches the ABORT
    cmb_model_predict();
    restore_plan(tf, what);
    restore_plan(tg, what);
    restore_plan(th, what);
    target = restore_first(tf, 7, 4) + 5 * (depth / 2) + 2;
    offset = tran_issue_offset(tf, target - 1);
    tg_delay = 2;
    th_delay = 2;
    if (tg_elem[round] >= 0) begin
      tg_delay = 2 + offset - tran_issue_offset(tg, restore_step(tg, tg_elem[round],
                 int'(MEM_TYPES[type_of(tg)].depth) / 2, tg_iteration[round]));
    end
    if (th_elem[round] >= 0) begin
      th_delay = 2 + offset - tran_issue_offset(th, restore_step(th, th_elem[round],
                 int'(MEM_TYPES[type_of(th)].depth) / 2));
    end
    grant_set_all(GRANT_PROMPT);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (type_of(m) == TYPE_TG) grant_set(m, GRANT_PROMPT, tg_delay);
      if (type_of(m) == TYPE_TH) grant_set(m, GRANT_PROMPT, th_delay);
    end

    restore_start(int'(PROG_TRANS_UCF), tran_mems(), diag_mode_e'(round % 3), '0, what);
    restore_abort_at(tf, target - (round == 3 ? 2 : 0), 0, round == 3, what);
    if (tg_elem[round] >= 0) begin
      int p;
      p = restore_pass_of(tg, tran_abort_seen[tg] - 1);
      if (p < 0 || restore_passes[tg][p].elem != tg_elem[round] ||
          restore_passes[tg][p].iteration != tg_iteration[round]) begin
        fail($sformatf("%s: tg stood %s at the ABORT", what, restore_where(tg, tran_abort_seen[tg])));
      end
    end else if (tran_abort_seen[tg] != op_expected[tg]) begin
      fail($sformatf("%s: tg stood %s at the ABORT, not done", what, restore_where(tg, tran_abort_seen[tg])));
    end
    if (th_elem[round] < 0 && tran_abort_seen[th] != op_expected[th]) begin
      fail($sformatf("%s: th stood %s at the ABORT, not done", what, restore_where(th, tran_abort_seen[th])));
    end
    restore_finish(tran_mems(), '0, what);
  end
endtask

// A user program whose elements differ in class: tf and tg leave level 1 of set 4 in
// element 1, tg alone runs elements 2 and 3 while tf waits in the delay, and th runs only
// the signature element and the last read
function automatic void restore_class_program();
  elem_t elems [$];
  elems.push_back(tran_sig(ORDER_UP));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_UNRESTRICTED, 4, op_r(SRC_P),
                               op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_RESTRICTED, 3, op_r(SRC_D),
                               op_w(SRC_ND), op_r(SRC_ND)));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_RESTRICTED, 2, op_r(SRC_ND),
                               op_w(SRC_D)));
  elems.push_back(delay_elem(250, 2));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_UNRESTRICTED, 3, op_r(SRC_D),
                               op_w(SRC_P), op_r(SRC_P)));
  elems.push_back(tran_march(ORDER_UP, 1, op_r(SRC_D)));
  elems.push_back(end_elem());
  restore_user(elems);
endfunction

// tg alone moves from level 1 of set 4 to level 1 of set 6 before the delay, while tf
// holds set 4's level in it, so the two SRAMs wait under patterns of different sets
function automatic void restore_set_program();
  elem_t elems [$];
  elems.push_back(tran_sig(ORDER_UP));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_UNRESTRICTED, 4, op_r(SRC_P),
                               op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_RESTRICTED, 2, op_r(SRC_D),
                               op_w(SRC_P)));
  elems.push_back(restore_elem(ORDER_UP, BG_CRCFST, 1, INTRA_RESTRICTED, 4, op_r(SRC_P),
                               op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(delay_elem(250, 2));
  elems.push_back(restore_elem(ORDER_UP, BG_CRCFST, 1, INTRA_RESTRICTED, 2, op_r(SRC_D),
                               op_w(SRC_P)));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_RESTRICTED, 2, op_r(SRC_P),
                               op_w(SRC_D)));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_UNRESTRICTED, 3, op_r(SRC_D),
                               op_w(SRC_P), op_r(SRC_P)));
  elems.push_back(tran_march(ORDER_UP, 1, op_r(SRC_D)));
  elems.push_back(end_elem());
  restore_user(elems);
endfunction

// Select 14's loop, then level 1 of set 7 written and cleared: the loop leaves each type
// at its own last level, which is the zero pattern
function automatic void restore_after_loop_program();
  elem_t elems [$];
  elems.push_back(tran_sig(ORDER_UP));
  elems.push_back(restore_ucf_loop());
  elems.push_back(restore_elem(ORDER_UP, BG_CCFST, 1, INTRA_UNRESTRICTED, 4, op_r(SRC_P),
                               op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(restore_elem(ORDER_UP, BG_CCFST, 1, INTRA_UNRESTRICTED, 3, op_r(SRC_D),
                               op_w(SRC_P), op_r(SRC_P)));
  elems.push_back(tran_march(ORDER_UP, 1, op_r(SRC_D)));
  elems.push_back(end_elem());
  restore_user(elems);
endfunction

task automatic test_tran_restore_classes(input int seed);
  int    tf;
  int    tg;
  int    triggers [5];
  int    elems [5];
  int    steps [5];
  int    ops [5];
  int    extras [5];
  string names [5];
  power_up();
  tf       = 0;
  tg       = 1;
  triggers = '{tg, tg, tf, tf, tg};
  elems    = '{2, 3, 1, 5, 2};
  steps    = '{12, 0, 32, 16, 5};
  ops      = '{2, 1, 0, 2, 1};
  extras   = '{0, 1, 0, 0, 1};
  names    = '{"tg between the writes of element 2, tf in the delay",
               "tg in the gap of element 3's first step",
               "tf right after element 1",
               "tf between the writes of element 5",
               "tg in element 2 after PAUSE"};

  for (int round = 0; round < 5; round++) begin
    string what;
    int    target;
    what = $sformatf("class program, ABORT with %s", names[round]);
    restore_class_program();
    tran_model_setup(0, seed * 307 + round);
    grant_set_all(GRANT_PROMPT);
    restore_start(0, tran_mems(), diag_mode_e'(round % 3), '0, what);
    target = restore_step(triggers[round], elems[round], steps[round]) + ops[round];
    restore_abort_at(triggers[round], target, extras[round], round == 4, what);

    // tf sat elements 2 and 3 out and waits in the delay under level 1 of set 4
    if (round < 2 && tran_abort_seen[tf] != restore_first(tf, 5)) begin
      fail($sformatf("%s: tf stood %s at the ABORT, not in the delay", what,
                     restore_where(tf, tran_abort_seen[tf])));
    end
    restore_finish(tran_mems(), '0, what);
  end

  // Patterns of two sets held in the delay
  begin
    string what;
    what = "set program, ABORT with tf under set 4 and tg under set 6 in the delay";
    restore_set_program();
    tran_model_setup(0, seed * 307 + 5);
    grant_set_all(GRANT_PROMPT);
    restore_start(0, tran_mems(), DIAG_FULL_LOG, '0, what);
    restore_abort_in_delay(5, 1'b0, what);
    restore_finish(tran_mems(), '0, what);
  end

  // Set 7 after the loop, cut between its writes on tf and in a write gap on tg
  for (int round = 0; round < 2; round++) begin
    string what;
    int    trigger;
    int    target;
    trigger = round == 0 ? tf : tg;
    what    = $sformatf("set 7 after the loop, ABORT on mem %0d", trigger);
    restore_after_loop_program();
    tran_model_setup(0, seed * 307 + 6 + round);
    grant_set_all(GRANT_PROMPT);
    restore_start(0, tran_mems(), diag_mode_e'(round + 1), '0, what);

    // th skips the loop and both set-7 elements right after its 16-cycle signature pass,
    // which leaves the element-fetch gap listed in doc/known_issues.rst, so its gaps are
    // checked as minimums here
    monitor_exact_gaps = 1'b0;
    target = restore_first(trigger, 2) + 4 * (int'(MEM_TYPES[type_of(trigger)].depth) / 2) +
             2 - round;
    restore_abort_at(trigger, target, round, 1'b0, what);
    restore_finish(tran_mems(), '0, what);
  end
endtask

// Set 4's level 1 left by an up element, inverted and restored by two down elements, then a
// delay: ABORT in the delay, after PAUSE in it, between passes and inside a down pass
function automatic void restore_delay_program();
  elem_t elems [$];
  elems.push_back(tran_sig(ORDER_UP));
  elems.push_back(tran_sig(ORDER_DOWN));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_ALL, 4, op_r(SRC_P), op_w(SRC_ND),
                               op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(restore_elem(ORDER_DOWN, BG_UCFST, 1, INTRA_ALL, 2, op_r(SRC_D), op_w(SRC_ND)));
  elems.push_back(restore_elem(ORDER_DOWN, BG_UCFST, 1, INTRA_ALL, 2, op_r(SRC_ND), op_w(SRC_D)));
  elems.push_back(delay_elem(500, 2));
  elems.push_back(restore_elem(ORDER_UP, BG_UCFST, 1, INTRA_ALL, 3, op_r(SRC_D), op_w(SRC_P),
                               op_r(SRC_P)));
  elems.push_back(end_elem());
  restore_user(elems);
endfunction

task automatic test_tran_restore_delay(input int seed);
  int    tf;
  int    tg;
  string names [5];
  power_up();
  tf    = 0;
  tg    = 1;
  names = '{"in the delay", "after PAUSE in the delay", "between elements 2 and 3 on tf",
            "between elements 3 and 4 on tg", "in the gap of a step of element 4 on tf"};

  for (int round = 0; round < 5; round++) begin
    string what;
    what = $sformatf("delay program, ABORT %s", names[round]);
    restore_delay_program();
    tran_model_setup(0, seed * 401 + round);
    grant_set_all(GRANT_PROMPT);
    restore_start(0, tran_mems(), diag_mode_e'(round % 3), '0, what);
    case (round)
      0, 1: restore_abort_in_delay(6, round == 1, what);
      2: restore_abort_at(tf, restore_first(tf, 3), 0, 1'b0, what);
      3: restore_abort_at(tg, restore_first(tg, 4), 0, 1'b0, what);
      default: restore_abort_at(tf, restore_first(tf, 4) + 2 * 20 + 1, 1, 1'b0, what);
    endcase
    restore_finish(tran_mems(), '0, what);
  end
endtask

// Full-log mode with two bits stuck in every word of the second tf, at indices whose set 4
// bits differ at every level, so that every compared read of a non-solid level or its
// inverse fails there. The host drains the log until that tf is in the loop, then lets it
// fill and writes ABORT, once directly and once after PAUSE.
task automatic test_tran_restore_full(input int seed);
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         status;
  int                  mem;
  int                  width;
  int                  low;
  int                  loop_op;
  int                  fills;
  longint              start;
  power_up();
  restore_select14();
  mem = -1;
  for (int m = 1; m < NUM_MEMS; m++) if (type_of(m) == TYPE_TF && mem < 0) mem = m;
  width = int'(MEM_TYPES[type_of(mem)].width);

  for (int round = 0; round < 2; round++) begin
    string what;
    what = $sformatf("select 14, full log, mem %0d failing every non-solid compare%s", mem,
                     tran_text(round == 1, ", PAUSE first", ""));
    tran_model_setup(int'(PROG_TRANS_UCF), seed * 13 + round);
    faulty      = '0;
    faulty[mem] = 1'b1;
    low         = (seed + round) % width;
    for (int addr = 0; addr < int'(MEM_TYPES[type_of(mem)].depth); addr++) begin
      void'(cmb_model_add_fault(mem, FAULT_STUCK_AT, addr, low, 0, 0, 0, 0));
      void'(cmb_model_add_fault(mem, FAULT_STUCK_AT, addr, width - 1 - low, 0, 0, 1, 0));
    end
    session_fault_kinds[mem][FAULT_STUCK_AT] = 1'b1;
    grant_set_all(GRANT_PROMPT);
    restore_start(int'(PROG_TRANS_UCF), tran_mems(), DIAG_FULL_LOG, faulty, what);

    // Drain and CONTINUE until the faulty memory is in iteration 2
    loop_op = restore_first(mem, 7, 2);
    fills   = 0;
    start   = cycle;
    while (op_seen[mem] < loop_op && cycle - start < 200000) begin
      reg_read(REG_STATUS, status);
      if (status[ST_LOG_FULL] === 1'b1) begin
        fills++;
        diag_drain_now(what);
        reg_write(REG_IRQ_STATUS, 32'h2);
        reg_write(REG_CTRL, CMD_CONTINUE);
      end else begin
        repeat (10) @(posedge clk);
      end
    end
    if (op_seen[mem] < loop_op) fail($sformatf("%s: mem %0d never reached the loop", what, mem));

    wait_status(ST_LOG_FULL, 1'b1, 20000, status, 5);
    repeat (30) @(posedge clk);
    if (round == 1) begin
      reg_write(REG_CTRL, CMD_PAUSE);
      wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
      repeat (20) @(posedge clk);
    end
    reg_write(REG_CTRL, CMD_ABORT);
    restore_taken(what);
    $display("%s: %0d fills drained before, ABORT with mem %0d %s", what, fills, mem,
             restore_where(mem, tran_abort_seen[mem]));
    if (restore_pass_of(mem, tran_abort_seen[mem] - 1) < 0 ||
        restore_passes[mem][restore_pass_of(mem, tran_abort_seen[mem] - 1)].elem != 7) begin
      fail($sformatf("%s: mem %0d not in the loop at the ABORT", what, mem));
    end
    restore_finish(tran_mems(), faulty, what);
  end
endtask

// PAUSE inside the loop of select 14, ops standing still for 300 cycles with the macro kept,
// then RESUME: the run ends as the model predicts and the content is kept
task automatic test_tran_restore_pause(input int seed);
  int    triggers [4];
  int    iterations [4];
  int    points [4];
  int    extras [4];
  power_up();
  restore_select14();
  triggers   = '{0, 0, 1, 1};
  iterations = '{1, 4, 2, 3};
  points     = '{2, 1, 0, 3};
  extras     = '{0, 1, 0, 0};

  for (int round = 0; round < 4; round++) begin
    string       what;
    logic [31:0] status;
    int          trigger;
    int          depth;
    int          target;
    int          held [NUM_MEMS];
    longint      limit;
    diag_mode_e  mode;
    trigger = triggers[round];
    depth   = int'(MEM_TYPES[type_of(trigger)].depth);
    mode    = diag_mode_e'(round % 3);
    what    = $sformatf("select 14, PAUSE with mem %0d in iteration %0d", trigger, iterations[round]);
    tran_model_setup(int'(PROG_TRANS_UCF), seed * 53 + round);
    grant_set_all(GRANT_PROMPT);
    restore_start(int'(PROG_TRANS_UCF), tran_mems(), mode, '0, what);
    monitor_exact_gaps = 1'b0;
    target = restore_first(trigger, 7, iterations[round]) + 5 * (depth / 2) + points[round];
    restore_wait_first(trigger, what);
    restore_command_at(first_op_cycle[trigger] + tran_issue_offset(trigger, target - 1) +
                       extras[round], CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
    $display("%s: PAUSED with mem %0d %s", what, trigger, restore_where(trigger, op_seen[trigger]));
    if (op_seen[trigger] < restore_first(trigger, 7, iterations[round]) ||
        op_seen[trigger] > restore_step(trigger, 7, depth, iterations[round])) begin
      fail($sformatf("%s: held %s", what, restore_where(trigger, op_seen[trigger])));
    end
    for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
    repeat (300) @(posedge clk);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != held[m]) begin
        fail($sformatf("%s: mem %0d moved from op %0d to %0d while paused", what, m, held[m],
                       op_seen[m]));
      end
    end
    if (mem_test[trigger] !== 1'b1) begin
      fail($sformatf("%s: mem %0d left test mode while paused", what, trigger));
    end
    reg_write(REG_CTRL, CMD_RESUME);

    limit = 4 * model_total_ops(tran_mems()) + 40000;
    diag_drain(limit, 1'b0, what);
    check_results(tran_mems(), 1'b0, what);
    tran_compare(tran_mems(), mode, what);
    reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
    content_check(tran_mems(), '0, what);
    if (mem_req !== '0) fail($sformatf("%s: requests %b still high after DONE", what, mem_req));
    tran_clear();
  end
endtask

`CMB_TEST("tran_restore_loop_tf",  test_tran_restore_loop(0, test_seed))
`CMB_TEST("tran_restore_loop_tg",  test_tran_restore_loop(1, test_seed))
`CMB_TEST("tran_restore_levels",   test_tran_restore_levels(test_seed))
`CMB_TEST("tran_restore_classes",  test_tran_restore_classes(test_seed))
`CMB_TEST("tran_restore_delay",    test_tran_restore_delay(test_seed))
`CMB_TEST("tran_restore_full",     test_tran_restore_full(test_seed))
`CMB_TEST("tran_restore_pause",    test_tran_restore_pause(test_seed))
