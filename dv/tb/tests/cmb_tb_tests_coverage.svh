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

// Each intra-word class that the March LR word test targets, one round a class. A
// memory whose organization does not target the round's class takes the first of its
// own, so every memory still holds a fault that the model must see.
task automatic test_word_classes(input int seed);
  localparam int Select = 4;
  int all_classes[$];
  sample_classes(Select, ORG_ADJACENT, all_classes);
  power_up();
  apb.idle_max = 2;
  foreach (all_classes[round]) begin
    int failing;
    model_setup(Select);
    for (int m = 0; m < NUM_MEMS; m++) begin
      int        classes[$];
      int        found[$];
      mem_type_t mem_type;
      int        targeted;
      mem_type = MEM_TYPES[type_of(m)];
      sample_classes(Select, mem_type.org, classes);
      found = classes.find_first_index(c) with (c == all_classes[round]);
      targeted = (found.size() != 0) ? all_classes[round] : classes[0];
      add_word_fault(Select, round, m, targeted, $urandom_range(int'(mem_type.depth) - 1));
      session_word_classes[m][targeted] = 1'b1;
    end
    run_full(Select, ALL_MEMS, 1'b1, $sformatf("%s class %0d", rom_name(Select), all_classes[round]));

    failing = 0;
    for (int m = 0; m < NUM_MEMS; m++) failing += cmb_model_fail(m) != 0;
    if (failing != NUM_MEMS) fail($sformatf("%s class %0d: a targeted fault escaped the model", rom_name(Select),
                                            all_classes[round]));
  end
endtask
