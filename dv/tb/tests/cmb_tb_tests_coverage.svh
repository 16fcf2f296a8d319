// Short runs for the cover points and RTL paths that the other tests leave out

// PAUSE, ABORT while paused, and a system reset, in each element of March C-
task automatic test_elements(input int seed);
  logic [31:0] status;
  power_up();
  func_random = 1'b1;
  for (int element = 0; element < 6; element++) begin
    model_setup(2);
    predict_and_arm(ALL_MEMS, 1'b0);
    host_setup(2, ALL_MEMS);
    clear_irq();
    reg_write(REG_CTRL, CMD_START);
    wait_in_element(element);
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
    reg_write(REG_CTRL, CMD_ABORT);
    wait_done(20000, status);
    check_results(ALL_MEMS, 1'b1, $sformatf("March C- aborted while paused in element %0d", element));
    clear_irq();

    model_setup(2);
    predict_and_arm(ALL_MEMS, 1'b0);
    reg_write(REG_CTRL, CMD_START);
    wait_in_element(element);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2 + $urandom_range(6)) @(posedge clk);
    if (mem_test !== '0) fail($sformatf("mem_test %b in a reset in element %0d", mem_test, element));
    rst_n <= 1'b1;
    wait_repair_ready();
    reg_expect(REG_STATUS, 32'h80, '1, $sformatf("STATUS after a reset in element %0d", element));
  end
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after the resets");
endtask
