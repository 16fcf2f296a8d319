// Repair mode: faulty memories and spares, soft repair, re-tests, limits, commands and resets.
// Every outcome is predicted by the monitors, which run the model's analysis on the reads
// seen at the macro pins and apply the repair-pass rules.

// Three cells of one word stuck at 1, so that a read of 0 fails in three bits and forces a spare row
task automatic stuck_word(input int mem, input int row, input int column, input int first_bit);
  int addr;
  addr = cmb_model_address(int'(type_of(mem)), row, column);
  for (int b = 0; b < 3; b++) void'(cmb_model_add_fault(mem, FAULT_STUCK_AT, addr, first_bit + b, 0, 0, 1, 0));
endtask

// One stuck-at cell per row over several rows on one IO, which a spare column covers best
task automatic stuck_io(input int mem, input int io, input int first_row, input int rows);
  for (int r = 0; r < rows; r++) begin
    void'(cmb_model_add_fault(mem, FAULT_STUCK_AT, cmb_model_address(int'(type_of(mem)), first_row + r, 0), io,
                              0, 0, r % 2, 0));
  end
endtask

task automatic bad_spare_row(input int mem, input int spare, input int column, input int io, input bit value);
  spare_request = '{mem: mem, column_spare: 1'b0, spare: spare, position: 0, column: column, io: io, value: value};
  ->spare_event;
  #0;
endtask

task automatic bad_spare_col(input int mem, input int spare, input int position, input int column,
                             input bit value);
  spare_request = '{mem: mem, column_spare: 1'b1, spare: spare, position: position, column: column, io: 0,
                    value: value};
  ->spare_event;
  #0;
endtask

task automatic clear_spare_faults();
  spare_request = '{mem: -1, column_spare: 1'b0, spare: 0, position: 0, column: 0, io: 0, value: 1'b0};
  ->spare_event;
  #0;
endtask

function automatic logic [31:0] repair_word(input bit [67:0] value, input int word);
  repair_t repair;
  repair = repair_t'(value);
  case (word)
    0: return {4'b0, repair.rows[1].retired, repair.rows[1].enable, repair.rows[1].row,
               4'b0, repair.rows[0].retired, repair.rows[0].enable, repair.rows[0].row};
    1: return {4'b0, repair.rows[3].retired, repair.rows[3].enable, repair.rows[3].row,
               4'b0, repair.rows[2].retired, repair.rows[2].enable, repair.rows[2].row};
    default: return {6'b0, repair.cols[1].retired, repair.cols[1].enable, repair.cols[1].io,
                     6'b0, repair.cols[0].retired, repair.cols[0].enable, repair.cols[0].io};
  endcase
endfunction

// Result window of every memory against the monitors' prediction
task automatic check_repair(input logic [NUM_MEMS-1:0] enables, input bit aborted, input string what);
  logic [31:0] status;
  logic [31:0] result;
  logic [31:0] word;
  bit          any_unrepaired;
  logic [31:0] group_fail;

  any_unrepaired = 1'b0;
  group_fail     = '0;
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b0 || status[ST_DONE] !== 1'b1 || status[ST_ABORTED] !== aborted) begin
    fail($sformatf("%s: STATUS %h, expected DONE and ABORTED %b", what, status, aborted));
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    bit unrepaired;
    reg_write(REG_RESULT_SEL, 32'(m));
    reg_read(REG_RESULT_STATUS, result);
    if (!enables[m]) begin
      if (result[7:0] !== '0) fail($sformatf("%s: mem %0d not enabled, RESULT_STATUS %h", what, m, result));
    end else begin
      if (result[0] !== 1'b1 || result[1] !== seen_fail[m] || result[2] !== ra_repaired[m] ||
          result[3] !== ra_unrepairable[m] || int'(result[7:4]) != ra_passes[m]) begin
        fail($sformatf("%s: mem %0d RESULT_STATUS %h, expected FAIL %b REPAIRED %b UNREPAIRABLE %b PASSES %0d",
                       what, m, result, seen_fail[m], ra_repaired[m], ra_unrepairable[m], ra_passes[m]));
      end
    end
    for (int w = 0; w < 3; w++) begin
      reg_read(REG_RESULT_SEL + 12'(8 + 4 * w), word);
      if (word !== repair_word(ra_repair[m], w)) begin
        fail($sformatf("%s: mem %0d repair word %0d is %h, model %h", what, m, w, word,
                       repair_word(ra_repair[m], w)));
      end
    end
    unrepaired = enables[m] && seen_fail[m] && !ra_repaired[m];
    if (unrepaired) begin
      any_unrepaired = 1'b1;
      group_fail[m / NUM_COLLARS] = 1'b1;
    end
  end
  if (!aborted && (status[ST_PASS] !== !any_unrepaired || status[ST_FAIL] !== any_unrepaired)) begin
    fail($sformatf("%s: STATUS %h, expected PASS %b", what, status, !any_unrepaired));
  end
  if (!aborted) reg_expect(REG_GROUP_FAIL, group_fail, '1, {what, ": GROUP_FAIL"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) begin
      $display("%s: mem %0d %0d passes, fail %b repaired %b unrepairable %b, repair %h", what, m,
               ra_passes[m], seen_fail[m], ra_repaired[m], ra_unrepairable[m], ra_repair[m]);
    end
  end
endtask

// Starts a repair run; the faults are already in the model
task automatic repair_start(input logic [NUM_MEMS-1:0] enables, input int max_passes);
  predict_and_arm(enables, 1'b1);
  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = max_passes;
  host_setup(2, enables);
  reg_write(REG_MODE, 32'h0000_0010 | (32'(max_passes & 15) << 8));
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
endtask

task automatic repair_finish(input logic [NUM_MEMS-1:0] enables, input bit aborted, input string what);
  logic [31:0] status;
  wait_done(4 * 4 * model_total_ops(enables) + 20000, status);
  repeat (20) @(posedge clk);
  check_repair(enables, aborted, what);
  clear_irq();
endtask

task automatic repair_case_run(input logic [NUM_MEMS-1:0] enables, input int max_passes, input string what);
  repair_start(enables, max_passes);
  repair_finish(enables, 1'b0, what);
endtask

function automatic void expect_flags(input int mem, input int passes, input bit repaired, input bit unrepairable,
                                     input string what);
  if (ra_passes[mem] != passes || ra_repaired[mem] !== repaired || ra_unrepairable[mem] !== unrepairable) begin
    fail($sformatf("%s: mem %0d predicted %0d passes repaired %b unrepairable %b, the case needs %0d %b %b", what,
                   mem, ra_passes[mem], ra_repaired[mem], ra_unrepairable[mem], passes, repaired, unrepairable));
  end
endfunction

// Random stuck-at faults on every memory, a few spare cells bad, then a clean re-test
task automatic test_repair_random(input int seed);
  power_up();
  for (int round = 0; round < 3; round++) begin
    model_setup(2);
    clear_spare_faults();
    for (int m = 0; m < NUM_MEMS; m++) begin
      int count;
      count = (seed + round + m) % 4;
      cmb_model_random_faults(m, FAULT_STUCK_AT, count, seed * 97 + round * 13 + m);
      if ((seed + round + m) % 3 == 0) stuck_word(m, (seed + m) % 4, 0, 0);
    end
    bad_spare_row(seed % NUM_MEMS, 0, 0, 1, 1'b1);
    bad_spare_col(round % NUM_MEMS, 0, 2, 1, 1'b0);
    repair_case_run(ALL_MEMS, 3, $sformatf("repair round %0d", round));

    // Same faults again from the soft repairs: repaired memories pass at once
    repair_case_run(ALL_MEMS, 3, $sformatf("re-test round %0d", round));
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (ra_passes[m] == 1 && seen_fail[m] && !ra_unrepairable[m]) begin
        fail($sformatf("re-test round %0d: mem %0d failed its single pass without a verdict", round, m));
      end
    end
    power_up();
  end
endtask

// ta (mem 0 of tb_one): directed repair cases worked from the analysis chapter
task automatic test_repair_cases(input int seed);
  int          ta;
  int          limit;
  logic [31:0] status;
  bit [67:0]   kept;

  ta = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == TYPE_TA) ta = m;
  apb.idle_max = seed % 3;

  // Faulty spare row: rows 3 and 9 take both spare rows, spare row 1 is bad at IO 9 in
  // every column select, so the re-test fails there and a spare column on IO 9 repairs it
  power_up();
  model_setup(2);
  clear_spare_faults();
  stuck_word(ta, 3, 1, 4);
  stuck_word(ta, 9, 2, 10);
  for (int c = 0; c < MEM_TYPES[TYPE_TA].mux; c++) bad_spare_row(ta, 1, c, 9, 1'b1);
  repair_case_run(NUM_MEMS'(1) << ta, 3, "faulty spare row");
  expect_flags(ta, 3, 1'b1, 1'b0, "faulty spare row");
  if ((repair_word(ra_repair[ta], 0) !== 32'h0409_0403 && repair_word(ra_repair[ta], 0) !== 32'h0403_0409) ||
      repair_word(ra_repair[ta], 2) !== 32'h0000_0109) begin
    fail($sformatf("faulty spare row: repair %h, expected rows 3 and 9 and column IO 9", ra_repair[ta]));
  end

  // MAX_PASSES 2 stops the same case after its first re-test, and 0 acts as 1
  repair_case_run(NUM_MEMS'(1) << ta, 2, "second start, max passes 2");
  power_up();
  repair_case_run(NUM_MEMS'(1) << ta, 2, "max passes 2");
  expect_flags(ta, 2, 1'b0, 1'b1, "max passes 2");
  power_up();
  repair_case_run(NUM_MEMS'(1) << ta, 0, "max passes 0");
  expect_flags(ta, 1, 1'b0, 1'b1, "max passes 0");

  // Must-repair row and a column over three rows
  power_up();
  model_setup(2);
  clear_spare_faults();
  stuck_word(ta, 5, 0, 0);
  stuck_io(ta, 12, 8, 3);
  repair_case_run(NUM_MEMS'(1) << ta, 3, "must-repair");
  expect_flags(ta, 2, 1'b1, 1'b0, "must-repair");

  // Three forced rows exhaust the two spare rows
  power_up();
  model_setup(2);
  clear_spare_faults();
  for (int k = 0; k < 3; k++) stuck_word(ta, 2 + 4 * k, k % 4, 3 * k);
  repair_case_run(NUM_MEMS'(1) << ta, 3, "spares exhausted");
  expect_flags(ta, 1, 1'b0, 1'b1, "spares exhausted");

  // ABORT in the re-test: the pass is dropped, the first soft repair stays
  power_up();
  model_setup(2);
  clear_spare_faults();
  stuck_word(ta, 3, 1, 4);
  stuck_word(ta, 9, 2, 10);
  for (int c = 0; c < MEM_TYPES[TYPE_TA].mux; c++) bad_spare_row(ta, 1, c, 9, 1'b1);
  repair_start(NUM_MEMS'(1) << ta, 3);
  limit = 0;
  while (!(ra_passes[ta] == 2 && ra_pass_open[ta] && op_seen[ta] > 20) && limit < 200000) begin
    @(posedge clk);
    limit++;
  end
  if (limit >= 200000) fail("abort in re-test: no re-test to interrupt");
  kept = ra_repair[ta];
  reg_write(REG_CTRL, CMD_ABORT);
  repair_finish(NUM_MEMS'(1) << ta, 1'b1, "abort in re-test");
  expect_flags(ta, 2, 1'b0, 1'b0, "abort in re-test");
  if (ra_repair[ta] !== kept || kept == '0) fail("abort in re-test: soft repair of pass 1 not kept");

  // TRST in the re-test changes nothing
  power_up();
  repair_start(NUM_MEMS'(1) << ta, 3);
  limit = 0;
  while (!(ra_passes[ta] == 2 && ra_pass_open[ta] && op_seen[ta] > 20) && limit < 200000) begin
    @(posedge clk);
    limit++;
  end
  if (limit >= 200000) fail("trst in re-test: no re-test to interrupt");
  jtag.pulse_trst(40.0);
  repair_finish(NUM_MEMS'(1) << ta, 1'b0, "trst in re-test");
  expect_flags(ta, 3, 1'b1, 1'b0, "trst in re-test");
  jtag.reset_tap();
  jtag.select_regacc();

  // System reset in the re-test clears the repair register; the run then starts over.
  // Power up first, or the soft repairs left by the TRST case make the first pass clean.
  power_up();
  repair_start(NUM_MEMS'(1) << ta, 3);
  limit = 0;
  while (!(ra_passes[ta] == 2 && ra_pass_open[ta] && op_seen[ta] > 20) && limit < 200000) begin
    @(posedge clk);
    limit++;
  end
  if (limit >= 200000) fail("system reset in re-test: no re-test to interrupt");

  // Reset between edges, so that rst_n does not fall in the time step of the edge above
  @(negedge clk);
  power_up();
  repeat (4) @(posedge clk);
  if (mem_rep_row_en[ta] !== '0 || mem_rep_col_en[ta] !== '0) fail("system reset: spares still enabled");
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b0) fail($sformatf("system reset: STATUS %h", status));
  repair_case_run(NUM_MEMS'(1) << ta, 3, "after system reset");
  expect_flags(ta, 3, 1'b1, 1'b0, "after system reset");
  tb_repair_mode = 1'b0;
endtask

// Per-memory re-tests: on tb_mix the buf needs one soft repair and its re-test must run beside
// the fifo's single pass, which is longer than one buf pass but shorter than two
task automatic test_repair_schedule(input int seed);
  logic [31:0] word;
  longint      cycles;
  longint      bound;
  int          target;

  target = -1;
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == TYPE_BUF) target = m;
  if (target < 0) begin
    fail("repair schedule: no buf in this build");
    return;
  end
  power_up();
  model_setup(2);
  clear_spare_faults();
  stuck_word(target, 100 + seed % 50, 1, 40);
  repair_case_run(ALL_MEMS, 3, "repair schedule");
  expect_flags(target, 2, 1'b1, 1'b0, "repair schedule");
  reg_read(REG_CYCLES_LO, word);
  cycles = longint'(word);

  // With budget for everything the bound is the longest memory, counted with its passes
  bound = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    longint span;
    span = longint'(cmb_model_op_count(m)) * ra_passes[m];
    if (span > bound) bound = span;
  end
  $display("FIGURE repair-schedule: %0d cycles, bound %0d, ratio %0.3f, target 1.15", cycles, bound,
           real'(cycles) / real'(bound));
  if (real'(cycles) > 1.15 * real'(bound)) fail("repair schedule: more than 15% over the bound");
  tb_repair_mode = 1'b0;
endtask
