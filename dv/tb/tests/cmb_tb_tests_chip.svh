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

// Records of a repair run, pass by pass. The first failing pass must give the
// model's records under its session. A later pass re-reads the same addresses
// with spares in place, so its records must be a subsequence of the model's.
task automatic chip_repair_log_compare(input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  int                count;
  int                session;
  int                pass_session;
  int                pass;
  int                next;
  int                total;
  int                prints;

  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    count  = cmb_model_log_count(m);
    prints = 0;
    total += count;
    if (diag_seen[m].size() != fail_reads[m]) begin
      fail($sformatf("%s: mem %0d exported %0d records for %0d failing reads at the pins", what, m,
                     diag_seen[m].size(), fail_reads[m]));
    end
    if (diag_seen[m].size() == 0) begin
      if (count != 0) fail($sformatf("%s: mem %0d exported no record, model %0d", what, m, count));
      continue;
    end
    read_result(m, result, col_fail);
    pass_session = -1;
    pass = 0;
    next = 0;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      if (!cmb_model_log_well_formed(diag_seen[m][r]) && prints < 5) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r, diag_seen[m][r]));
        prints++;
      end
      session = int'(diag_seen[m][r][9:0]);
      if (session != pass_session) begin
        if (session < pass_session) fail($sformatf("%s: mem %0d record %0d has session %0d after %0d", what, m,
                                                     r, session, pass_session));
        if (pass == 1 && next != count) fail($sformatf("%s: mem %0d first pass gave %0d records, model %0d", what,
                                                         m, next, count));
        pass_session = session;
        pass++;
        next = 0;
        cmb_model_set_session(m, session);
      end
      if (pass == 1) begin
        if (next < count) void'(cmb_model_get_log(m, next, expected));
        if ((next >= count || diag_seen[m][r] !== expected) && prints < 5) begin
          fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r, record_text(diag_seen[m][r]),
                         next < count ? record_text(expected) : "none"));
          prints++;
        end
        next++;
      end else begin
        while (next < count) begin
          void'(cmb_model_get_log(m, next, expected));
          next++;
          if (diag_seen[m][r] === expected) break;
        end
        if (diag_seen[m][r] !== expected && prints < 5) begin
          fail($sformatf("%s: mem %0d record %0d of pass %0d is %s, in no later place of the model's list", what,
                         m, r, pass, record_text(diag_seen[m][r])));
          prints++;
        end
      end
    end
    if (pass == 1 && next != count) fail($sformatf("%s: mem %0d gave %0d records, model %0d", what, m, next,
                                                     count));
    if (pass > ra_passes[m] - int'(ra_repaired[m])) begin
      fail($sformatf("%s: mem %0d logged %0d passes of %0d, repaired %b", what, m, pass, ra_passes[m],
                     ra_repaired[m]));
    end
    if (ra_repaired[m] ? pass_session >= int'(result[25:16]) : pass_session != int'(result[25:16])) begin
      fail($sformatf("%s: mem %0d last logged session %0d, SESSION %0d, repaired %b", what, m, pass_session,
                     result[25:16], ra_repaired[m]));
    end
    $display("%s: mem %0d %0d records in %0d failing passes, model %0d a pass", what, m, diag_seen[m].size(),
             pass, count);
  end
  $display("%s: %0d records exported, %0d predicted for first passes, %0d log fills", what, diag_records, total,
           diag_fills);
endtask

// Repair passes on the enabled memories; with full_log set the log is drained
// by APB while the run goes on and checked record by record
task automatic chip_repair_run(input int prog_sel, input int budget, input logic [NUM_MEMS-1:0] enables,
                               input bit full_log, input string what);
  logic [31:0] status;
  logic [31:0] sessions;
  longint      cycles;
  longint      limit;

  insert_monitors_from_fuses();
  predict_and_arm(enables, 1'b1);
  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = 3;
  host_setup(prog_sel, enables, budget);

  reg_write(REG_MODE, 32'h0000_0310 | (full_log ? 32'(DIAG_FULL_LOG) : 32'h0));
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  $display("chip: %s starts at cycle %0d", what, cycle);
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * 4 * model_total_ops(enables) + 20000;
  if (full_log) begin
    for (int m = 0; m < NUM_MEMS; m++) limit += 3 * 2500 * cmb_model_fail_read_count(m);
    diag_drain(limit, 1'b0, what);
  end else begin
    wait_done(limit, status);
  end
  repeat (20) @(posedge clk);
  check_repair(enables, 1'b0, what);
  if (full_log) chip_repair_log_compare(what);
  clear_irq();
  chip_read_cycles(cycles);
  reg_read(REG_SESSIONS, sessions);
  $display("FIGURE chip %s: %0d cycles, %0d sessions, peak weight %0d", what, cycles, sessions[9:0], budget_peak);
  monitor_repeats = 1'b0;
  tb_repair_mode  = 1'b0;
endtask

// Outcome of the four-group repair case against what the case was built for
task automatic chip_repair_expect(input int repaired, input int unrepairable, input string what);
  expect_flags(repaired, 2, 1'b1, 1'b0, {what, ", spare row"});
  if (!ra_unrepairable[unrepairable] || ra_repaired[unrepairable]) begin
    fail($sformatf("%s: mem %0d predicted repaired %b unrepairable %b, the case needs 0 1", what,
                   unrepairable, ra_repaired[unrepairable], ra_unrepairable[unrepairable]));
  end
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

function automatic bit chip_table_present();
  if (chip_mem(7, TYPE_CACHE) < 0 || chip_mem(0, TYPE_SPAD) < 0) begin
    fail("the chip tests need the chip table");
    return 1'b0;
  end
  return 1'b1;
endfunction

function automatic int chip_prog();
  int prog_sel;
  if (!$value$plusargs("PROG=%d", prog_sel)) prog_sel = 2;
  return prog_sel;
endfunction

function automatic int chip_budget();
  int budget;
  if (!$value$plusargs("BUDGET=%d", budget)) budget = 400;
  return budget;
endfunction

// eFuse strobes, first and last, for the burn's figure
longint chip_strobe_first = -1;
longint chip_strobe_last = -1;

always @(posedge clk) begin
  if (efuse_rd === 1'b1 || efuse_pgm === 1'b1) begin
    if (chip_strobe_first < 0) chip_strobe_first = cycle;
    chip_strobe_last = cycle;
  end
end

task automatic chip_blank_power_up();
  int images;
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  efuse_from_model();
  images = cmb_fuse_load();
  power_up();
  chip_load_check(images, "blank array");
  insert_monitors_from_fuses();
endtask

task automatic chip_image_power_up();
  int images;
  chip_fuse_image(images);
  power_up();
  chip_load_check(images, "power-up");
  insert_monitors_from_fuses();
endtask

// Burn what the repair run left, then reset and load both images
task automatic chip_burn_reload();
  longint start;
  int     images;
  start = cycle;
  chip_strobe_first = -1;
  insert_burn(MODEL_BURN_GOOD, "chip burn");
  $display("FIGURE chip burn: %0d cycles from the first to the last eFuse strobe, %0d cycles from BURN to FUSE_BUSY low with register accesses, %0d pulses",
           chip_strobe_last - chip_strobe_first + 1, cycle - start, efuse.pulses);
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  wait_repair_ready();

  // The cycle check stamps repair_ready at this same edge, after we wake
  @(posedge clk);
  images = cmb_fuse_load();
  if (images != 2) fail($sformatf("chip reload: the model decodes %0d images, the case needs 2", images));
  chip_load_check(images, "after the burn");
  insert_monitors_from_fuses();
  expect_fused_as(ra_repair, "chip reload");
endtask

// Part one: the load of the image, then every memory under the budget with faults in four groups
task automatic test_chip_load(input int seed);
  if (!chip_table_present()) return;
  model_setup(chip_prog());
  chip_image_power_up();
  chip_log_run(chip_prog(), chip_budget(), seed);
  $display("FIGURE chip simulated: %0d clock cycles", cycle);
endtask

// Part two: repair passes over every memory under the budget, faults in four groups, the full log drained
task automatic test_chip_repair(input int seed);
  int repaired;
  int unrepairable;
  if (!chip_table_present()) return;
  model_setup(chip_prog());
  chip_blank_power_up();
  chip_repair_faults(repaired, unrepairable);
  chip_repair_run(chip_prog(), chip_budget(), ALL_MEMS, 1'b1, "chip repair run");
  chip_repair_expect(repaired, unrepairable, "chip repair run");
  $display("FIGURE chip simulated: %0d clock cycles", cycle);
endtask

// Part three: the image at power-up, repairs of three bufs in three groups (one
// beside a fused spare), the burn of a second image and the load of both
task automatic test_chip_burn(input int seed);
  int                  rows;
  int                  merged;
  int                  column;
  logic [NUM_MEMS-1:0] enables;
  if (!chip_table_present()) return;
  model_setup(chip_prog());
  chip_image_power_up();

  rows   = chip_mem(0, TYPE_BUF, 1);
  merged = chip_mem(3, TYPE_BUF, 0);
  column = chip_mem(2, TYPE_BUF, 3);
  stuck_word(rows, 11, 1, 0);
  stuck_word(merged, 100, 3, 8);
  stuck_io(column, 9, 30, 4);
  enables = '0;
  enables[rows]   = 1'b1;
  enables[merged] = 1'b1;
  enables[column] = 1'b1;
  chip_repair_run(chip_prog(), chip_budget(), enables, 1'b0, "chip burn repair run");
  expect_flags(rows, 2, 1'b1, 1'b0, "chip burn repair run, spare row");
  expect_flags(merged, 2, 1'b1, 1'b0, "chip burn repair run, beside the fused spare");
  expect_flags(column, 2, 1'b1, 1'b0, "chip burn repair run, spare column");

  chip_burn_reload();
  $display("FIGURE chip simulated: %0d clock cycles", cycle);
endtask
