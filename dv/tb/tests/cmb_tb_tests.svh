// Test bodies and helpers, included in tb_top

`include "tests/cmb_tb_host.svh"
`include "tests/cmb_tb_tests_march.svh"
`include "tests/cmb_tb_tests_control.svh"
`include "tests/cmb_tb_tests_perf.svh"
`include "tests/cmb_tb_tests_fuse_path.svh"
`include "tests/cmb_tb_tests_log_path.svh"
`include "tests/cmb_tb_tests_repair_path.svh"
`include "tests/cmb_tb_tests_repair.svh"
`include "tests/cmb_tb_tests_diag.svh"
`include "tests/cmb_tb_tests_diag_events.svh"
`include "tests/cmb_tb_tests_fuse.svh"
`include "tests/cmb_tb_tests_timing.svh"
`include "tests/cmb_tb_tests_word.svh"

// Dispatch
task automatic run_test(input string name, input int seed);
  string budgets;
  case (name)
    "registers":        test_registers();
    "mats":             test_march(1, seed);
    "march":            test_march(2, seed);
    "mats_faults":      test_faults(1, seed);
    "march_faults":     test_faults(2, seed);
    "user_apb":         test_user(1'b0, seed);
    "user_jtag":        test_user(1'b1, seed);
    "unused_fields":    test_unused_fields(seed);
    "descending":       test_descending(seed);
    "abort":            test_abort(seed);
    "pause":            test_pause(seed);
    "system_reset":     test_system_reset(seed);
    "start_after_reset": test_start_after_reset(seed);
    "trst":             test_trst(seed);
    "errors":           test_errors(seed);
    "jtag_slow":        test_jtag_slow(seed);
    "issue_efficiency": test_issue_efficiency(seed);
    "fuse_path":        test_fuse_path(seed);
    "fuse_errors":      test_fuse_errors(seed);
    "fuse_resets":      test_fuse_resets(seed);
    "delay_gap":        test_delay_gap(seed);
    "log_path":         test_log_path(seed);
    "log_fairness":     test_log_fairness(seed);
    "repair_path":      test_repair_path(seed);
    "repair_random":    test_repair_random(seed);
    "repair_cases":     test_repair_cases(seed);
    "repair_schedule":  test_repair_schedule(seed);
    "word_programs":    test_word_programs(seed);
    "word_organization": test_word_organization(seed);
    "word_faults":      test_word_faults(seed);
    "word_efficiency":  test_word_efficiency(seed);
    "scheduling": begin
      if (!$value$plusargs("BUDGETS=%s", budgets)) budgets = "65535";
      test_scheduling(seed, budgets);
    end
    "diag_volume_apb":  test_diag_volume(1'b0, seed, ALL_MEMS);
    "diag_volume_jtag": test_diag_volume(1'b1, seed, NUM_MEMS'(1));
    "diag_same_cycle":  test_diag_same_cycle(seed);
    "diag_lat3_full":   test_diag_lat3_full(seed);
    "diag_last_read":   test_diag_last_read(seed);
    "diag_faults":      test_diag_faults(seed);
    "diag_delay":       test_diag_delay(seed);
    "diag_full_events": test_diag_full_events(seed);
    "diag_repair_sessions": test_diag_repair_sessions(seed);
    "fuse_load":        test_fuse_load(seed);
    "fuse_not_ready":   test_fuse_not_ready(seed);
    "fuse_burn":        test_fuse_burn(seed);
    "fuse_burn_resets": test_fuse_burn_resets(seed);
    "fuse_flow":        test_fuse_flow(seed);
    default: fail($sformatf("unknown test '%s'", name));
  endcase
endtask

task automatic finish_test();
  int total;
  repeat (10) @(posedge clk);
  total = tb_errors + apb.errors + jtag.errors + efuse.errors;
  for (int m = 0; m < NUM_MEMS; m++) total += monitor_errors[m] + sram_errors[m];
  $display("errors: testbench %0d, APB %0d, JTAG %0d, eFuse %0d, total %0d", tb_errors,
           apb.errors, jtag.errors, efuse.errors, total);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask
