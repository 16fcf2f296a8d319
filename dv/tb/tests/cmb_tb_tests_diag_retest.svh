// Diagnosis log of repair re-tests that still fail, against the model's pass prediction

// tb alone under March C-: IO 3 of rows 2, 4 and 6 stuck, which the spare
// column takes, and the spare column's cell at row 9 stuck at 1, so the first
// re-test fails there and a spare row on row 9 repairs it in the third pass
task automatic diag_retest_run(input diag_mode_e mode, input int max_passes, input string what);
  logic [NUM_MEMS-1:0] lone;
  logic [31:0]         result;
  logic [31:0]         word;
  logic [DATA_W-1:0]   col_fail;
  bit   [95:0]         expected;
  bit   [67:0]         repair;
  int                  target;
  int                  passes;
  int                  flags;
  int                  count;
  int                  prints;

  target = -1;
  for (int m = 0; m < NUM_MEMS && target < 0; m++) if (type_of(m) == TYPE_TB) target = m;
  lone = NUM_MEMS'(1) << target;

  model_setup(2);
  clear_spare_faults();
  for (int i = 0; i < 3; i++) begin
    void'(cmb_model_add_fault(target, FAULT_STUCK_AT, cmb_model_address(TYPE_TB, 2 + 2 * i, 0), 3, 0, 0, i % 2, 0));
  end
  bad_spare_col(target, 0, 9, 0, 1'b1);
  if (cmb_model_add_spare_fault(target, 1, 0, 9, 0, 0, 1) < 0) fail($sformatf("%s: spare fault refused", what));
  cmb_model_set_repair_mode(1, max_passes);
  model_launches(lone);
  predict_and_arm(lone, 1'b1);
  passes = cmb_model_passes(target);
  flags  = cmb_model_repair_result(target, repair);
  if (passes < 2 || cmb_model_pass_fail_count(target, 2) <= 0) begin
    fail($sformatf("%s: the model's first re-test does not fail (%0d passes)", what, passes));
  end

  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = max_passes;
  host_setup(2, lone);
  reg_write(REG_MODE, 32'h0000_0010 | (32'(max_passes) << 8) | 32'(mode));
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_drain(400000, 1'b0, what);

  // Passes, flags, sessions and the repair register
  read_result(target, result, col_fail);
  if (int'(result[7:4]) != passes || result[2] !== flags[0] || result[3] !== flags[1]
      || int'(result[25:16]) != cmb_model_pass_session(target, passes)) begin
    fail($sformatf("%s: RESULT_STATUS %h, model %0d passes, REPAIRED %0d, UNREPAIRABLE %0d, SESSION %0d", what,
                   result, passes, flags & 1, flags >> 1, cmb_model_pass_session(target, passes)));
  end
  reg_expect(REG_SESSIONS, 32'(cmb_model_sessions()), '1, {what, ": SESSIONS"});
  for (int w = 0; w < 3; w++) begin
    reg_read(REG_RESULT_SEL + 12'(8 + 4 * w), word);
    if (word !== repair_word(repair, w)) begin
      fail($sformatf("%s: repair word %0d is %h, model %h", what, w, word, repair_word(repair, w)));
    end
  end
  if (ra_passes[target] != passes) fail($sformatf("%s: pin monitor counts %0d passes, model %0d", what,
                                                  ra_passes[target], passes));

  // Records of every pass, in order, each under its pass's session
  cmb_model_set_diag_mode(int'(mode));
  count  = cmb_model_log_count(target);
  prints = 0;
  if (diag_seen[target].size() != count) begin
    fail($sformatf("%s: %0d records, model %0d", what, diag_seen[target].size(), count));
  end
  for (int r = 0; r < diag_seen[target].size() && r < count; r++) begin
    void'(cmb_model_get_log(target, r, expected));
    if (diag_seen[target][r] !== expected && prints++ < 5) begin
      fail($sformatf("%s: record %0d (pass %0d) is %s, model %s", what, r, cmb_model_log_pass(target, r),
                     record_text(diag_seen[target][r]), record_text(expected)));
    end
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (m != target && diag_seen[m].size() != 0) fail($sformatf("%s: records of mem %0d", what, m));
  end
  $display("%s: mem %0d, %0d passes, %0d records (%0d in re-tests), RESULT_STATUS %h", what, target, passes,
           count, count - (mode == DIAG_FULL_LOG ? cmb_model_pass_fail_count(target, 1) : 1), result);

  clear_spare_faults();
  monitor_repeats = 1'b0;
  tb_repair_mode  = 1'b0;
  cmb_model_set_repair_mode(0, 1);
  clear_irq();
endtask

task automatic test_diag_repair_retest(input int seed);
  apb.idle_max = seed % 3;
  power_up();
  diag_retest_run(DIAG_FULL_LOG, 4, "re-test fails, full log");
  power_up();
  diag_retest_run(DIAG_FIRST_FAIL, 4, "re-test fails, first fail");
  power_up();
  diag_retest_run(DIAG_FULL_LOG, 2, "re-test fails, max passes 2");
endtask
