// Registers, march runs, faults, user programs and walk orders

// Reset values, identification and refused accesses
task automatic test_registers();
  logic [31:0] data;
  logic [63:0] out;
  logic [3:0]  captured;
  jtag_status_e status;
  logic error;
  int ready_delay;

  rst_n = 1'b0;
  jtag.pulse_trst(40.0);
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check_en = 1'b1;
  wait_repair_ready();
  repeat (2) @(posedge clk);
  ready_delay = int'(repair_ready_cycle - reset_release_cycle);
  $display("repair_ready rose %0d cycles after rst_n (cycles %0d and %0d)", ready_delay, repair_ready_cycle, reset_release_cycle);
  // An empty array: 256 reads of a few cycles each
  if (ready_delay < 256 || ready_delay > 2000) begin
    fail($sformatf("repair_ready rose %0d cycles after reset with an empty array", ready_delay));
  end

  // IDCODE after TAP reset, then BYPASS
  jtag.reset_tap();
  jtag.scan_dr('0, 32, out);
  if (out[31:0] !== IDCODE) fail($sformatf("IDCODE %h, expected %h", out[31:0], IDCODE));
  jtag.scan_ir(4'hF, captured);
  if (captured !== 4'b0001) fail($sformatf("Capture-IR %b", captured));
  jtag.scan_dr(64'h2, 2, out);
  if (out[0] !== 1'b0) fail($sformatf("BYPASS captured %b", out[0]));
  jtag.scan_ir(4'h3, captured);
  jtag.scan_dr(64'h1, 2, out);
  if (out[1:0] !== 2'b10) fail($sformatf("unused instruction 3 is not one-bit bypass (%b)", out[1:0]));
  jtag.select_regacc();

  // First REGACC capture after TAP reset reports no access
  jtag.regacc_scan(JCMD_NOP, '0, '0, status, out[11:0], data);
  if (status != JST_NONE) fail($sformatf("first capture after TAP reset: %s", status.name()));

  // Reset values through APB
  reg_expect(REG_ID, ID_VALUE, '1, "ID");
  reg_expect(REG_CTRL, 32'h0, '1, "CTRL");
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR");
  reg_expect(REG_MODE, 32'h300, '1, "MODE");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET");
  reg_expect(REG_PROG_SEL, 32'h2, '1, "PROG_SEL");
  reg_expect(REG_IRQ_EN, 32'h0, '1, "IRQ_EN");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS");
  reg_expect(REG_CYCLES_LO, 32'h0, '1, "CYCLES_LO");
  reg_expect(REG_CYCLES_HI, 32'h0, '1, "CYCLES_HI");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS");
  reg_expect(REG_GROUP_FAIL, 32'h0, '1, "GROUP_FAIL");
  reg_expect(REG_FUSE_PULSE, 32'h1000, '1, "FUSE_PULSE");
  reg_expect(REG_FUSE_STATUS, 32'h0, '1, "FUSE_STATUS");
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN[0]");
  for (int w = 1; w < 8; w++) reg_expect(REG_MEM_EN + 12'(4 * w), 32'h0, '1, "MEM_EN");
  reg_expect(REG_RESULT_SEL, 32'h0, '1, "RESULT_SEL");
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS");
  for (int w = 0; w < 3; w++) reg_expect(12'h088 + 12'(4 * w), 32'h0, '1, "RESULT_REPAIR");
  for (int w = 0; w < 2; w++) reg_expect(12'h094 + 12'(4 * w), 32'h0, '1, "RESULT_ECC");
  for (int w = 0; w < 8; w++) reg_expect(REG_RESULT_COLFAIL + 12'(4 * w), 32'h0, '1, "COLFAIL");
  for (int e = 0; e < PROG_RAM_ELEMS; e += 7) begin
    for (int w = 0; w < 4; w++) reg_expect(REG_PROG_RAM + 12'(16 * e + 4 * w), 32'h0, '1, "PROG_RAM");
  end

  // The same through JTAG
  use_jtag = 1'b1;
  reg_expect(REG_ID, ID_VALUE, '1, "ID by JTAG");
  reg_expect(REG_MODE, 32'h300, '1, "MODE by JTAG");
  reg_read(12'h07C, data, 1'b1);
  reg_write(REG_ID, 32'h1234_5678, 1'b1);
  reg_write(REG_IRQ_EN, 32'h5);
  reg_expect(REG_IRQ_EN, 32'h5, '1, "IRQ_EN by JTAG");
  use_jtag = 1'b0;
  reg_expect(REG_IRQ_EN, 32'h5, '1, "IRQ_EN written by JTAG");
  reg_write(REG_IRQ_EN, 32'h0);

  // Refused accesses change nothing
  reg_write(REG_ID, 32'hFFFF_FFFF, 1'b1);
  reg_expect(REG_ID, ID_VALUE, '1, "ID after write");
  reg_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
  reg_write(REG_CYCLES_LO, 32'h1, 1'b1);
  reg_write(REG_RESULT_STATUS, 32'h1, 1'b1);
  reg_read(12'h07C, data, 1'b1);
  reg_read(12'h09C, data, 1'b1);
  reg_write(12'h094, 32'h1, 1'b1);
  reg_write(12'h098, 32'h1, 1'b1);
  reg_read(12'h3FC, data, 1'b1);
  reg_read(12'h600, data, 1'b1);
  reg_write(12'h07C, 32'h1, 1'b1);
  apb.write_strobe(REG_BUDGET, 32'h0000_1234, 4'b0111, error);
  if (error !== 1'b1) fail("write with a strobe low accepted");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET after a strobe-low write");
  apb.write_strobe(REG_MODE, 32'h0000_0001, 4'b0000, error);
  if (error !== 1'b1) fail("write with no strobe accepted");
  reg_expect(REG_MODE, 32'h300, '1, "MODE after a no-strobe write");

  // Read-write fields
  reg_write(REG_MODE, 32'hFFFF_F0F2);
  reg_expect(REG_MODE, 32'h0000_0012, 32'h0000_0F13, "MODE fields");
  reg_write(REG_MODE, 32'h300);
  reg_write(REG_BUDGET, 32'hFFFF_0007);
  reg_expect(REG_BUDGET, 32'h0000_0007, 32'h0000_FFFF, "BUDGET");
  reg_write(REG_BUDGET, 32'hFFFF);
  reg_write(REG_MEM_EN, 32'hFFFF_FFFF);
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN absent bits");
  reg_write(REG_MEM_EN + 12'h4, 32'hFFFF_FFFF);
  reg_expect(REG_MEM_EN + 12'h4, 32'h0, '1, "MEM_EN[1] absent");
  reg_write(REG_PROG_RAM + 12'h1F4, 32'hA5A5_5A5A);
  reg_expect(REG_PROG_RAM + 12'h1F4, 32'hA5A5_5A5A, '1, "PROG_RAM[31][1]");
  reg_write(REG_PROG_RAM + 12'h1F4, 32'h0);
  reg_write(REG_RESULT_SEL, 32'(NUM_MEMS), 1'b1);
  reg_write(REG_RESULT_SEL, 32'(NUM_MEMS - 1));
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS of an untested memory");

  // Commands while idle
  reg_write(REG_CTRL, 32'h0, 1'b1);
  reg_expect(REG_ERROR, 32'h8, '1, "ERROR.CMD_ERR");
  reg_expect(REG_STATUS, 32'h280, '1, "STATUS with ERROR");
  reg_write(REG_ERROR, 32'h8);
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR cleared");
  reg_write(REG_CTRL, CMD_START | CMD_PAUSE, 1'b1);
  reg_expect(REG_ERROR, 32'h8, '1, "ERROR.CMD_ERR for two bits");
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_CTRL, CMD_ABORT);
  reg_write(REG_CTRL, CMD_PAUSE);
  reg_write(REG_CTRL, CMD_RESUME);
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after idle commands");
  // BURN with every repair register empty programs nothing
  reg_write(REG_CTRL, CMD_BURN);
  wait_status(ST_FUSE_BUSY, 1'b0, 20000, data, 1);
  reg_expect(REG_STATUS, 32'h080, 32'h0000_010F, "STATUS after BURN");
  reg_expect(REG_FUSE_STATUS, 32'h0400_0000, '1, "FUSE_STATUS after BURN with nothing to burn");
  if (efuse.pulses != 0) fail("program pulses in a burn with nothing to burn");
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS cleared");
  if (irq !== 1'b0) fail("irq high with IRQ_EN clear");
endtask

// March test on every memory, fault-free, functional traffic running
task automatic test_march(input int prog_sel, input int seed);
  power_up();
  apb.idle_max = 3;
  func_random  = 1'b1;
  model_setup(prog_sel);
  if (cmb_model_check_program() != 0) fail("model refuses a ROM program");
  run_full(prog_sel, ALL_MEMS, 1'b0, prog_sel == 1 ? "MATS+" : "March C-");

  // Once more with a random subset of memories
  model_setup(prog_sel);
  begin
    logic [NUM_MEMS-1:0] enables;
    enables = NUM_MEMS'($urandom) | NUM_MEMS'(1 << (seed % NUM_MEMS));
    run_full(prog_sel, enables, 1'b0, "subset");
  end
endtask

// Sampled faults of every model, several rounds
task automatic test_faults(input int prog_sel, input int seed);
  power_up();
  apb.idle_max = 2;
  for (int round = 0; round < FAULT_KINDS; round += 2) begin
    model_setup(prog_sel);
    inject_faults(round, seed, 2);
    run_full(prog_sel, ALL_MEMS, 1'b1, $sformatf("faults round %0d", round));
  end
endtask

// A user program with every walk and data feature
function automatic void build_user_program(input int delay_count);
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_ND),
                    op_w(SRC_D, 1'b1));
  elem.hammer_count = 8'd3;
  program_add(elem);
  program_add(delay_elem(delay_count, 1));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 3, op_r(SRC_D),
                         op_r(SRC_D, 1'b1), op_w(SRC_ND)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_ROW_STRIPE, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_ROW_STRIPE, 0, 3, op_r(SRC_D),
                    op_w(SRC_ND, 1'b0, 1'b1), op_r(SRC_ND, 1'b0, 1'b1));
  elem.mask_pattern = 4'b0101;
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b0, BG_COL_STRIPE, 0, 2, op_w(SRC_D),
                         op_r(SRC_D, 1'b1)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_COL_STRIPE, 0, 2, op_r(SRC_D),
                    op_w(SRC_ND, 1'b1, 1'b1));
  elem.mask_pattern = 4'b1010;
  elem.hammer_count = 8'd0;
  program_add(elem);
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
endfunction

task automatic test_user(input bit via_jtag, input int seed);
  logic [31:0] status;
  power_up();
  use_jtag     = via_jtag;
  apb.idle_max = 4;
  func_random  = !via_jtag;
  build_user_program(150);
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses the user program");
  run_full(0, ALL_MEMS, 1'b0, via_jtag ? "user program by JTAG" : "user program by APB");

  // Again with faults, by APB, because the run above has checked the JTAG path.
  // The program and the other settings stay from that run, so only START and
  // the read-back go over the bus.
  use_jtag = 1'b0;
  model_setup(0);
  inject_faults(seed, seed, 2);
  func_random = 1'b0;
  predict_and_arm(ALL_MEMS, 1'b1);
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "user program with faults");
  if (irq !== 1'b1) fail("user program with faults: irq low with IRQ_STATUS.DONE and IRQ_EN.DONE set");
  clear_irq();
endtask

// The user program again, with random bits in every field that its elements do
// not use: op slots past the op count, delay fields of march elements, march
// fields of the delay and END elements
task automatic test_unused_fields(input int seed);
  elem_t elem;
  power_up();
  build_user_program(150);
  for (int e = 0; e < program_length; e++) begin
    elem = program_elems[e];
    for (int k = int'(elem.op_count); k < MAX_OPS; k++) begin
      elem.ops[k] = op_t'($urandom);
    end
    if (elem.kind == KIND_MARCH) begin
      elem.delay_count = 24'($urandom);
      elem.delay_shift = 4'($urandom);
    end else begin
      elem.order     = order_e'($urandom_range(0, 2));
      elem.op_count  = 4'($urandom);
      elem.bg_set    = bg_set_e'($urandom_range(0, 9));
      elem.ops       = (MAX_OPS * $bits(op_t))'({$urandom, $urandom});
      elem.loop_mode = loop_mode_e'($urandom_range(0, 2));
    end
    program_elems[e] = elem;
  end
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses the program with unused fields set");
  run_full(0, ALL_MEMS, 1'b0, "user program with unused fields set");
endtask

// Descending order with complement on the deepest memory, op by op
task automatic test_descending(input int seed);
  elem_t elem;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_ND),
                         op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  run_full(0, ALL_MEMS, 1'b0, "descending with complement");

  // March C- with complement walks; idempotent coupling between addresses 1 and N-1
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int depth;
    depth = int'(MEM_TYPES[type_of(m)].depth);
    void'(cmb_model_add_fault(m, FAULT_IDEM_CPL, depth - 1, 0, 1, 0, 1, 1));
    void'(cmb_model_add_fault(m, FAULT_IDEM_CPL, 1, 1, depth - 1, 1, 0, 0));
  end
  run_full(0, ALL_MEMS, 1'b1, "complement March C- with CFid");
endtask
