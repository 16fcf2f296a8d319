// Test bodies and helpers, included in tb_top

// Tests built into this model, space-separated, or all when empty. The test
// runner gives each Verilator model the tests of its own build only, because
// every test body adds to the model's C++ compile.
parameter string BUILT_TESTS = "";

function automatic bit test_built(input string name);
  string listed, wanted;
  if (BUILT_TESTS == "") return 1'b1;
  listed = {" ", BUILT_TESTS, " "};
  wanted = {" ", name, " "};
  for (int i = 0; i + wanted.len() <= listed.len(); i++) begin
    if (listed.substr(i, i + wanted.len() - 1) == wanted) return 1'b1;
  end
  return 1'b0;
endfunction

// Dispatch, also used by the files below that register their own tests
// Each test gets a process of its own. Verilator inlines every task into its
// caller, and one process holding all the tests outgrew its C++ compile.
`define CMB_TEST(NAME, CALL) \
  if (test_built(NAME)) begin \
    initial begin \
      if (plusarg_test() == NAME) begin \
        test_claims++; \
        wait (test_go); \
        CALL; \
        finish_test(); \
      end \
    end \
  end

`include "tests/cmb_tb_host.svh"
`include "tests/cmb_tb_tests_march.svh"
`include "tests/cmb_tb_tests_control.svh"
`include "tests/cmb_tb_tests_perf.svh"
`include "tests/cmb_tb_tests_fuse_path.svh"
`include "tests/cmb_tb_tests_log_path.svh"
`include "tests/cmb_tb_tests_log_snapshot.svh"
`include "tests/cmb_tb_tests_repair_path.svh"
`include "tests/cmb_tb_tests_repair.svh"
`include "tests/cmb_tb_tests_diag.svh"
`include "tests/cmb_tb_tests_diag_events.svh"
`include "tests/cmb_tb_tests_log_hosts.svh"
`include "tests/cmb_tb_tests_diag_retest.svh"
`include "tests/cmb_tb_tests_fuse.svh"
`include "tests/cmb_tb_tests_timing.svh"
`include "tests/cmb_tb_tests_word.svh"
`include "tests/cmb_tb_tests_fuse_insert.svh"
`include "tests/cmb_tb_tests_coverage.svh"
`include "tests/cmb_tb_tests_powerup.svh"
`include "tests/cmb_tb_tests_powerup_jtag.svh"
`include "tests/cmb_tb_tests_chip.svh"
`include "tests/cmb_tb_tests_repair_model.svh"
`include "tests/cmb_tb_tests_review.svh"
`include "tests/cmb_tb_tests_closure.svh"
`include "tests/cmb_tb_tests_collide.svh"
`include "tests/cmb_tb_tests_collide_commands.svh"
`include "tests/cmb_tb_tests_collide_reset.svh"
`include "tests/cmb_tb_tests_program_random.svh"
`include "tests/cmb_tb_tests_program_refused.svh"
`include "tests/cmb_tb_tests_program_edges.svh"
`include "tests/cmb_tb_tests_rom.svh"
`include "tests/cmb_tb_tests_rom_control.svh"
`include "tests/cmb_tb_tests_rom_events.svh"
`include "tests/cmb_tb_tests_pair.svh"
`include "tests/cmb_tb_tests_pair_control.svh"
`include "tests/cmb_tb_tests_tran.svh"
`include "tests/cmb_tb_tests_tran_control.svh"
`include "tests/cmb_tb_tests_tran_refused.svh"
`include "tests/cmb_tb_tests_tran_grant.svh"
`include "tests/cmb_tb_tests_grant_timeout.svh"
`include "tests/cmb_tb_tests_tran_word.svh"
`include "tests/cmb_tb_tests_tran_restore.svh"
`include "tests/cmb_tb_tests_ecc.svh"
`include "tests/cmb_tb_tests_ecc_run.svh"

`CMB_TEST("registers",             test_registers())
`CMB_TEST("mats",                  test_march(1, test_seed))
`CMB_TEST("march",                 test_march(2, test_seed))
`CMB_TEST("mats_faults",           test_faults(1, test_seed))
`CMB_TEST("march_faults",          test_faults(2, test_seed))
`CMB_TEST("user_apb",              test_user(1'b0, test_seed))
`CMB_TEST("user_jtag",             test_user(1'b1, test_seed))
`CMB_TEST("unused_fields",         test_unused_fields(test_seed))
`CMB_TEST("descending",            test_descending(test_seed))
`CMB_TEST("abort",                 test_abort(test_seed))
`CMB_TEST("pause",                 test_pause(test_seed))
`CMB_TEST("pause_delay",           test_pause_delay(test_seed))
`CMB_TEST("system_reset",          test_system_reset(test_seed))
`CMB_TEST("start_after_reset",     test_start_after_reset(test_seed))
`CMB_TEST("trst",                  test_trst(test_seed))
`CMB_TEST("errors",                test_errors(test_seed))
`CMB_TEST("jtag_slow",             test_jtag_slow(test_seed))
`CMB_TEST("issue_efficiency",      test_issue_efficiency(test_seed))
`CMB_TEST("fuse_path",             test_fuse_path(test_seed))
`CMB_TEST("fuse_errors",           test_fuse_errors(test_seed))
`CMB_TEST("fuse_resets",           test_fuse_resets(test_seed))
`CMB_TEST("delay_gap",             test_delay_gap(test_seed))
`CMB_TEST("log_path",              test_log_path(test_seed))
`CMB_TEST("log_fairness",          test_log_fairness(test_seed))
`CMB_TEST("log_snapshot",          test_log_snapshot(test_seed))
`CMB_TEST("repair_path",           test_repair_path(test_seed))
`CMB_TEST("repair_random",         test_repair_random(test_seed))
`CMB_TEST("repair_cases",          test_repair_cases(test_seed))
`CMB_TEST("repair_schedule",       test_repair_schedule(test_seed))
`CMB_TEST("word_programs",         test_word_programs(test_seed))
`CMB_TEST("word_organization",     test_word_organization(test_seed))
`CMB_TEST("word_faults",           test_word_faults(test_seed))
`CMB_TEST("word_efficiency",       test_word_efficiency(test_seed))
`CMB_TEST("diag_volume_apb",       test_diag_volume(1'b0, test_seed, ALL_MEMS))
`CMB_TEST("diag_volume_jtag",      test_diag_volume(1'b1, test_seed, NUM_MEMS'(1)))
`CMB_TEST("diag_same_cycle",       test_diag_same_cycle(test_seed))
`CMB_TEST("diag_lat3_full",        test_diag_lat3_full(test_seed))
`CMB_TEST("diag_last_read",        test_diag_last_read(test_seed))
`CMB_TEST("diag_faults",           test_diag_faults(test_seed))
`CMB_TEST("diag_delay",            test_diag_delay(test_seed))
`CMB_TEST("diag_full_events",      test_diag_full_events(test_seed))
`CMB_TEST("diag_repair_sessions",  test_diag_repair_sessions(test_seed))
`CMB_TEST("log_hosts",             test_log_hosts(test_seed))
`CMB_TEST("diag_repair_retest",    test_diag_repair_retest(test_seed))
`CMB_TEST("fuse_load",             test_fuse_load(test_seed))
`CMB_TEST("fuse_not_ready",        test_fuse_not_ready(test_seed))
`CMB_TEST("fuse_burn",             test_fuse_burn(test_seed))
`CMB_TEST("fuse_burn_resets",      test_fuse_burn_resets(test_seed))
`CMB_TEST("fuse_flow",             test_fuse_flow(test_seed))
`CMB_TEST("scheduling",            test_scheduling(test_seed))
`CMB_TEST("fuse_insert_merge",     test_fuse_insert_merge(test_seed))
`CMB_TEST("fuse_insert_retire",    test_fuse_insert_retire(test_seed))
`CMB_TEST("fuse_insert_coupling",  test_fuse_insert_coupling(test_seed))
`CMB_TEST("fuse_insert_retire_column", test_fuse_insert_retire_column(test_seed))
`CMB_TEST("elements",              test_elements(test_seed))
`CMB_TEST("word_classes",          test_word_classes(test_seed))
`CMB_TEST("powerup",               test_powerup(test_seed))
`CMB_TEST("powerup_jtag",          test_powerup_jtag(test_seed))
`CMB_TEST("chip_load",             test_chip_load(test_seed))
`CMB_TEST("chip_repair",           test_chip_repair(test_seed))
`CMB_TEST("chip_burn",             test_chip_burn(test_seed))
`CMB_TEST("repair_spare_faults",   test_repair_spare_faults(test_seed))
`CMB_TEST("repair_three",          test_repair_three(test_seed))
`CMB_TEST("context_hold",          test_context_hold(test_seed))
`CMB_TEST("reset_handshake",       test_reset_handshake(test_seed))
`CMB_TEST("descending_cfid",       test_descending_cfid(test_seed))
`CMB_TEST("loop_widths",           test_loop_widths(test_seed))
`CMB_TEST("word_levels",           test_word_levels(test_seed))
`CMB_TEST("closure_fuse",          test_closure_fuse(test_seed))
`CMB_TEST("closure_program",       test_closure_program(test_seed))
`CMB_TEST("closure_delay_mark",    test_closure_delay_mark(test_seed))
`CMB_TEST("collide_hosts",         test_collide_hosts(test_seed))
`CMB_TEST("collide_w1c",           test_collide_w1c(test_seed))
`CMB_TEST("collide_end",           test_collide_end(test_seed))
`CMB_TEST("collide_commands",      test_collide_commands(test_seed))
`CMB_TEST("collide_restart",       test_collide_restart(test_seed))
`CMB_TEST("collide_ready",         test_collide_ready(test_seed))
`CMB_TEST("collide_log",           test_collide_log(test_seed))
`CMB_TEST("collide_program",       test_collide_program(test_seed))
`CMB_TEST("collide_trst",          test_collide_trst(test_seed))
`CMB_TEST("collide_reset",         test_collide_reset(test_seed))
`CMB_TEST("collide_fuse",          test_collide_fuse(test_seed))
`CMB_TEST("collide_repair",        test_collide_repair(test_seed))
`CMB_TEST("collide_fill",          test_collide_fill(test_seed))
`CMB_TEST("closure_first_fetch",   test_closure_first_fetch(test_seed))
`CMB_TEST("program_random",        test_program_random(test_seed))
`CMB_TEST("program_delay_fields",  test_program_delay_fields(test_seed))
`CMB_TEST("program_edges",         test_program_edges(test_seed))
`CMB_TEST("program_index_wrap",    test_program_index_wrap(test_seed))
`CMB_TEST("program_pause_end",     test_program_pause_end(test_seed))

`undef CMB_TEST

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
