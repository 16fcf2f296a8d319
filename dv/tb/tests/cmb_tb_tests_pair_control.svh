// Two-port programs under tight budgets, commands, a full log, reset and refused programs

// Pin view of each memory in test mode: writes, cycles with both ports busy, and launches
int     pair_writes   [NUM_MEMS];
int     pair_reads    [NUM_MEMS];
int     pair_launches [NUM_MEMS];
logic   pair_test_last [NUM_MEMS];
bit     pair_quiet = 1'b0;
bit     pair_moved = 1'b0;

function automatic void pair_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    pair_writes[m]   = 0;
    pair_reads[m]    = 0;
    pair_launches[m] = 0;
  end
  pair_moved = 1'b0;
endfunction

initial pair_clear();

always @(posedge clk) begin
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!rst_n) begin
      pair_test_last[m] = 1'b0;
      continue;
    end
    if (mem_test[m] === 1'b1 && pair_test_last[m] !== 1'b1) pair_launches[m]++;
    pair_test_last[m] = mem_test[m];
    if (mem_test[m] !== 1'b1) continue;
    if (pair_quiet && (mem_rd_en[m] === 1'b1 || mem_wr_en[m] === 1'b1)) pair_moved = 1'b1;
    if (mem_wr_en[m] !== 1'b1) continue;
    pair_writes[m]++;
    if (mem_rd_en[m] !== 1'b1) continue;
    pair_reads[m]++;
    if (!is_two_port(type_of(m))) begin
      fail($sformatf("mem %0d: read beside a write on a single-port type", m));
    end
    if (mem_rd_addr[m] === mem_wr_addr[m]) begin
      fail($sformatf("mem %0d: read and write of address %0d in one cycle", m, mem_wr_addr[m]));
    end
  end
end

// Writes of one element pass with a neighbour at the relation. Every type
// here has depth R x M, so an edge drops exactly one row or one column.
function automatic int pair_neighbours(input int unsigned type_id, input pair_e relation);
  int rows;
  int mux;
  rows = int'(MEM_TYPES[type_id].rows);
  mux  = int'(MEM_TYPES[type_id].mux);
  case (relation)
    PAIR_COL_NEXT, PAIR_COL_PREV: return rows * (mux - 1);
    PAIR_ROW_NEXT, PAIR_ROW_PREV: return (rows - 1) * mux;
    default: return 0;
  endcase
endfunction

// Paired reads of one memory's whole run, from the element table of the
// two-port program or from a user program without loops
function automatic int pair_expected(input int mem, input int prog_sel);
  int unsigned type_id;
  int          total;
  type_id = type_of(mem);
  total   = 0;
  if (!is_two_port(type_id)) return 0;
  if (prog_sel == int'(PROG_TWO_PORT)) begin
    for (int relation = 1; relation <= 4; relation++) begin
      total += 4 * pair_neighbours(type_id, pair_e'(relation));
    end
    return total;
  end
  if (prog_sel != 0) return 0;
  for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
    elem_t elem;
    int    writes;
    bit    masked;
    elem = program_elems[e];
    if (elem.kind == KIND_END) break;
    if (elem.kind != KIND_MARCH) continue;
    writes = 0;
    masked = 1'b0;
    for (int k = 0; k < int'(elem.op_count) && k < MAX_OPS; k++) begin
      masked |= elem.ops[k].mask;
      if (elem.ops[k].write) begin
        writes += elem.ops[k].hammer && elem.hammer_count > 1 ? int'(elem.hammer_count) : 1;
      end
    end
    if (!elem_takes_part(type_id, elem.intra, elem.intra_invert, masked, elem.signature)) continue;
    total += writes * pair_neighbours(type_id, elem.pair);
  end
  return total;
endfunction

function automatic logic [NUM_MEMS-1:0] two_port_set();
  logic [NUM_MEMS-1:0] mems;
  for (int m = 0; m < NUM_MEMS; m++) mems[m] = is_two_port(type_of(m));
  return mems;
endfunction

// Model, faults on the two-port memories when asked, host set-up and START. Set
// fails for a program that fails without faults.
task automatic pair_start(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                          input diag_mode_e mode, input int budget = 16'hFFFF,
                          input int faults = 0, input int seed = 1, input bit fails = 1'b0);
  model_setup(prog_sel);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(budget);
  cmb_model_set_diag_mode(int'(mode));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_two_port(type_of(m))) continue;
    for (int f = 0; f < faults; f++) pair_fault(m, 17 + (seed + f) % 3, 1 + (seed + f + m) % 4);
  end
  predict_and_arm(enables, faults > 0 || fails);
  host_setup(prog_sel, enables, budget);
  set_diag_mode(mode);
  clear_irq();
  diag_forget();
  pair_clear();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
endtask

// Paired reads at the pins against the element table, after a whole run
function automatic void pair_counts(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                                    input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int expected;
    expected = enables[m] ? pair_expected(m, prog_sel) : 0;
    if (pair_reads[m] != expected) begin
      fail($sformatf("%s: mem %0d issued %0d paired reads, expected %0d", what, m, pair_reads[m],
                     expected));
    end
  end
endfunction

// Waits until mem has issued count writes at the pins
task automatic pair_wait_writes(input int mem, input int count, input string what);
  for (int tries = 0; tries < 400000 && pair_writes[mem] < count; tries++) @(posedge clk);
  if (pair_writes[mem] < count) begin
    fail($sformatf("%s: mem %0d stopped at write %0d of %0d", what, mem, pair_writes[mem], count));
  end
endtask

// A whole run of the two-port program at a budget that the charged weights
// fill: every cycle within BUDGET, the peak exactly at it, and CYCLES at or
// above the schedule bound, which must count the paired weights
task automatic pair_budget_run(input logic [NUM_MEMS-1:0] enables, input int budget,
                               input int peak, input string what);
  logic [31:0] status;
  logic [31:0] word;
  longint      cycles;
  longint      bound;
  longint      longest;
  longint      area;
  longint      spread;
  pair_start(PROG_TWO_PORT, enables, DIAG_GONOGO, budget);
  wait_done(4 * model_total_ops(enables) + 20000, status);
  check_results(enables, 1'b0, what);
  pair_counts(PROG_TWO_PORT, enables, what);
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_SESSIONS, 32'(cmb_model_sessions()), '1, {what, ": SESSIONS"});
  if (budget_peak != peak) begin
    fail($sformatf("%s: charged weight peaked at %0d, expected %0d", what, budget_peak, peak));
  end

  // Bound from the type table: 34 cycles per word, paired reads cost none
  longest = 0;
  area    = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    longint run;
    if (!enables[m]) continue;
    run = 34 * longint'(MEM_TYPES[type_of(m)].depth);
    if (cmb_model_op_count(m) != run + pair_expected(m, PROG_TWO_PORT)) begin
      fail($sformatf("%s: model predicts %0d ops on mem %0d, expected %0d and %0d paired reads",
                     what, cmb_model_op_count(m), m, run, pair_expected(m, PROG_TWO_PORT)));
    end
    if (run > longest) longest = run;
    area += run * longint'(type_weight(type_of(m), type_charged_paired(type_of(m))));
  end
  spread = (area + budget - 1) / budget;
  bound  = cmb_model_schedule_bound(budget);
  if (bound != (spread > longest ? spread : longest)) begin
    fail($sformatf("%s: model schedule bound %0d, paired weights give %0d", what, bound,
                   spread > longest ? spread : longest));
  end
  reg_read(REG_CYCLES_LO, word);
  cycles = longint'(word);
  reg_read(REG_CYCLES_HI, word);
  cycles += longint'(word[7:0]) << 32;
  $display("%s: %0d cycles, bound %0d, ratio %0.3f, charged peak %0d", what, cycles, bound,
           real'(cycles) / real'(bound), budget_peak);
  if (cycles < bound) fail($sformatf("%s: %0d cycles, below the bound %0d", what, cycles, bound));
  clear_irq();
endtask

function automatic logic [NUM_MEMS-1:0] mems_of(input int unsigned type_a,
                                                input int unsigned type_b = NUM_TYPES);
  logic [NUM_MEMS-1:0] mems;
  for (int m = 0; m < NUM_MEMS; m++) mems[m] = type_of(m) == type_a || type_of(m) == type_b;
  return mems;
endfunction

task automatic test_pair_budget_exact(input int seed);
  power_up();
  func_random = 1'b1;

  // fifo's paired weight alone fills 8, so it runs by itself
  pair_budget_run(ALL_MEMS, int'(MEM_TYPES[TYPE_FIFO].pair_weight), 8,
                  "two-port program at budget 8");

  // te and tc together fill 4 at their paired weights
  pair_budget_run(mems_of(TYPE_TE, TYPE_TC),
                  int'(MEM_TYPES[TYPE_TE].pair_weight + MEM_TYPES[TYPE_TC].pair_weight), 4,
                  "two-port program, te and tc at budget 4");

  // At 3 they fit together at their plain weights only, so they must run apart
  pair_budget_run(mems_of(TYPE_TE, TYPE_TC), 3, 2, "two-port program, te and tc at budget 3");
endtask

// A refused START under the two-port program or a user program, then nothing in test mode
task automatic pair_refused_start(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                                  input int budget, input int error_bit, input string what);
  model_setup(prog_sel);
  predict_and_arm('0, 1'b0);
  pair_clear();
  host_setup(prog_sel, enables, budget);
  expect_start_error(error_bit, what);
  repeat (50) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (pair_launches[m] != 0) fail($sformatf("%s: mem %0d entered test mode", what, m));
  end
endtask

task automatic test_pair_budget_short(input int seed);
  logic [31:0]         status;
  logic [NUM_MEMS-1:0] pairs;
  elem_t               elem;
  power_up();
  func_random = 1'b1;
  pairs = mems_of(TYPE_TE, TYPE_TC);

  // One below fifo's paired weight, then the same budget under March C-
  pair_refused_start(PROG_TWO_PORT, ALL_MEMS, 7, ERR_BUDGET, "two-port program at budget 7");
  model_setup(2);
  pair_clear();
  run_full(2, ALL_MEMS, 1'b0, "March C- at budget 7", 7);
  pair_counts(2, ALL_MEMS, "March C- at budget 7");

  // te and tc alone at budget 1
  pair_refused_start(PROG_TWO_PORT, pairs, 1, ERR_BUDGET,
                     "two-port program, te and tc at budget 1");
  model_setup(2);
  run_full(2, pairs, 1'b0, "March C-, te and tc at budget 1", 1);

  // A paired element of reads only charges the plain weight
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D), op_r(SRC_D));
  elem.pair     = PAIR_COL_NEXT;
  elem.pair_src = SRC_ND;
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  pair_clear();
  run_full(0, ALL_MEMS, 1'b0, "paired element without writes at budget 7", 7);
  pair_counts(0, ALL_MEMS, "paired element without writes at budget 7");

  // With a write the same program is refused at 7 and runs at 8
  elem.ops[1]      = op_w(SRC_ND);
  elem.pair_src    = SRC_D;
  program_elems[1] = elem;
  pair_refused_start(0, ALL_MEMS, 7, ERR_BUDGET, "paired element with a write at budget 7");
  pair_start(0, ALL_MEMS, DIAG_GONOGO, 8);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "paired element with a write at budget 8");
  pair_counts(0, ALL_MEMS, "paired element with a write at budget 8");
  clear_irq();
endtask

// PAUSE and RESUME in paired elements of fifo: nothing moves at the pins while
// paused, and the run ends as the model says, faults and records included
task automatic test_pair_pause(input int seed);
  logic [31:0] status;
  int          fifo;
  int          depth;
  int          held [NUM_MEMS];
  int          points [4];
  power_up();
  func_random = 1'b1;
  fifo  = first_of_type(TYPE_FIFO);
  depth = int'(MEM_TYPES[TYPE_FIFO].depth);
  points = '{depth + 5 + seed % 50, 3 * depth + seed % 997, 9 * depth + depth / 2 + seed % 13,
             15 * depth + 2 * (seed % 200)};
  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_FIRST_FAIL, 16'hFFFF, 2, seed);
  foreach (points[p]) begin
    pair_wait_writes(fifo, points[p], "PAUSE point");
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
    repeat (10) @(posedge clk);
    for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
    monitor_quiet = 1'b1;
    pair_quiet    = 1'b1;
    repeat (150 + $urandom_range(200)) @(posedge clk);
    pair_quiet    = 1'b0;
    monitor_quiet = 1'b0;
    if (pair_moved) fail("a macro access issued while paused");
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused", m));
    end
    $display("paused at fifo write %0d, %0d paired reads", pair_writes[fifo], pair_reads[fifo]);
    reg_write(REG_CTRL, CMD_RESUME);
  end
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "two-port program with pauses");
  pair_counts(PROG_TWO_PORT, ALL_MEMS, "two-port program with pauses");
  diag_status_read(status);
  if (status[5:0] != 0) diag_pop(int'(status[5:0]));
  diag_compare(ALL_MEMS, DIAG_FIRST_FAIL, "two-port program with pauses");
  clear_irq();
endtask

// A user program whose paired reads all expect the wrong value, in a loop, so
// that only paired reads fail and the log fills several times
task automatic test_pair_log_full_continue(input int seed);
  elem_t               elem;
  logic [31:0]         status;
  logic [NUM_MEMS-1:0] enables;
  int                  loops;
  power_up();
  enables = ~mems_of(TYPE_FIFO);
  loops   = 2 + seed % 2;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));

  // Under up order the next column still holds D and the previous row holds the
  // element's last write (D), so a source of not D fails at every paired read
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND));
  elem.pair       = PAIR_COL_NEXT;
  elem.pair_src   = SRC_ND;
  elem.loop_begin = 1'b1;
  elem.loop_count = 8'(loops);
  program_add(elem);
  elem = march_elem(ORDER_UP, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D));
  elem.pair     = PAIR_ROW_PREV;
  elem.pair_src = SRC_ND;
  elem.loop_end = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());

  pair_start(0, enables, DIAG_FULL_LOG, 16'hFFFF, 0, seed, 1'b1);
  diag_drain(4 * model_total_ops(enables) + 400000, 1'b1, "paired fails in full-log mode");
  check_results(enables, 1'b0, "paired fails in full-log mode");
  diag_compare(enables, DIAG_FULL_LOG, "paired fails in full-log mode");
  if (diag_fills < 2) fail($sformatf("paired fails in full-log mode: %0d fills", diag_fills));

  // Every record is a paired read of the write (op 1) of element 1 or 2
  for (int m = 0; m < NUM_MEMS; m++) begin
    int expected;
    expected = 0;
    if (enables[m] && is_two_port(type_of(m))) begin
      expected = loops * (pair_neighbours(type_of(m), PAIR_COL_NEXT) +
                          pair_neighbours(type_of(m), PAIR_ROW_PREV));
    end
    if (diag_seen[m].size() != expected) begin
      fail($sformatf("paired fails: mem %0d exported %0d records, expected %0d", m,
                     diag_seen[m].size(), expected));
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      bit [95:0] record;
      record = diag_seen[m][r];
      if (record[51] !== 1'b1 || record[50:48] !== 3'd1 ||
          !(record[37:32] inside {6'd1, 6'd2})) begin
        fail($sformatf("paired fails: mem %0d record %0d %s, expected a paired read of op 1", m, r,
                       record_text(record)));
        break;
      end
    end
  end
  clear_irq();
endtask

// ABORT at one write of mem's paired elements under the two-port program with
// faults on the two-port memories, then the records and results up to the stop
task automatic pair_abort_at(input int mem, input int writes, input int seed, input string what);
  logic [31:0] status;
  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, 3, seed);
  pair_wait_writes(mem, writes - control_lead, what);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  repeat (10) @(posedge clk);
  $display("%s: stopped at write %0d of mem %0d, %0d paired reads", what, pair_writes[mem], mem,
           pair_reads[mem]);
  if (pair_writes[mem] >= 17 * int'(MEM_TYPES[type_of(mem)].depth)) begin
    fail($sformatf("%s: ABORT landed after the last write of mem %0d", what, mem));
  end
  check_results(ALL_MEMS, 1'b1, what);
  diag_drain_now(what);
  diag_compare_prefix(ALL_MEMS, what);
  reg_expect(REG_STATUS, 32'h8A, 32'h3DF, {what, ": STATUS"});
  clear_irq();
endtask

task automatic test_pair_abort(input int seed);
  logic [31:0] status;
  int          fifo;
  int          te;
  int          depth;
  int          target;
  power_up();
  func_random = 1'b1;
  control_calibrate();
  fifo  = first_of_type(TYPE_FIFO);
  te    = first_of_type(TYPE_TE);
  depth = int'(MEM_TYPES[TYPE_FIFO].depth);

  // Neighbouring cycles in a paired element of fifo, the first and last
  // writes of others, and each relation once
  target = depth * (1 + seed % 16) + 100 + 37 * (seed % 40);
  for (int k = 0; k < 4; k++) begin
    pair_abort_at(fifo, target + k, seed + k, $sformatf("ABORT at fifo write %0d", target + k));
  end
  for (int relation = 0; relation < 4; relation++) begin
    int element;
    element = 1 + 4 * relation + (seed + relation) % 4;
    pair_abort_at(fifo, element * depth + (relation % 2 ? depth - 3 : 3), seed + relation,
                  $sformatf("ABORT at an edge of fifo element %0d", element));
  end
  pair_abort_at(te, int'(MEM_TYPES[TYPE_TE].depth) * (1 + seed % 16) + seed % 40, seed,
                "ABORT in a paired element of te");

  // PAUSE, then ABORT while paused
  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, 2, seed);
  pair_wait_writes(fifo, 6 * depth + seed % 500, "PAUSE before ABORT");
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "two-port program aborted while paused");
  diag_drain_now("two-port program aborted while paused");
  diag_compare_prefix(ALL_MEMS, "two-port program aborted while paused");
  clear_irq();

  // A whole run after the aborts
  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_GONOGO);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "two-port program after ABORT");
  pair_counts(PROG_TWO_PORT, ALL_MEMS, "two-port program after ABORT");
  if (status[ST_PASS] !== 1'b1) fail($sformatf("two-port program after ABORT: STATUS %h", status));
  clear_irq();
endtask

// System reset with fifo in a paired element, an APB access in the first cycle
// after it, then a whole run
task automatic test_pair_reset(input int seed);
  logic [31:0]       status;
  logic [31:0]       data;
  logic [31:0]       result;
  logic [DATA_W-1:0] vector;
  logic              error;
  int                fifo;
  power_up();
  func_random = 1'b1;
  fifo = first_of_type(TYPE_FIFO);
  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, 2, seed);
  pair_wait_writes(fifo, int'(MEM_TYPES[TYPE_FIFO].depth) * (1 + seed % 16) + 611 + seed % 300,
                   "system reset point");
  if (pair_reads[fifo] == 0) fail("fifo issued no paired read before the reset");

  // Functional mode from the first edge with reset asserted
  @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  #0.2;
  if (mem_test !== '0) begin
    fail($sformatf("mem_test %b after the first edge in system reset", mem_test));
  end
  repeat (9) @(posedge clk);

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
      apb.write(REG_PROG_SEL, 32'(PROG_TWO_PORT), error);
      if (error !== 1'b0) fail("APB write right after reset refused");
    end
  join
  wait_repair_ready();
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after reset");
  reg_expect(REG_PROG_SEL, 32'(PROG_TWO_PORT), '1, "PROG_SEL written right after reset");
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after reset");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS after reset");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after reset");
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, vector);
    if (result !== '0 || vector !== '0) begin
      fail($sformatf("after reset: mem %0d RESULT_STATUS %h COLFAIL %h", m, result, vector));
    end
  end

  pair_start(PROG_TWO_PORT, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, 2, seed + 1);
  diag_drain(4 * model_total_ops(ALL_MEMS) + 200000, 1'b0, "two-port program after system reset");
  check_results(ALL_MEMS, 1'b0, "two-port program after system reset");
  pair_counts(PROG_TWO_PORT, ALL_MEMS, "two-port program after system reset");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "two-port program after system reset");
  clear_irq();
endtask

// One refused paired element between two good ones
task automatic pair_bad_element(input elem_t bad, input string what);
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(bad);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail($sformatf("%s: model accepts the program", what));
  pair_refused_start(0, ALL_MEMS, 16'hFFFF, ERR_PROG, what);
  reg_expect(REG_STATUS, 32'h0, 32'h3F, {what, ": STATUS"});
endtask

// A user program that the check accepts, run against the model
task automatic pair_good_program(input string what);
  logic [31:0] status;
  model_setup(0);
  if (cmb_model_check_program() != 0) fail($sformatf("%s: model refuses the program", what));
  pair_start(0, ALL_MEMS, DIAG_FULL_LOG);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (cmb_model_fail(m) != 0) fail($sformatf("%s: model predicts fails on mem %0d", what, m));
  end
  diag_drain(4 * model_total_ops(ALL_MEMS) + 200000, 1'b0, what);
  check_results(ALL_MEMS, 1'b0, what);
  pair_counts(0, ALL_MEMS, what);
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, what);
  clear_irq();
endtask

task automatic test_pair_refused(input int seed);
  elem_t elem;
  elem_t good;
  power_up();
  good = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND));
  good.pair     = pair_e'(1 + seed % 4);
  good.pair_src = SRC_D;

  elem = good;
  elem.complement = 1'b1;
  pair_bad_element(elem, "paired element with complement");

  elem = good;
  elem.ops[1] = op_w(SRC_ND, 1'b0, 1'b1);
  elem.mask_pattern = 4'h5;
  pair_bad_element(elem, "paired element with a masked write");

  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 3, op_r(SRC_D), op_r(SRC_D),
                    op_w(SRC_ND, 1'b1, 1'b1));
  elem.pair         = PAIR_ROW_PREV;
  elem.hammer_count = 8'd2;
  pair_bad_element(elem, "masked write as the last op of a paired element");

  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.pair      = PAIR_COL_PREV;
  elem.signature = 1'b1;
  pair_bad_element(elem, "paired signature element");

  for (int value = 5; value <= 7; value++) begin
    elem = good;
    elem.pair = pair_e'(value);
    pair_bad_element(elem, $sformatf("reserved pair value %0d", value));
  end

  // Reserved pair value on an element of reads only
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.pair = pair_e'(5 + seed % 3);
  pair_bad_element(elem, "reserved pair value without a write");

  // A masked read and a plain write, after a masked write that leaves the
  // pattern the read expects. The paired read looks back at a passed cell,
  // which holds the plain write's value in every byte.
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D, 1'b0, 1'b1),
                    op_w(SRC_ND));
  elem.pair         = PAIR_COL_PREV;
  elem.pair_src     = SRC_ND;
  elem.mask_pattern = 4'h3;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D, 1'b0, 1'b1)));
  program_elems[1].mask_pattern = 4'h3;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  pair_good_program("paired element with a masked read");

  // No write, so no paired read, and the masked write past op_count is not checked
  elem = march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D), op_r(SRC_D),
                    op_w(SRC_ND, 1'b0, 1'b1));
  elem.pair     = PAIR_ROW_NEXT;
  elem.pair_src = SRC_ND;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(elem);
  program_add(end_elem());
  pair_good_program("paired element without a write");

  // A delay element ignores the pair field
  elem = delay_elem(40 + seed % 20, 0);
  elem.pair      = pair_e'(7);
  elem.pair_src  = SRC_NP;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  pair_good_program("delay element with a pair field");
endtask

`CMB_TEST("pair_budget_exact",      test_pair_budget_exact(test_seed))
`CMB_TEST("pair_budget_short",      test_pair_budget_short(test_seed))
`CMB_TEST("pair_pause",             test_pair_pause(test_seed))
`CMB_TEST("pair_log_full_continue", test_pair_log_full_continue(test_seed))
`CMB_TEST("pair_abort",             test_pair_abort(test_seed))
`CMB_TEST("pair_reset",             test_pair_reset(test_seed))
`CMB_TEST("pair_refused",           test_pair_refused(test_seed))
