// Test insertions: repairs found in repair mode, burned, loaded at the next power-up and merged with new ones

// Monitors start each insertion from the fused spares, as the repair registers do after a load
bit [67:0] insert_fused [NUM_MEMS];
event      insert_fused_event;

for (genvar m = 0; m < NUM_MEMS; m++) begin : g_insert_fused
  always @(insert_fused_event) g_mem[m].monitor.repair = insert_fused[m];
end

// A spare in the model's fuse form: address | enable << 16 | retired << 17
function automatic int spare_of_repair(input bit [67:0] value, input int mem, input int spare);
  repair_t repair;
  int      rows;
  repair = repair_t'(value);
  rows   = int'(MEM_TYPES[type_of(mem)].spare_rows);
  if (spare < rows) begin
    return int'(repair.rows[spare].row) | int'(repair.rows[spare].enable) << 16 |
           int'(repair.rows[spare].retired) << 17;
  end
  return int'(repair.cols[spare - rows].io) | int'(repair.cols[spare - rows].enable) << 16 |
         int'(repair.cols[spare - rows].retired) << 17;
endfunction

function automatic bit [67:0] repair_of_fused(input int mem);
  repair_t repair;
  int      rows;
  int      value;
  repair = '0;
  rows   = int'(MEM_TYPES[type_of(mem)].spare_rows);
  for (int s = 0; s < spare_count(mem); s++) begin
    value = cmb_fuse_spare(mem, s);
    if (s < rows) begin
      repair.rows[s].row     = ROW_W'(value);
      repair.rows[s].enable  = value[16];
      repair.rows[s].retired = value[17];
    end else begin
      repair.cols[s - rows].io      = IO_W'(value);
      repair.cols[s - rows].enable  = value[16];
      repair.cols[s - rows].retired = value[17];
    end
  end
  return 68'(repair);
endfunction

// Equal state per spare, and equal address where the spare is live
function automatic bit same_spare(input int a, input int b);
  if (a[17:16] != b[17:16]) return 1'b0;
  return !(a[16] && !a[17]) || a[15:0] == b[15:0];
endfunction

task automatic insert_monitors_from_fuses();
  for (int m = 0; m < NUM_MEMS; m++) insert_fused[m] = spare_count(m) > 0 ? repair_of_fused(m) : '0;
  ->insert_fused_event;
  #0;
endtask

task automatic insert_power_up(input string what);
  fuse_reset_and_load(what);
  insert_monitors_from_fuses();
endtask

// The repair registers a burn must keep, from the model's analysis of the reads at the pins
function automatic void insert_present();
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) void'(cmb_fuse_set_present(m, s, spare_of_repair(ra_repair[m], m, s)));
  end
endfunction

// BURN of the present registers: the array against the model, written after the
// words that the last load found, and the new image alone holding the delta
// that the specification's action rule gives
task automatic insert_burn(input int expected, input string what);
  int          result;
  int          fused [NUM_MEMS][FUSE_MAX_SPARES];
  logic [31:0] earlier [256];
  int          next_word;
  int          at;
  int          length;
  int          words;
  int          saved [256];

  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) fused[m][s] = cmb_fuse_spare(m, s);
  end
  for (int w = 0; w < 256; w++) earlier[w] = efuse.words[w];
  next_word = cmb_fuse_next_word();

  insert_present();
  result = cmb_fuse_burn();
  if (result != expected) fail($sformatf("%s: the model's burn gives %0d, the case needs %0d", what, result, expected));
  fuse_burn(result, what);
  for (int w = 0; w < next_word; w++) begin
    if (efuse.words[w] !== earlier[w]) fail($sformatf("%s: word %0d below the next free word %0d changed", what, w, next_word));
  end
  if (result != MODEL_BURN_GOOD) return;

  at = cmb_fuse_burn_word();
  if (at != next_word) fail($sformatf("%s: image written at word %0d, the load found %0d free", what, at, next_word));
  length = int'(efuse.words[at + 1][15:0]);
  words  = (length + 31) / 32 + 3;

  // Decode the new image alone, moved to word 0, then put the model's array back
  for (int w = 0; w < 256; w++) saved[w] = cmb_fuse_get_word(w);
  cmb_fuse_clear();
  for (int w = 0; w < words; w++) cmb_fuse_set_word(w, int'(efuse.words[at + w]));
  if (cmb_fuse_load() != 1) fail($sformatf("%s: the new image alone does not decode", what));
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) begin
      int present;
      int delta;
      present = spare_of_repair(ra_repair[m], m, s);
      if (present[17] && !fused[m][s][17]) delta = 1 << 17;
      else if (present[16] && !present[17] && !(fused[m][s][16] && !fused[m][s][17] &&
               fused[m][s][15:0] == present[15:0])) delta = (1 << 16) | (present & 16'hFFFF);
      else delta = 0;
      if (!same_spare(cmb_fuse_spare(m, s), delta)) begin
        fail($sformatf("%s: mem %0d spare %0d is %h in the new image, expected %h from fused %h and present %h",
                       what, m, s, cmb_fuse_spare(m, s), delta, fused[m][s], present));
      end
    end
  end
  cmb_fuse_clear();
  for (int w = 0; w < 256; w++) cmb_fuse_set_word(w, saved[w]);
  void'(cmb_fuse_load());
endtask

// After a load, the registers hold what the last repair run left
function automatic void expect_fused_as(input bit [67:0] value [NUM_MEMS], input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int s = 0; s < spare_count(m); s++) begin
      if (!same_spare(cmb_fuse_spare(m, s), spare_of_repair(value[m], m, s))) begin
        fail($sformatf("%s: mem %0d spare %0d fused %h, the repair run left %h", what, m, s, cmb_fuse_spare(m, s),
                       spare_of_repair(value[m], m, s)));
      end
    end
  end
endfunction

function automatic int live_spares(input bit [67:0] value, input int mem);
  int count;
  count = 0;
  for (int s = 0; s < spare_count(mem); s++) count += (spare_of_repair(value, mem, s) >> 16) == 1;
  return count;
endfunction

// Repair run with every memory enabled, finished with its flags checked
task automatic insert_run(input string what);
  repair_case_run(ALL_MEMS, 3, what);
  monitor_repeats = 1'b0;
endtask

// Every memory passes its first pass without a fail, so the registers keep the fused spares
task automatic insert_clean(input string what);
  insert_run(what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    expect_flags(m, 1, 1'b0, 1'b0, what);
    if (seen_fail[m]) fail($sformatf("%s: mem %0d failed at the pins", what, m));
    if (ra_repair[m] != insert_fused[m]) begin
      fail($sformatf("%s: mem %0d repair %h, fused %h", what, m, ra_repair[m], insert_fused[m]));
    end
  end
endtask

task automatic insert_start(input int seed);
  power_up();
  apb.idle_max = seed % 3;
  cmb_fuse_clear();
  efuse.clear();
  efuse.pulse_required = FUSE_PULSE_CYCLES;
  model_setup(2);
  clear_spare_faults();
  insert_power_up("empty array");
endtask

// First insertion: three stuck cells in one word of row 3, which only a spare row covers
task automatic insert_first(input string what);
  for (int m = 0; m < NUM_MEMS; m++) if (spare_count(m) > 0) stuck_word(m, 3, 1, 0);
  insert_run({what, ", first insertion"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) > 0) expect_flags(m, 2, 1'b1, 1'b0, {what, ", first insertion"});
  end
  insert_burn(MODEL_BURN_GOOD, {what, ", first burn"});
  insert_burn(MODEL_BURN_NOTHING, {what, ", burn again"});
  insert_power_up({what, ", second power-up"});
  expect_fused_as(ra_repair, {what, ", second power-up"});
endtask

// (a) Second insertion with new fails beside the fused spare row: a new row where
// one is left, and one stuck cell that needs a spare column
task automatic test_fuse_insert_merge(input int seed);
  bit [67:0] first [NUM_MEMS];
  bit [67:0] merged [NUM_MEMS];

  insert_start(seed);
  insert_first("merge");
  first = ra_repair;

  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) == 0) continue;
    if (MEM_TYPES[type_of(m)].spare_rows > 1) stuck_word(m, 9, 0, 2);
    stuck_io(m, int'(MEM_TYPES[type_of(m)].width) - 1, 12, 1);
  end
  insert_run("merge, second insertion");
  merged = ra_repair;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) == 0) continue;
    expect_flags(m, 2, 1'b1, 1'b0, "merge, second insertion");
    for (int s = 0; s < spare_count(m); s++) begin
      int old_value;
      int new_value;
      old_value = spare_of_repair(first[m], m, s);
      new_value = spare_of_repair(merged[m], m, s);
      if (old_value[16] && new_value != old_value) begin
        fail($sformatf("merge: mem %0d fused spare %0d changed from %h to %h", m, s, old_value, new_value));
      end
    end
    if (live_spares(merged[m], m) != live_spares(first[m], m) + (MEM_TYPES[type_of(m)].spare_rows > 1 ? 2 : 1)) begin
      fail($sformatf("merge: mem %0d has %0d live spares after the second insertion, %0d before", m,
                     live_spares(merged[m], m), live_spares(first[m], m)));
    end
  end
  insert_burn(MODEL_BURN_GOOD, "merge, second burn");

  insert_power_up("merge, third power-up");
  if (cmb_fuse_load() != 2) fail("merge: the model does not load two images");
  expect_fused_as(merged, "merge, third power-up");
  insert_clean("merge, clean re-test");
  insert_burn(MODEL_BURN_NOTHING, "merge, nothing left to burn");
  tb_repair_mode = 1'b0;
endtask

// (b) The fused spare row goes bad in three IOs, more than the spare columns
// can take, so the analysis retires it and gives row 3 another spare row. tc,
// with one spare row, gets one bad cell there, which a spare column covers.
task automatic test_fuse_insert_retire(input int seed);
  bit [67:0] first [NUM_MEMS];
  bit [67:0] second [NUM_MEMS];
  int        bad [NUM_MEMS];

  insert_start(seed);
  insert_first("retire");
  first = ra_repair;

  for (int m = 0; m < NUM_MEMS; m++) begin
    bad[m] = -1;
    if (spare_count(m) == 0) continue;
    for (int s = 0; s < int'(MEM_TYPES[type_of(m)].spare_rows); s++) begin
      int value;
      value = spare_of_repair(first[m], m, s);
      if (value[16]) bad[m] = s;
    end
    if (bad[m] < 0) begin
      fail($sformatf("retire: mem %0d has no fused spare row", m));
      continue;
    end
    if (MEM_TYPES[type_of(m)].spare_rows > 1) begin
      for (int io = 4; io < 7; io++) bad_spare_row(m, bad[m], 0, io, 1'b1);
    end else begin
      bad_spare_row(m, bad[m], 0, 5, 1'b1);
    end
  end
  insert_run("retire, second insertion");
  second = ra_repair;
  for (int m = 0; m < NUM_MEMS; m++) begin
    int retired;
    if (spare_count(m) == 0 || bad[m] < 0) continue;
    expect_flags(m, 2, 1'b1, 1'b0, "retire, second insertion");
    retired = spare_of_repair(second[m], m, bad[m]);
    if ((MEM_TYPES[type_of(m)].spare_rows > 1) != retired[17]) begin
      fail($sformatf("retire: mem %0d spare row %0d is %h after the second insertion", m, bad[m], retired));
    end
  end
  insert_burn(MODEL_BURN_GOOD, "retire, second burn");

  insert_power_up("retire, third power-up");
  expect_fused_as(second, "retire, third power-up");
  for (int m = 0; m < NUM_MEMS; m++) begin
    int value;
    if (bad[m] < 0 || MEM_TYPES[type_of(m)].spare_rows < 2) continue;
    value = cmb_fuse_spare(m, bad[m]);
    if (value != 1 << 17) fail($sformatf("retire: mem %0d spare row %0d loads as %h, not retired", m, bad[m], value));
    if (mem_rep_row_en[m][bad[m]] !== 1'b0) fail($sformatf("retire: mem %0d retired spare row %0d on at the port", m,
                                                          bad[m]));
  end
  insert_clean("retire, clean re-test");

  // A later row fail finds no free spare row, since the retired one stays spent,
  // and more failing IOs than spare columns. It lies in row 0, the address that
  // the retired spare loads with.
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (bad[m] >= 0 && MEM_TYPES[type_of(m)].spare_rows > 1) stuck_word(m, 0, 0, 0);
  end
  insert_run("retire, third insertion");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (bad[m] < 0 || MEM_TYPES[type_of(m)].spare_rows < 2) continue;
    expect_flags(m, 1, 1'b0, 1'b1, "retire, third insertion");
    if (ra_repair[m] != insert_fused[m]) fail($sformatf("retire, third insertion: mem %0d repair %h, fused %h", m,
                                                        ra_repair[m], insert_fused[m]));
  end
  insert_burn(MODEL_BURN_NOTHING, "retire, nothing to burn after the third insertion");
  clear_spare_faults();
  tb_repair_mode = 1'b0;
endtask

// (c) Couplings in the second insertion whose aggressor lies in the replaced
// row 3, or whose victim does. The main array cells there are no longer
// accessed, so nothing fires: the insertion is clean and leaves nothing to burn.
task automatic coupling_faults(input int mem);
  int kind;
  kind = int'(type_of(mem));
  void'(cmb_model_add_fault(mem, FAULT_IDEM_CPL, cmb_model_address(kind, 6, 0), 1,
                            cmb_model_address(kind, 3, 0), 5, 2, 1));
  void'(cmb_model_add_fault(mem, FAULT_DISTURB_CPL, cmb_model_address(kind, 7, 1), 3,
                            cmb_model_address(kind, 3, 1), 6, 1, 1));
  void'(cmb_model_add_fault(mem, FAULT_IDEM_CPL, cmb_model_address(kind, 3, 0), 7,
                            cmb_model_address(kind, 8, 0), 4, 2, 0));
endtask

task automatic test_fuse_insert_coupling(input int seed);
  // The couplings alone fail March C- on every repairable memory
  power_up();
  model_setup(2);
  for (int m = 0; m < NUM_MEMS; m++) if (spare_count(m) > 0) coupling_faults(m);
  cmb_model_predict();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) > 0 && cmb_model_fail(m) == 0) fail($sformatf("coupling: mem %0d passes with the couplings", m));
  end

  insert_start(seed);
  insert_first("coupling");
  for (int m = 0; m < NUM_MEMS; m++) if (spare_count(m) > 0) coupling_faults(m);
  insert_clean("coupling, second insertion");
  insert_burn(MODEL_BURN_NOTHING, "coupling, nothing to burn");

  // A soft repair that is not burned is gone after the next power-up
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) > 0) stuck_io(m, int'(MEM_TYPES[type_of(m)].width) - 1, 12, 1);
  end
  insert_run("coupling, third insertion");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (spare_count(m) == 0) continue;
    expect_flags(m, 2, 1'b1, 1'b0, "coupling, third insertion");
    if (live_spares(ra_repair[m], m) != live_spares(insert_fused[m], m) + 1) begin
      fail($sformatf("coupling, third insertion: mem %0d repair %h, fused %h", m, ra_repair[m], insert_fused[m]));
    end
  end
  insert_power_up("coupling, power-up without a burn");
  insert_burn(MODEL_BURN_NOTHING, "coupling, soft repair lost");
  tb_repair_mode = 1'b0;
endtask

// (b) for spare columns: four failing rows on IO 5 take a spare column in the
// first insertion. In the second, that column goes bad in four other rows
// where a second spare column is left, so the analysis retires the bad one and
// moves IO 5 there. With one spare column it goes bad in one row, which a
// spare row can take.
task automatic test_fuse_insert_retire_column(input int seed);
  bit [67:0] first [NUM_MEMS];
  bit [67:0] second [NUM_MEMS];
  int        bad [NUM_MEMS];
  int        rows;

  insert_start(seed);
  for (int m = 0; m < NUM_MEMS; m++) if (spare_count(m) > 0) stuck_io(m, 5, 2, 4);
  insert_run("retire column, first insertion");
  first = ra_repair;
  for (int m = 0; m < NUM_MEMS; m++) begin
    bad[m] = -1;
    if (spare_count(m) == 0) continue;
    expect_flags(m, 2, 1'b1, 1'b0, "retire column, first insertion");
    rows = int'(MEM_TYPES[type_of(m)].spare_rows);
    for (int s = rows; s < spare_count(m); s++) begin
      int value;
      value = spare_of_repair(first[m], m, s);
      if (value[16] && value[15:0] == 5) bad[m] = s - rows;
    end
    if (bad[m] < 0) fail($sformatf("retire column: mem %0d has no spare column on IO 5", m));
  end
  insert_burn(MODEL_BURN_GOOD, "retire column, first burn");
  insert_power_up("retire column, second power-up");
  expect_fused_as(first, "retire column, second power-up");

  for (int m = 0; m < NUM_MEMS; m++) begin
    if (bad[m] < 0) continue;
    for (int r = 6; r < (MEM_TYPES[type_of(m)].spare_cols > 1 ? 10 : 7); r++) bad_spare_col(m, bad[m], r, 0, 1'b1);
  end
  insert_run("retire column, second insertion");
  second = ra_repair;
  for (int m = 0; m < NUM_MEMS; m++) begin
    int value;
    if (bad[m] < 0) continue;
    expect_flags(m, 2, 1'b1, 1'b0, "retire column, second insertion");
    rows  = int'(MEM_TYPES[type_of(m)].spare_rows);
    value = spare_of_repair(second[m], m, rows + bad[m]);
    if (MEM_TYPES[type_of(m)].spare_cols > 1 && !value[17]) begin
      fail($sformatf("retire column: mem %0d spare column %0d is %h after the second insertion", m, bad[m], value));
    end
  end
  insert_burn(MODEL_BURN_GOOD, "retire column, second burn");

  insert_power_up("retire column, third power-up");
  expect_fused_as(second, "retire column, third power-up");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (bad[m] < 0 || MEM_TYPES[type_of(m)].spare_cols < 2) continue;
    if (mem_rep_col_en[m][bad[m]] !== 1'b0) fail($sformatf("retire column: mem %0d retired spare column %0d on at the port",
                                                          m, bad[m]));
  end
  insert_clean("retire column, clean re-test");
  clear_spare_faults();
  tb_repair_mode = 1'b0;
endtask
