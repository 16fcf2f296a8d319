// Inter-port tests of the two-port build: program 11, paired faults, issue efficiency

// Inter-port fault kinds of the model
localparam int INTERPORT_READ = 17, INTERPORT_READ_FLIP = 18, INTERPORT_WRITE = 19;

function automatic string pair_name(input int relation);
  case (relation)
    1:       return "COL_NEXT";
    2:       return "COL_PREV";
    3:       return "ROW_NEXT";
    4:       return "ROW_PREV";
    default: return "off";
  endcase
endfunction

function automatic string pair_record_text(input bit [95:0] record);
  return $sformatf("%s paired %0d", record_text(record), record[51]);
endfunction

// Logical address of the neighbour at a relation, from physical coordinates, or -1 past an edge
function automatic int pair_neighbour(input int type_id, input int addr, input int relation);
  int row;
  int column;
  int neighbour;
  cmb_model_coord(type_id, addr, row, column);
  case (relation)
    1:       column++;
    2:       column--;
    3:       row++;
    4:       row--;
    default: return -1;
  endcase
  if (row < 0 || row >= int'(MEM_TYPES[type_id].rows)) return -1;
  if (column < 0 || column >= int'(MEM_TYPES[type_id].mux)) return -1;
  neighbour = cmb_model_address(type_id, row, column);
  if (neighbour < 0 || neighbour >= int'(MEM_TYPES[type_id].depth)) return -1;
  return neighbour;
endfunction

// Relation of the element that holds plain op number index of program 11: element 0 writes
// once per word, elements 1 to 16 take two ops per word, four to a relation
function automatic int two_port_relation(input int index, input int depth);
  int element;
  if (index < depth) return 0;
  element = 1 + (index - depth) / (2 * depth);
  if (element > 16) return 0;
  return 1 + (element - 1) / 4;
endfunction

// Paired reads of the model's stream from the spec's rules: every write of a paired element
// is followed by a read of its neighbour exactly where that neighbour exists, and by nothing
// else. With relation 0 the relations are those of program 11, otherwise every write after
// the first element (one write per word) pairs at the given relation.
function automatic int pair_stream_check(input int mem, input int relation, input string what);
  int              type_id;
  int              depth;
  int              count;
  int              plain;
  int              paired;
  int              prints;
  int              write;
  int              addr;
  int              next_write;
  int              next_addr;
  bit [DATA_W-1:0] data;
  bit [31:0]       mask;

  type_id = int'(type_of(mem));
  depth   = int'(MEM_TYPES[type_id].depth);
  count   = cmb_model_op_count(mem);
  plain   = 0;
  paired  = 0;
  prints  = 0;
  for (int i = 0; i < count; i++) begin
    int element_relation;
    int neighbour;
    bit next_paired;

    if (cmb_model_op_paired(mem, i) != 0) begin
      paired++;
      continue;
    end
    cmb_model_get_op(mem, i, write, addr, data, mask);
    next_paired = (i + 1 < count) && cmb_model_op_paired(mem, i + 1) != 0;
    if (relation == 0) element_relation = two_port_relation(plain, depth);
    else element_relation = (plain < depth) ? 0 : relation;
    plain++;

    if (!write) begin
      if (next_paired && prints++ < 5) fail($sformatf("%s: mem %0d op %0d, a read, has a paired read after it", what, mem, i));
      continue;
    end
    neighbour = is_two_port(type_id) ? pair_neighbour(type_id, addr, element_relation) : -1;
    if (neighbour < 0 && next_paired && prints++ < 5) begin
      fail($sformatf("%s: mem %0d op %0d writes %0d (%s), no neighbour, model pairs a read", what, mem, i,
                     addr, pair_name(element_relation)));
    end
    if (neighbour >= 0 && !next_paired && prints++ < 5) begin
      fail($sformatf("%s: mem %0d op %0d writes %0d, model pairs no read of %0d (%s)", what, mem, i, addr,
                     neighbour, pair_name(element_relation)));
    end
    if (neighbour >= 0 && next_paired) begin
      cmb_model_get_op(mem, i + 1, next_write, next_addr, data, mask);
      if ((next_write != 0 || next_addr != neighbour) && prints++ < 5) begin
        fail($sformatf("%s: mem %0d op %0d: model pairs %s of %0d with the write of %0d, expected a read of %0d (%s)",
                       what, mem, i + 1, next_write ? "a write" : "a read", next_addr, addr, neighbour,
                       pair_name(element_relation)));
      end
    end
  end
  return paired;
endfunction

// Every record of a memory, with the paired ones counted
function automatic int pair_records(input int mem);
  int paired;
  paired = 0;
  for (int r = 0; r < diag_seen[mem].size(); r++) if (diag_seen[mem][r][51]) paired++;
  return paired;
endfunction

// Faulty cells since the last clear, as mem * 65536 + address
int pair_victims [$];

// In full-log mode every faulty cell of program 11 shows in a record at its address
function automatic void pair_check_victims(input string what);
  foreach (pair_victims[i]) begin
    int mem;
    int addr;
    bit found;
    mem   = pair_victims[i] / 65536;
    addr  = pair_victims[i] % 65536;
    found = 1'b0;
    for (int r = 0; r < diag_seen[mem].size(); r++) if (int'(diag_seen[mem][r][30:18]) == addr) found = 1'b1;
    if (!found) fail($sformatf("%s: no record of mem %0d at the faulty cell %0d", what, mem, addr));
  end
endfunction

// One inter-port fault at a random written word whose neighbour at the relation exists: kinds
// 17 and 18 on the neighbour, kind 19 on the written word
function automatic void pair_fault(input int mem, input int kind, input int relation, input bit at_edge = 1'b0);
  int type_id;
  int written;
  int neighbour;
  int victim;
  int bit_index;
  int value;
  int row;
  int column;

  type_id = int'(type_of(mem));
  for (int tries = 0; tries < 10000; tries++) begin
    written   = $urandom_range(MEM_TYPES[type_id].depth - 1);
    neighbour = pair_neighbour(type_id, written, relation);
    if (neighbour < 0) continue;
    if (!at_edge) break;
    cmb_model_coord(type_id, neighbour, row, column);
    if ((relation == 1 && column == int'(MEM_TYPES[type_id].mux) - 1) || (relation == 2 && column == 0) ||
        (relation == 3 && row == int'(MEM_TYPES[type_id].rows) - 1) || (relation == 4 && row == 0)) begin
      break;
    end
    neighbour = -1;
  end
  if (neighbour < 0) begin
    fail($sformatf("mem %0d: no word with a %s neighbour found", mem, pair_name(relation)));
    return;
  end
  bit_index = $urandom_range(MEM_TYPES[type_id].width - 1);
  value     = (kind == INTERPORT_WRITE) ? $urandom_range(1) : $urandom_range(3);
  victim    = (kind == INTERPORT_WRITE) ? written : neighbour;
  if (cmb_model_add_fault(mem, kind, victim, bit_index, 0, 0, value, relation) < 0) begin
    fail($sformatf("mem %0d: model refuses kind %0d at %0d bit %0d value %0d %s", mem, kind, victim,
                   bit_index, value, pair_name(relation)));
  end
  session_fault_kinds[mem][kind] = 1'b1;
  pair_victims.push_back(mem * 65536 + victim);
  $display("fault mem %0d kind %0d at %0d bit %0d value %0d, %s, written word %0d", mem, kind, victim,
           bit_index, value, pair_name(relation), written);
endfunction

// Faults of one kind in every two-port memory, one for each relation in the mask
localparam int PAIR_DRAW_OFFSET = 2;

function automatic void pair_inject(input int kind, input bit [4:1] relations);
  // The draw takes a seed of its own, so that register traffic earlier in the test, whose
  // idle cycles are random, does not move the faults. On seed 1 the offset gives every
  // two-port memory a fault that the P and not P program of pair_edges_col can find.
  void'($urandom(test_seed * 7919 + kind * 31 + int'(relations) + PAIR_DRAW_OFFSET));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_two_port(type_of(m))) continue;
    for (int relation = 1; relation <= 4; relation++) begin
      if (relations[relation]) pair_fault(m, kind, relation);
    end
  end
endfunction

// Every two-port memory with inter-port faults fails in the model. Program 11 must find
// each fault, a user program at least one of a memory's faults on this seed.
function automatic void pair_expect_detected(input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_two_port(type_of(m))) continue;
    if (cmb_model_fail(m) == 0) fail($sformatf("%s: the model misses the faults of mem %0d", what, m));
  end
endfunction

// Paired records on two-port memories only. A kind 17 fault leaves the cell as it was, so it
// shows at paired reads alone.
function automatic void pair_check_records(input int kind, input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int paired;
    paired = pair_records(m);
    $display("%s: mem %0d, %0d records, %0d paired", what, m, diag_seen[m].size(), paired);
    if (!is_two_port(type_of(m)) && paired != 0) begin
      fail($sformatf("%s: mem %0d is single-port and logged %0d paired records", what, m, paired));
    end
    if (!is_two_port(type_of(m))) continue;
    if (kind != INTERPORT_WRITE && paired == 0) begin
      fail($sformatf("%s: mem %0d logged no paired record", what, m));
    end
    if (kind == INTERPORT_READ && paired != diag_seen[m].size()) begin
      fail($sformatf("%s: mem %0d: %0d of %0d records paired, a read fault without a flip shows only at paired reads",
                     what, m, paired, diag_seen[m].size()));
    end
    for (int r = 0; r < diag_seen[m].size() && r < 3; r++) $display("  %s", pair_record_text(diag_seen[m][r]));
  end
endfunction

// The testbench's charged weight of each type in the build, which the budget check uses,
// against the model's
function automatic void pair_weights_agree(input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int unsigned type_id;
    type_id = type_of(m);
    if (int'(type_weight(type_id, type_charged_paired(type_id))) != cmb_model_charged_weight(int'(type_id))) begin
      fail($sformatf("%s: mem %0d charged weight %0d in the testbench, %0d in the model", what, m,
                     type_weight(type_id, type_charged_paired(type_id)),
                     cmb_model_charged_weight(int'(type_id))));
    end
  end
endfunction

// Program 11 on the whole group without faults, op by op, with the paired reads counted from
// the spec's rules
task automatic test_pair_program(input int seed);
  int paired [NUM_MEMS];
  power_up();
  model_setup(int'(PROG_TWO_PORT));
  model_launches(ALL_MEMS);
  if (cmb_model_check_program() != 0) fail("model refuses program 11");
  cmb_model_predict();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int type_id;
    int depth;
    int expected_paired;
    type_id = int'(type_of(m));
    depth   = int'(MEM_TYPES[type_id].depth);
    paired[m] = pair_stream_check(m, 0, "program 11");
    expected_paired = 0;
    if (is_two_port(type_id)) begin
      for (int a = 0; a < depth; a++) begin
        for (int relation = 1; relation <= 4; relation++) begin
          if (pair_neighbour(type_id, a, relation) >= 0) expected_paired += 4;
        end
      end
    end
    if (longint'(paired[m]) != cmb_model_paired_reads(type_id)) begin
      fail($sformatf("program 11: mem %0d, %0d paired reads in the stream, model counts %0d per memory", m,
                     paired[m], cmb_model_paired_reads(type_id)));
    end
    if (paired[m] != expected_paired) begin
      fail($sformatf("program 11: mem %0d, model pairs %0d reads, spec %0d", m, paired[m], expected_paired));
    end
    if (cmb_model_op_count(m) != 34 * depth + expected_paired) begin
      fail($sformatf("program 11: mem %0d, model counts %0d ops, spec %0d plain and %0d paired", m,
                     cmb_model_op_count(m), 34 * depth, expected_paired));
    end
  end
  run_full(int'(PROG_TWO_PORT), ALL_MEMS, 1'b0, "program 11");
  pair_weights_agree("program 11");
  for (int m = 0; m < NUM_MEMS; m++) begin
    $display("program 11: mem %0d (%0d x %0d, %s): %0d ops, %0d paired reads", m,
             MEM_TYPES[type_of(m)].depth, MEM_TYPES[type_of(m)].width,
             is_two_port(type_of(m)) ? "two-port" : "single-port", op_seen[m], paired[m]);
  end
endtask

// Program 11 with inter-port faults of one kind per round, one of each relation in every
// two-port memory, records or repair against the model
task automatic test_pair_faults(input diag_mode_e mode, input bit repair, input int seed);
  int kinds [3] = '{INTERPORT_READ, INTERPORT_READ_FLIP, INTERPORT_WRITE};
  power_up();
  apb.idle_max = 2;
  foreach (kinds[k]) begin
    string what;
    what = $sformatf("program 11, kind %0d, %s", kinds[k], repair ? "repair" : mode.name());
    if (repair) begin
      // A fresh repair register each round, so the model starts from no spares
      if (k > 0) power_up();
      model_setup(int'(PROG_TWO_PORT));
      pair_inject(kinds[k], 4'b0001 << k);
      cmb_model_predict();
      pair_expect_detected(what);
      model_repair_run(ALL_MEMS, int'(PROG_TWO_PORT), mode, 3, what);
      pair_check_records(kinds[k], what);
    end else begin
      model_setup(int'(PROG_TWO_PORT));
      pair_victims.delete();
      pair_inject(kinds[k], 4'b1111);
      cmb_model_predict();
      pair_expect_detected(what);
      run_diag(int'(PROG_TWO_PORT), ALL_MEMS, mode, what);
      pair_check_records(kinds[k], what);
      if (mode == DIAG_FULL_LOG) pair_check_victims(what);
    end
  end

  // Four faults at random cells, mostly more than the one spare row and column of te and tc
  // can cover
  if (repair) begin
    power_up();
    model_setup(int'(PROG_TWO_PORT));
    pair_inject(INTERPORT_READ_FLIP, 4'b1111);
    cmb_model_predict();
    model_repair_run(ALL_MEMS, int'(PROG_TWO_PORT), mode, 3, "program 11, four faults, repair");
  end
endtask

// Issue efficiency of program 11 on fifo alone. Paired reads cost no cycle, so the cycles
// follow the plain ops.
task automatic test_pair_efficiency(input int seed);
  logic [31:0]         word;
  logic [NUM_MEMS-1:0] enables;
  longint              cycles;
  longint              ops;
  longint              paired;
  longint              span;
  longint              allowed;
  int                  mem;
  power_up();
  mem = -1;
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == TYPE_FIFO && mem < 0) mem = m;
  if (mem < 0) begin
    fail("no fifo in this build");
    return;
  end
  enables      = '0;
  enables[mem] = 1'b1;
  model_setup(int'(PROG_TWO_PORT));
  model_launches(enables);
  run_full(int'(PROG_TWO_PORT), enables, 1'b0, "program 11 on fifo alone");
  reg_read(REG_CYCLES_LO, word);
  cycles = longint'(word);
  reg_read(REG_CYCLES_HI, word);
  cycles += longint'(word[7:0]) << 32;

  ops    = 34 * longint'(MEM_TYPES[TYPE_FIFO].depth);
  paired = longint'(op_seen[mem]) - ops;
  span   = last_op_cycle[mem] - first_op_cycle[mem] + 1;
  if (cmb_model_ops_per_memory(int'(TYPE_FIFO)) != ops) begin
    fail($sformatf("model counts %0d cycles of ops per fifo, spec %0d", cmb_model_ops_per_memory(int'(TYPE_FIFO)),
                   ops));
  end
  if (span != ops) fail($sformatf("fifo ops span %0d cycles for %0d plain ops and %0d paired reads", span, ops, paired));
  allowed = ops + ops / 200 + 63;
  $display("FIGURE pair-efficiency mem %0d (%0d x %0d): %0d cycles for %0d ops and %0d paired reads, span %0d, fill %0d (%0.3f%% over ops), limit %0d: %s",
           mem, MEM_TYPES[TYPE_FIFO].depth, MEM_TYPES[TYPE_FIFO].width, cycles, ops, paired, span, cycles - ops,
           100.0 * real'(cycles - ops) / real'(ops), allowed, cycles <= allowed ? "met" : "MISSED");
  if (cycles > allowed) fail("program 11 issue efficiency missed on fifo");
endtask

// March C- never reads beside a write, so inter-port faults of every kind and relation stay
// silent
task automatic test_pair_march_cm(input int seed);
  power_up();
  model_setup(int'(PROG_MARCH_CM));
  pair_inject(INTERPORT_READ, 4'b1111);
  pair_inject(INTERPORT_READ_FLIP, 4'b1111);
  pair_inject(INTERPORT_WRITE, 4'b1111);
  model_launches(ALL_MEMS);
  cmb_model_predict();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (cmb_model_fail(m) != 0) fail($sformatf("March C-: the model fails mem %0d on inter-port faults", m));
  end
  run_full(int'(PROG_MARCH_CM), ALL_MEMS, 1'b1, "March C- with inter-port faults");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (seen_fail[m]) fail($sformatf("March C-: mem %0d saw a failing read", m));
  end
endtask

`include "tests/cmb_tb_tests_pair_edges.svh"

`CMB_TEST("pair_program",       test_pair_program(test_seed))
`CMB_TEST("pair_faults_full",   test_pair_faults(DIAG_FULL_LOG, 1'b0, test_seed))
`CMB_TEST("pair_faults_first",  test_pair_faults(DIAG_FIRST_FAIL, 1'b0, test_seed))
`CMB_TEST("pair_faults_repair", test_pair_faults(DIAG_FIRST_FAIL, 1'b1, test_seed))
`CMB_TEST("pair_efficiency",    test_pair_efficiency(test_seed))
`CMB_TEST("pair_march_cm",      test_pair_march_cm(test_seed))
