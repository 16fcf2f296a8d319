// Chip build end to end: fuse load, a budgeted run with the log drained, repair, burn and reload

// Memory number of the nth collar of a type in a group, or -1
function automatic int chip_mem(input int group, input int unsigned type_id, input int nth = 0);
  int seen;
  seen = 0;
  for (int c = 0; c < NUM_COLLARS; c++) begin
    if (mem_type(group, c) != type_id) continue;
    if (seen == nth) return group * NUM_COLLARS + c;
    seen++;
  end
  return -1;
endfunction

task automatic chip_read_cycles(output longint cycles);
  logic [31:0] word;
  reg_read(REG_CYCLES_LO, word);
  cycles = longint'(word);
  reg_read(REG_CYCLES_HI, word);
  cycles += longint'(word[7:0]) << 32;
endtask

// Power-up load of the fused image: status, repair ports and result window against the model
task automatic chip_load_check(input int images, input string what);
  logic [31:0] status;
  logic [31:0] fuse_status;
  logic [31:0] error;
  longint      load_cycles;
  load_cycles = repair_ready_cycle - reset_release_cycle;
  reg_read(REG_STATUS, status);
  if (status[ST_FUSE_BUSY] !== 1'b0 || status[ST_REPAIR_READY] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h after the load", what, status));
  end
  reg_read(REG_FUSE_STATUS, fuse_status);
  if (fuse_status[7:0] != 8'(images) || fuse_status[15:8] != 8'(cmb_fuse_bad_images()) ||
      fuse_status[24:16] != 9'(cmb_fuse_next_word()) || fuse_status[27:25] != 3'(MODEL_BURN_NONE)) begin
    fail($sformatf("%s: FUSE_STATUS %h, model images %0d bad %0d next word %0d", what, fuse_status,
                   images, cmb_fuse_bad_images(), cmb_fuse_next_word()));
  end
  reg_read(REG_ERROR, error);
  if (error[ERR_IMAGE] !== 1'b0) fail($sformatf("%s: ERROR %h", what, error));
  repair_compare(what);
  repair_results_compare(what);
  $display("FIGURE chip fuse load, %s: %0d cycles from reset release to repair_ready, %0d images, %0d words",
           what, load_cycles, images, cmb_fuse_next_word());
endtask

// Faults of the budgeted run, in four groups and four types
task automatic chip_log_faults(input int seed, output logic [NUM_MEMS-1:0] faulty);
  int spad;
  int fifo;
  int cache;
  int rf;
  spad  = chip_mem(0, TYPE_SPAD, 2);
  fifo  = chip_mem(2, TYPE_FIFO, 1);
  cache = chip_mem(5, TYPE_CACHE, 3);
  rf    = chip_mem(7, TYPE_RF, 4);
  faulty = '0;
  stuck_word(spad, 5, 1, 10);
  cmb_model_random_faults(fifo, FAULT_TRANSITION, 2, seed * 31 + fifo);
  stuck_io(cache, 7, 20, 3);
  cmb_model_random_faults(rf, FAULT_STUCK_AT, 2, seed * 37 + rf);
  faulty[spad]  = 1'b1;
  faulty[fifo]  = 1'b1;
  faulty[cache] = 1'b1;
  faulty[rf]    = 1'b1;
endtask

// Every memory under one budget, full log drained by APB while the test runs
task automatic chip_log_run(input int prog_sel, input int budget, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         sessions;
  longint              cycles;
  longint              bound;
  longint              limit;
  real                 ratio;

  model_setup(prog_sel);
  chip_log_faults(seed, faulty);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(prog_sel, ALL_MEMS, budget);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  budget_peak = 0;
  $display("chip: %s at budget %0d starts at cycle %0d", rom_name(prog_sel), budget, cycle);
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(ALL_MEMS) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) limit += 2500 * cmb_model_fail_read_count(m);
  diag_drain(limit, 1'b0, "chip log run");
  check_results(ALL_MEMS, 1'b0, "chip log run");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "chip log run");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (faulty[m] && diag_seen[m].size() == 0) begin
      fail($sformatf("chip log run: mem %0d holds faults and exported no record", m));
    end
  end
  clear_irq();

  chip_read_cycles(cycles);
  reg_read(REG_SESSIONS, sessions);
  bound = cmb_model_schedule_bound(budget);
  ratio = real'(cycles) / real'(bound);
  $display("FIGURE chip scheduling %s budget %0d: %0d cycles, bound %0d, ratio %0.3f, %0d sessions, peak weight %0d, %0d log fills: %s",
           rom_name(prog_sel), budget, cycles, bound, ratio, sessions[9:0], budget_peak, diag_fills,
           ratio <= 1.15 ? "met" : "MISSED (requirement is within 15%)");
  if (sessions[9:0] < 2) fail($sformatf("chip log run: budget %0d left %0d sessions", budget, sessions[9:0]));
  if (ratio > 1.15) fail($sformatf("chip scheduling at budget %0d is %0.3f of the bound", budget, ratio));
endtask

// Repair faults in four groups: a spare row repairs the spad, the buf needs three rows
// and has two, a spare column repairs the fifo, and the rf has no spares
task automatic chip_repair_faults(output int repaired, output int unrepairable);
  int column;
  int no_spares;
  repaired     = chip_mem(4, TYPE_SPAD, 1);
  unrepairable = chip_mem(1, TYPE_BUF, 2);
  column       = chip_mem(6, TYPE_FIFO, 0);
  no_spares    = chip_mem(3, TYPE_RF, 0);
  stuck_word(repaired, 7, 2, 0);
  for (int r = 0; r < 3; r++) stuck_word(unrepairable, 3 + 6 * r, r, 4 * r);
  stuck_io(column, 9, 30, 4);
  stuck_word(no_spares, 2, 0, 20);
endtask

task automatic chip_repair_run(input int prog_sel, input int budget);
  int          repaired;
  int          unrepairable;
  logic [31:0] status;
  longint      cycles;

  model_setup(prog_sel);
  clear_spare_faults();
  chip_repair_faults(repaired, unrepairable);
  insert_monitors_from_fuses();
  predict_and_arm(ALL_MEMS, 1'b1);
  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = 3;
  host_setup(prog_sel, ALL_MEMS, budget);
  reg_write(REG_MODE, 32'h0000_0310);
  clear_irq();
  $display("chip: repair run starts at cycle %0d", cycle);
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * 4 * model_total_ops(ALL_MEMS) + 20000, status);
  repeat (20) @(posedge clk);
  check_repair(ALL_MEMS, 1'b0, "chip repair run");
  clear_irq();
  expect_flags(repaired, 2, 1'b1, 1'b0, "chip repair run, spare row");
  if (!ra_unrepairable[unrepairable] || ra_repaired[unrepairable]) begin
    fail($sformatf("chip repair run: mem %0d predicted repaired %b unrepairable %b, the case needs 0 1",
                   unrepairable, ra_repaired[unrepairable], ra_unrepairable[unrepairable]));
  end
  chip_read_cycles(cycles);
  $display("chip repair run: %0d cycles", cycles);
  monitor_repeats = 1'b0;
  tb_repair_mode  = 1'b0;
endtask

// The image at power-up: spares of one spad, buf and cache in groups 1, 3 and 6
task automatic chip_fuse_image(output int images);
  int spad;
  int buffer;
  int cache;
  spad   = chip_mem(1, TYPE_SPAD, 0);
  buffer = chip_mem(3, TYPE_BUF, 0);
  cache  = chip_mem(6, TYPE_CACHE, 0);
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  if (cmb_fuse_plan(spad, 0, MODEL_FUSE_LOAD, 12) != 0 || cmb_fuse_plan(spad, 2, MODEL_FUSE_LOAD, 5) != 0 ||
      cmb_fuse_plan(buffer, 1, MODEL_FUSE_LOAD, 40) != 0 ||
      cmb_fuse_plan(cache, 3, MODEL_FUSE_LOAD, 100) != 0 ||
      cmb_fuse_plan(cache, 4, MODEL_FUSE_LOAD, 9) != 0) begin
    fail("chip: the model refused a spare of the power-up image");
  end
  void'(cmb_fuse_encode(0));
  efuse_from_model();
  images = cmb_fuse_load();
endtask

task automatic test_chip(input int seed);
  int     prog_sel;
  int     budget;
  int     images;
  longint start;

  if (chip_mem(7, TYPE_CACHE) < 0 || chip_mem(0, TYPE_SPAD) < 0) begin
    fail("the chip test needs the chip table");
    return;
  end
  if (!$value$plusargs("PROG=%d", prog_sel)) prog_sel = 2;
  if (!$value$plusargs("BUDGET=%d", budget)) budget = 400;

  // Power-up with the image in the array
  model_setup(prog_sel);
  chip_fuse_image(images);
  power_up();
  chip_load_check(images, "power-up");
  insert_monitors_from_fuses();

  chip_log_run(prog_sel, budget, seed);
  chip_repair_run(prog_sel, budget);

  // Burn what the repair run found, then power up again
  start = cycle;
  insert_burn(MODEL_BURN_GOOD, "chip burn");
  $display("FIGURE chip burn: %0d cycles from BURN to FUSE_BUSY low, register accesses included, %0d pulses",
           cycle - start, efuse.pulses);
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  wait_repair_ready();
  images = cmb_fuse_load();
  chip_load_check(images, "after the burn");
  insert_monitors_from_fuses();
  expect_fused_as(ra_repair, "chip reload");
endtask
