// Repair passes against the model record for record, and contexts beside a threshold hold

// Every result, the repair registers, SESSIONS and every record against the model
task automatic model_results_compare(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                                     input string what);
  logic [31:0]       status;
  logic [31:0]       result;
  logic [31:0]       expected_result;
  logic [31:0]       word;
  logic [31:0]       sessions;
  logic [31:0]       group_fail;
  logic [DATA_W-1:0] col_fail;
  bit   [DATA_W-1:0] model_col_fail;
  bit   [67:0]       repair;
  bit   [95:0]       expected;
  bit                model_fail;
  bit                unrepaired;
  int                flags;
  int                passes;
  int                count;
  int                prints;

  cmb_model_set_diag_mode(int'(mode));
  unrepaired = 1'b0;
  group_fail = '0;
  reg_read(REG_STATUS, status);
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    if (!enables[m]) begin
      if (result[7:0] !== '0) fail($sformatf("%s: mem %0d not enabled, RESULT_STATUS %h", what, m, result));
      if (diag_seen[m].size() != 0) fail($sformatf("%s: records of mem %0d, not enabled", what, m));
      continue;
    end

    // Result window
    flags = cmb_model_repair_result(m, repair);
    passes = cmb_model_passes(m);
    model_fail = cmb_model_fail(m) != 0;
    cmb_model_col_fail(m, model_col_fail);
    expected_result = {6'b0, 10'(cmb_model_pass_session(m, passes)), 8'b0, 4'(passes), flags[1], flags[0],
                       model_fail, 1'b1};
    if (result !== expected_result || col_fail !== model_col_fail) begin
      fail($sformatf("%s: mem %0d RESULT_STATUS %h COLFAIL %h, model %h %h", what, m, result, col_fail,
                     expected_result, model_col_fail));
    end
    for (int w = 0; w < 3; w++) begin
      reg_read(REG_RESULT_SEL + 12'(8 + 4 * w), word);
      if (word !== repair_word(repair, w)) begin
        fail($sformatf("%s: mem %0d repair word %0d is %h, model %h", what, m, w, word, repair_word(repair, w)));
      end
    end
    if (model_fail && !flags[0]) begin
      unrepaired = 1'b1;
      group_fail[m / NUM_COLLARS] = 1'b1;
    end

    // Records of every pass, each under the session of its own launch
    count  = cmb_model_log_count(m);
    prints = 0;
    if (diag_seen[m].size() != count) begin
      fail($sformatf("%s: mem %0d exported %0d records, model %0d", what, m, diag_seen[m].size(), count));
    end
    for (int r = 0; r < diag_seen[m].size() && r < count; r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (diag_seen[m][r] !== expected && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d (pass %0d) is %s, model %s", what, m, r,
                       cmb_model_log_pass(m, r), record_text(diag_seen[m][r]), record_text(expected)));
      end
      if (!cmb_model_log_well_formed(diag_seen[m][r]) && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r, diag_seen[m][r]));
      end
    end
    $display("%s: mem %0d, %0d passes, sessions %0d..%0d, %0d records, RESULT_STATUS %h", what, m, passes,
             cmb_model_pass_session(m, 1), cmb_model_pass_session(m, passes), count, result);
  end

  if (status[ST_DONE] !== 1'b1 || status[ST_BUSY] !== 1'b0 || status[ST_ABORTED] !== 1'b0
      || status[ST_FAIL] !== unrepaired || status[ST_PASS] !== !unrepaired) begin
    fail($sformatf("%s: STATUS %h, expected DONE with FAIL %b", what, status, unrepaired));
  end
  reg_expect(REG_GROUP_FAIL, group_fail, '1, {what, ": GROUP_FAIL"});
  reg_read(REG_SESSIONS, sessions);
  if (int'(sessions) != cmb_model_sessions()) begin
    fail($sformatf("%s: SESSIONS %0d, model %0d", what, sessions, cmb_model_sessions()));
  end
endtask

// One START in repair mode with the faults already in the model, drained and
// compared. The repair register at START is the one the last START left.
task automatic model_repair_run(input logic [NUM_MEMS-1:0] enables, input int prog_sel, input diag_mode_e mode,
                                input int max_passes, input string what);
  model_launches(enables);
  cmb_model_set_repair_mode(1, max_passes);
  predict_and_arm(enables, 1'b1);
  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = max_passes;
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, 32'h0000_0010 | (32'(max_passes) << 8) | 32'(mode));
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_drain(20 * max_passes * model_total_ops(enables) + 40000, 1'b0, what);
  model_results_compare(enables, mode, what);
  monitor_repeats = 1'b0;
  tb_repair_mode  = 1'b0;
  cmb_model_set_repair_mode(0, 1);
  clear_irq();
endtask

// Fresh model for the next START of one memory, keeping its repair register
bit [67:0] kept_repair [NUM_MEMS];

task automatic model_next_start(input int prog_sel, input int mem);
  void'(cmb_model_repair_result(mem, kept_repair[mem]));
  model_setup(prog_sel);
  cmb_model_set_repair(mem, kept_repair[mem]);
endtask

function automatic void expect_passes(input int mem, input int passes, input int first_fails, input string what);
  if (cmb_model_passes(mem) != passes || cmb_model_pass_fail_count(mem, 1) != first_fails) begin
    fail($sformatf("%s: the model gives %0d passes and %0d fails in pass 1, the case needs %0d and %0d", what,
                   cmb_model_passes(mem), cmb_model_pass_fail_count(mem, 1), passes, first_fails));
  end
endfunction

// Coupling and decoder faults whose aggressor, or whose faulty address, lies
// under a live spare. The macro reaches neither the main array's cells under
// a spare row nor those under a spare column, so these faults stay silent in
// the first pass and in the re-test that a stuck word elsewhere brings. Each
// START on tb begins from the spares that the one before left.
localparam int SPARE_ROW_A = 3;
localparam int SPARE_ROW_B = 11;
localparam int SPARE_ROW_C = 15;
localparam int SPARE_ROW_D = 17;
localparam int SPARE_IO = 6;

task automatic test_repair_spare_faults(input int seed);
  logic [NUM_MEMS-1:0] lone;
  int                  target;
  int                  addr_a;
  int                  addr_b;

  target = -1;
  for (int m = 0; m < NUM_MEMS && target < 0; m++) if (type_of(m) == TYPE_TB) target = m;
  lone = NUM_MEMS'(1) << target;
  apb.idle_max = seed % 3;
  addr_a = cmb_model_address(TYPE_TB, SPARE_ROW_A, 1);
  addr_b = cmb_model_address(TYPE_TB, SPARE_ROW_B, 1);

  // Spare row 0 on row A: three bits of one word stuck, so a row is a must
  power_up();
  clear_spare_faults();
  model_setup(2);
  stuck_word(target, SPARE_ROW_A, 0, 0);
  model_repair_run(lone, 2, DIAG_FULL_LOG, 3, "row A repaired");

  // Idempotent coupling from row A (under spare row 0) to row B: a rising
  // write of the aggressor would set the victim, but the aggressor's cell is
  // never written
  model_next_start(2, target);
  void'(cmb_model_add_fault(target, FAULT_IDEM_CPL, addr_b, 5, addr_a, 2, 1, 1));
  stuck_word(target, SPARE_ROW_C, 0, 0);
  model_launches(lone);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_passes(target, 2, 3, "coupling from under a spare row");
  model_repair_run(lone, 2, DIAG_FULL_LOG, 3, "coupling from under a spare row");

  // Address decoder fault: addr_a reaches addr_b's cell, but addr_a is served
  // by spare row 0, so addr_b keeps its own data. A bit stuck on row D takes
  // the spare column for the re-test.
  model_next_start(2, target);
  void'(cmb_model_add_fault(target, FAULT_ADDR_ALIAS, addr_a, 0, addr_b, 0, 0, 0));
  void'(cmb_model_add_fault(target, FAULT_STUCK_AT, cmb_model_address(TYPE_TB, SPARE_ROW_D, 0), 4, 0, 0, 1, 0));
  model_launches(lone);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_passes(target, 2, 3, "decoder fault under a spare row");
  model_repair_run(lone, 2, DIAG_FULL_LOG, 3, "decoder fault under a spare row");

  // Spare column on one IO, then a write disturb coupling inside one word
  // whose aggressor bit lies on that IO: writes leave the IO to the spare
  // column, so the coupling never fires
  power_up();
  model_setup(2);
  for (int r = 0; r < 3; r++) begin
    void'(cmb_model_add_fault(target, FAULT_STUCK_AT, cmb_model_address(TYPE_TB, 2 + 4 * r, 0), SPARE_IO, 0, 0,
                              r % 2, 0));
  end
  model_repair_run(lone, 2, DIAG_FULL_LOG, 3, "IO repaired by the spare column");
  model_next_start(2, target);
  void'(cmb_model_add_fault(target, FAULT_DISTURB_CPL, addr_b, 1, addr_b, SPARE_IO, 2, 1));
  stuck_word(target, SPARE_ROW_C, 0, 0);
  model_launches(lone);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_passes(target, 2, 3, "coupling from under a spare column");
  model_repair_run(lone, 2, DIAG_FULL_LOG, 3, "coupling from under a spare column");
endtask

// Three memories of two groups in repair passes at the same time on tb_mix:
// tb with a faulty spare column cell (three passes), ta with a stuck word and
// buf with a stuck bit (two passes each). The program is short, so the re-tests
// of tb and ta come and go while buf's first pass runs.
task automatic test_repair_three(input int seed);
  logic [NUM_MEMS-1:0] busy;
  int                  buf_mem;
  int                  tb_mem;
  int                  ta_mem;

  buf_mem = -1;
  tb_mem  = -1;
  ta_mem  = -1;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (type_of(m) == TYPE_BUF && buf_mem < 0) buf_mem = m;
    if (type_of(m) == TYPE_TB && tb_mem < 0) tb_mem = m;
    if (type_of(m) == TYPE_TA && ta_mem < 0) ta_mem = m;
  end
  if (buf_mem < 0 || tb_mem < 0 || ta_mem < 0 || buf_mem / NUM_COLLARS == ta_mem / NUM_COLLARS) begin
    fail("this test needs buf, tb and ta, with ta in another group than buf");
    return;
  end
  busy = (NUM_MEMS'(1) << buf_mem) | (NUM_MEMS'(1) << tb_mem) | (NUM_MEMS'(1) << ta_mem);

  power_up();
  apb.idle_max = seed % 3;
  clear_spare_faults();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);

  for (int r = 2; r <= 6; r += 2) begin
    void'(cmb_model_add_fault(tb_mem, FAULT_STUCK_AT, cmb_model_address(TYPE_TB, r, 0), 3, 0, 0, 1, 0));
  end
  bad_spare_col(tb_mem, 0, 9, 0, 1'b1);
  if (cmb_model_add_spare_fault(tb_mem, 1, 0, 9, 0, 0, 1) < 0) fail("spare fault refused");
  stuck_word(ta_mem, 5, 1, 4);
  void'(cmb_model_add_fault(buf_mem, FAULT_STUCK_AT, 700, 77, 0, 0, 1, 0));

  model_launches(busy);
  cmb_model_set_repair_mode(1, 3);
  cmb_model_predict();
  expect_passes(tb_mem, 3, 3, "tb");
  expect_passes(ta_mem, 2, 1, "ta");
  expect_passes(buf_mem, 2, 1, "buf");
  model_repair_run(busy, 0, DIAG_FULL_LOG, 3, "three memories in repair passes");
  clear_spare_faults();
endtask

// Context hold: on tb_one every memory has its own type, so each runs on a
// context of its own. tb and tc fail every read, so the collector, which takes
// one entry a cycle, falls behind and their queue thresholds hold their own
// contexts, while ta and td keep issuing. The group's hold checker asserts the
// second half cycle by cycle; here we count the cycles in which ta's macro
// took an op while a threshold of tb or tc was up and the log was not full.
int context_hold_overlap = 0;
int context_hold_threshold = 0;

always @(posedge clk) begin
  logic [NUM_COLLARS-1:0] threshold;
  threshold = dut.g_group[0].u_group.collar_threshold;
  if (threshold[1] === 1'b1 || threshold[2] === 1'b1) begin
    context_hold_threshold++;
    if (dut.g_group[0].u_group.log_hold !== 1'b1 && (mem_rd_en[0] === 1'b1 || mem_wr_en[0] === 1'b1)) begin
      context_hold_overlap++;
    end
  end
end

task automatic test_context_hold(input int seed);
  power_up();
  apb.idle_max = seed % 2;
  if (NUM_GROUPS != 1 || NUM_COLLARS < 4) begin
    fail("this test needs the tb_one build");
    return;
  end
  log_fairness_program();
  model_setup(0);
  for (int m = 1; m <= 2; m++) begin
    for (int a = 0; a < int'(MEM_TYPES[type_of(m)].depth); a++) begin
      void'(cmb_model_add_fault(m, FAULT_STUCK_AT, a, 0, 0, 0, 1, 0));
      void'(cmb_model_add_fault(m, FAULT_STUCK_AT, a, 1, 0, 0, 0, 0));
    end
  end
  context_hold_overlap   = 0;
  context_hold_threshold = 0;
  run_diag(0, ALL_MEMS, DIAG_FULL_LOG, "tb and tc failing every read");
  $display("threshold of tb or tc up for %0d cycles, ta issuing in %0d of them", context_hold_threshold,
           context_hold_overlap);
  if (context_hold_overlap < 8) begin
    fail($sformatf("ta issued in %0d cycles beside a threshold hold, expected at least 8", context_hold_overlap));
  end
  if (cmb_model_fail(0) != 0 || cmb_model_fail(3) != 0) begin
    fail("the model has fails on ta or td");
  end
endtask
