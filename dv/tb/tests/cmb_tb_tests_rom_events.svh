// ROM build under ABORT, PAUSE, a full log and resets, and its write-data pins in test mode

// ABORT at a read of one ROM's pass under the ROM program. Every ROM still
// reading then has its verdict pending, and a faulty one must give neither
// FAIL nor a record, while one whose pass had ended keeps its verdict.
task automatic rom_abort_at(input int mem, input int reads, input logic [NUM_MEMS-1:0] faulty,
                            input int seed, input string what, input bit near_end = 1'b0);
  logic [31:0]         status;
  logic [NUM_MEMS-1:0] roms;
  roms = rom_set();
  rom_start(PROG_ROM_SIG, roms, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, faulty, seed);
  rom_wait_reads(mem, reads - control_lead, what);
  reg_write(REG_CTRL, CMD_ABORT);
  abort_landed = cycle;
  wait_done(20000, status);
  repeat (10) @(posedge clk);
  $display("%s: stopped at %0d reads of mem %0d", what, pin_reads[mem], mem);
  if (!near_end && pin_reads[mem] >= 2 * int'(MEM_TYPES[type_of(mem)].depth)) begin
    fail($sformatf("%s: ABORT landed after the last read of mem %0d", what, mem));
  end
  check_results(roms, 1'b1, what);
  rom_results(roms, 1'b1, what);
  rom_records(DIAG_FULL_LOG, what);
  reg_expect(REG_STATUS, 32'h8A, 32'h3DF, {what, ": STATUS"});
  clear_irq();
endtask

task automatic test_rom_abort(input int seed);
  logic [31:0] status;
  int          brom;
  int          lrom;
  int          small_rom;
  int          target;
  power_up();
  func_random = 1'b1;
  control_calibrate();
  brom      = first_of_type(TYPE_BROM);
  lrom      = first_of_type(TYPE_LROM);
  small_rom = first_of_type(seed % 2 ? TYPE_RA : TYPE_RB);

  // Neighbouring cycles in the ascending element of brom, then each element of
  // lrom and brom, and early in a small ROM's pass
  target = 3000 + 97 * (seed % 16);
  for (int k = 0; k < 4; k++) begin
    rom_abort_at(brom, target + k, '0, seed, $sformatf("ABORT at brom read %0d", target + k));
  end
  rom_abort_at(brom, 8192 + 500 + seed % 100, '0, seed, "ABORT in the descending element of brom");
  rom_abort_at(lrom, 1536 + 7 * (seed % 64), '0, seed, "ABORT in the descending element of lrom");
  rom_abort_at(lrom, 1000 + seed % 64, '0, seed, "ABORT in the ascending element of lrom");
  rom_abort_at(small_rom, 20 + seed % 40, '0, seed, "ABORT early in a small ROM");

  // Every ROM faulty: one whose pass ended before the ABORT keeps its failing verdict
  rom_abort_at(brom, 5000 + 11 * (seed % 50), rom_set(), seed, "ABORT of faulty ROMs in brom's pass");
  rom_abort_at(lrom, 500 + seed % 200, rom_set(), seed + 1, "ABORT of faulty ROMs in lrom's pass");
  for (int k = 0; k < 3; k++) begin
    rom_abort_at(small_rom, 40 + 2 * k, rom_set(), seed + 2,
                 $sformatf("ABORT of faulty ROMs at small ROM read %0d", 40 + 2 * k));
  end

  // Faulty ROMs and their ends around the ABORT: either outcome, but a
  // verdict, if given, is the whole signature's
  for (int k = -2; k <= 2; k++) begin
    rom_abort_at(lrom, 2 * 1536 + k - 4, rom_set(), seed + 3,
                 $sformatf("ABORT at %0d from lrom's last read", k - 4), 1'b1);
  end

  // PAUSE, then ABORT while paused
  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, rom_set(), seed + 4);
  rom_wait_reads(brom, 6000, "PAUSE before ABORT");
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
  reg_write(REG_CTRL, CMD_ABORT);
  abort_landed = cycle;
  wait_done(20000, status);
  check_results(rom_set(), 1'b1, "faulty ROMs aborted while paused");
  rom_results(rom_set(), 1'b1, "faulty ROMs aborted while paused");
  rom_records(DIAG_FULL_LOG, "faulty ROMs aborted while paused");
  clear_irq();

  // A whole run after the aborts
  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FULL_LOG);
  wait_done(4 * model_total_ops(rom_set()) + 20000, status);
  check_results(rom_set(), 1'b0, "ROM program after ABORT");
  rom_results(rom_set(), 1'b1, "ROM program after ABORT");
  rom_records(DIAG_FULL_LOG, "ROM program after ABORT");
  if (status[ST_PASS] !== 1'b1) fail($sformatf("ROM program after ABORT: STATUS %h", status));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (is_rom(type_of(m)) && model_signature(m) != golden_of(m)) begin
      fail($sformatf("ROM program: ROM %0d model signature %h, golden %h", m, model_signature(m),
                     golden_of(m)));
    end
  end
  clear_irq();
endtask

// PAUSE and RESUME at several points of the ROM passes: no read while paused,
// and the signature of the whole run is the golden one
task automatic test_rom_pause(input int seed);
  logic [31:0] status;
  int          brom;
  int          lrom;
  int          held [NUM_MEMS];
  int          points [4];
  power_up();
  func_random = 1'b1;
  brom = first_of_type(TYPE_BROM);
  lrom = first_of_type(TYPE_LROM);
  points = '{40 + seed % 30, 2000 + seed % 300, 8192 + seed % 7, 14000 + seed % 500};
  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FIRST_FAIL);
  foreach (points[p]) begin
    rom_wait_reads(brom, points[p], "PAUSE point");
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
    repeat (10) @(posedge clk);
    for (int m = 0; m < NUM_MEMS; m++) held[m] = pin_reads[m];
    pin_quiet = 1'b1;
    repeat (150 + $urandom_range(200)) @(posedge clk);
    pin_quiet = 1'b0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (pin_reads[m] != held[m]) fail($sformatf("mem %0d read while paused", m));
    end
    if (pin_held_read) fail("a ROM read issued while paused");
    $display("paused at brom read %0d, lrom read %0d", held[brom], held[lrom]);
    reg_write(REG_CTRL, CMD_RESUME);
  end
  wait_done(4 * model_total_ops(rom_set()) + 20000, status);
  check_results(rom_set(), 1'b0, "ROM program with pauses");
  rom_results(rom_set(), 1'b1, "ROM program with pauses");
  rom_records(DIAG_FIRST_FAIL, "ROM program with pauses");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (is_rom(type_of(m)) && pin_signature[m] != golden_of(m)) begin
      fail($sformatf("ROM program with pauses: ROM %0d signature %h, golden %h", m,
                     pin_signature[m], golden_of(m)));
    end
  end
  clear_irq();
endtask

// Full-log mode with SRAMs failing while the ROMs read: the log fills and
// holds every context, ROM passes included, and the signatures do not change
task automatic test_rom_log_hold(input int seed);
  elem_t       elem;
  logic [31:0] status;
  int          brom;
  int          held_at;
  power_up();
  brom = first_of_type(TYPE_BROM);
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.signature = 1'b1;
  program_add(elem);

  // Every read fails, so the log fills again and again
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND), op_r(SRC_ND));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'(3 + seed % 3);
  program_add(elem);
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.signature = 1'b1;
  program_add(elem);
  program_add(end_elem());

  model_setup(0);
  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  pin_clear();
  reg_write(REG_CTRL, CMD_START);

  // The first fill comes while brom reads its ascending element
  wait_status(ST_LOG_FULL, 1'b1, 20000, status, 5);
  held_at = pin_issued[brom];
  $display("log full at brom read %0d", held_at);
  if (held_at == 0 || held_at >= int'(MEM_TYPES[TYPE_BROM].depth)) begin
    fail($sformatf("log full at brom read %0d, not in its pass", held_at));
  end
  repeat (100) @(posedge clk);
  held_at = pin_issued[brom];
  repeat (200) @(posedge clk);
  if (pin_issued[brom] != held_at) fail("brom read on while the log was full");
  diag_drain(4 * model_total_ops(ALL_MEMS) + 400000, 1'b0, "ROM passes held by a full log");
  check_results(ALL_MEMS, 1'b0, "ROM passes held by a full log");
  rom_results(ALL_MEMS, 1'b0, "ROM passes held by a full log");
  rom_records(DIAG_FULL_LOG, "ROM passes held by a full log", 1'b0);
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "ROM passes held by a full log");
  if (diag_fills < 2) fail($sformatf("ROM passes held by a full log: %0d fills", diag_fills));
  clear_irq();
endtask

// System reset in the middle of the ROM passes, an APB access in the first
// cycle after it, then a whole run
task automatic test_rom_reset(input int seed);
  logic [31:0]       status;
  logic [31:0]       data;
  logic [31:0]       result;
  logic [DATA_W-1:0] vector;
  logic              error;
  int                brom;
  power_up();
  func_random = 1'b1;
  brom = first_of_type(TYPE_BROM);
  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FULL_LOG);
  rom_wait_reads(brom, 1000 + 613 * (seed % 20), "system reset point");

  // Functional mode from the first edge with reset asserted
  @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  #0.2;
  if (mem_test !== '0) fail($sformatf("mem_test %b after the first edge in system reset", mem_test));
  repeat (9) @(posedge clk);

  // Release, with an APB read landing in the first cycle after it and a write behind it
  apb.idle_max = 0;
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.read(REG_ID, data, error);
      if (error !== 1'b0 || data !== ID_VALUE) begin
        fail($sformatf("APB read in the first cycle after reset: %h error %b", data, error));
      end
      apb.write(REG_PROG_SEL, 32'(PROG_ROM_SIG), error);
      if (error !== 1'b0) fail("APB write right after reset refused");
    end
  join
  wait_repair_ready();
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after reset");
  reg_expect(REG_PROG_SEL, 32'(PROG_ROM_SIG), '1, "PROG_SEL written right after reset");
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after reset");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS after reset");
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, vector);
    if (result !== '0 || vector !== '0) begin
      fail($sformatf("after reset: mem %0d RESULT_STATUS %h COLFAIL %h", m, result, vector));
    end
  end

  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FULL_LOG);
  wait_done(4 * model_total_ops(rom_set()) + 20000, status);
  check_results(rom_set(), 1'b0, "ROM program after system reset");
  rom_results(rom_set(), 1'b1, "ROM program after system reset");
  rom_records(DIAG_FULL_LOG, "ROM program after system reset");
  if (status[ST_PASS] !== 1'b1) fail($sformatf("ROM program after system reset: STATUS %h", status));
  clear_irq();
endtask

// TRST alone in the middle of the ROM passes: they go on and pass
task automatic test_rom_trst(input int seed);
  logic [31:0] status;
  int          brom;
  int          issued_before;
  power_up();
  func_random = 1'b1;
  brom = first_of_type(TYPE_BROM);
  rom_start(PROG_ROM_SIG, rom_set(), ALL_MEMS, DIAG_FULL_LOG);
  rom_wait_reads(brom, 2000 + 500 * (seed % 10), "TRST point");
  issued_before = pin_issued[brom];
  jtag.pulse_trst(30.0);
  jtag.select_regacc();
  use_jtag = 1'b1;
  reg_expect(REG_ID, ID_VALUE, '1, "ID right after TRST");
  reg_expect(REG_STATUS, 32'h1, 32'h1, "STATUS.BUSY after TRST");
  use_jtag = 1'b0;
  if (pin_issued[brom] == issued_before) fail("brom stopped reading at TRST");
  wait_done(4 * model_total_ops(rom_set()) + 20000, status);
  check_results(rom_set(), 1'b0, "ROM program across TRST");
  rom_results(rom_set(), 1'b1, "ROM program across TRST");
  rom_records(DIAG_FULL_LOG, "ROM program across TRST");
  if (status[ST_PASS] !== 1'b1) fail($sformatf("ROM program across TRST: STATUS %h", status));
  clear_irq();
endtask

// Test-mode cycles of one memory in which wr_data bits above its width are not all 0
int     unused_mem = -1;
longint unused_cycles = 0;
longint unused_dirty = 0;
longint unused_first = -1;

always @(posedge clk) begin
  if (unused_mem >= 0 && rst_n && mem_test[unused_mem] === 1'b1) begin
    unused_cycles++;
    if ((mem_wr_data[unused_mem] & ~word_mask(type_of(unused_mem))) !== '0) begin
      unused_dirty++;
      if (unused_first < 0) unused_first = cycle;
    end
  end
end

// A read-only user program on ta, so that no write ever sets the write-data register: the
// bits above its 16 must still be 0 in every test-mode cycle, also from a random start
task automatic test_rom_unused_bits(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         status;
  int                  sram;
  power_up();
  sram    = first_of_type(TYPE_TA);
  enables = NUM_MEMS'(1) << sram;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(16'hFFFF);
  cmb_model_set_diag_mode(int'(DIAG_GONOGO));
  predict_and_arm(enables, 1'b0);
  host_setup(0, enables);
  reg_write(REG_MODE, 32'h0);
  clear_irq();
  unused_mem    = sram;
  unused_cycles = 0;
  unused_dirty  = 0;
  unused_first  = -1;
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * model_total_ops(enables) + 20000, status);
  unused_mem = -1;
  check_results(enables, 1'b0, "read-only program on ta");
  $display("read-only program on ta: mem %0d in test mode for %0d cycles, wr_data above bit %0d not 0 in %0d",
           sram, unused_cycles, MEM_TYPES[TYPE_TA].width - 1, unused_dirty);
  if (unused_cycles == 0) fail($sformatf("mem %0d never entered test mode", sram));
  if (unused_dirty != 0) begin
    fail($sformatf("mem %0d: mem_wr_data bits %0d and up not 0 in %0d of %0d test-mode cycles, first at cycle %0d",
                   sram, MEM_TYPES[TYPE_TA].width, unused_dirty, unused_cycles, unused_first));
  end
  clear_irq();
endtask

`CMB_TEST("rom_abort",    test_rom_abort(test_seed))
`CMB_TEST("rom_pause",    test_rom_pause(test_seed))
`CMB_TEST("rom_log_hold", test_rom_log_hold(test_seed))
`CMB_TEST("rom_reset",    test_rom_reset(test_seed))
`CMB_TEST("rom_trst",     test_rom_trst(test_seed))
`CMB_TEST("rom_unused_bits", test_rom_unused_bits(test_seed))
