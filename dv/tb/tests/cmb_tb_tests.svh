// Test bodies and helpers, included in tb_top

`include "tests/cmb_tb_host.svh"
`include "tests/cmb_tb_tests_march.svh"
`include "tests/cmb_tb_tests_control.svh"
`include "tests/cmb_tb_tests_perf.svh"
`include "tests/cmb_tb_tests_log_path.svh"
`include "tests/cmb_tb_tests_repair_path.svh"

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
    "log_path":         test_log_path(seed);
    "log_fairness":     test_log_fairness(seed);
    "repair_path":      test_repair_path(seed);
    "scheduling": begin
      if (!$value$plusargs("BUDGETS=%s", budgets)) budgets = "65535";
      test_scheduling(seed, budgets);
    end
    default: fail($sformatf("unknown test '%s'", name));
  endcase
endtask

task automatic finish_test();
  int total;
  repeat (10) @(posedge clk);
  total = tb_errors + apb.errors + jtag.errors;
  for (int m = 0; m < NUM_MEMS; m++) total += monitor_errors[m] + sram_errors[m];
  $display("errors: testbench %0d, APB %0d, JTAG %0d, total %0d", tb_errors, apb.errors,
           jtag.errors, total);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask
