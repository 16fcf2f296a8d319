// User programs with paired elements at the edges of the array

// Source of a paired read from the rule for program writers: a neighbour that the walk has
// not reached holds the value from before the element, one it has passed the element's last
// written value. Under up order the NEXT relations are not yet reached.
function automatic src_e pair_source(input order_e order, input int relation, input src_e held,
                                     input src_e written);
  bit next;
  next = (relation == 1) || (relation == 3);
  return ((order != ORDER_DOWN) == next) ? held : written;
endfunction

function automatic elem_t paired_elem(input order_e order, input walk_e walk, input bg_set_e set,
                                      input int relation, input src_e held, input bit hammer = 1'b0);
  elem_t elem;
  src_e  written;
  written       = (held == SRC_D) ? SRC_ND : SRC_D;
  elem          = march_elem(order, walk, 1'b0, set, 0, 2, op_r(held), op_w(written, hammer));
  elem.pair     = pair_e'(relation);
  elem.pair_src = pair_source(order, relation, held, written);
  if (hammer) elem.hammer_count = 8'd2;
  return elem;
endfunction

// Both orders in both walks, each with the four pairs of written and neighbour values, one
// hammered write, and a paired element without a write at the end
function automatic void build_pair_program(input int relation, input bg_set_e set);
  elem_t elem;
  walk_e walks [2] = '{WALK_FAST_COL, WALK_FAST_ROW};
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, set, 0, 1, op_w(SRC_D)));
  foreach (walks[w]) begin
    program_add(paired_elem(ORDER_UP, walks[w], set, relation, SRC_D, w == 1));
    program_add(paired_elem(ORDER_UP, walks[w], set, relation, SRC_ND));
    program_add(paired_elem(ORDER_DOWN, walks[w], set, relation, SRC_D));
    program_add(paired_elem(ORDER_DOWN, walks[w], set, relation, SRC_ND));
  end
  elem          = march_elem(ORDER_EITHER, WALK_FAST_ROW, 1'b0, set, 0, 1, op_r(SRC_D));
  elem.pair     = pair_e'(relation);
  elem.pair_src = SRC_D;
  program_add(elem);
  program_add(end_elem());
endfunction

// Paired sources P and not P: index 1 of the uCFst set after its index 0, one relation per
// element
function automatic void build_pair_previous_program();
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_UCFST, 0, 1, op_w(SRC_D)));
  elem          = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_UCFST, 1, 2, op_r(SRC_P), op_w(SRC_D));
  elem.pair     = PAIR_ROW_NEXT;
  elem.pair_src = SRC_P;
  program_add(elem);
  elem          = march_elem(ORDER_UP, WALK_FAST_ROW, 1'b0, BG_UCFST, 1, 2, op_r(SRC_D), op_w(SRC_NP));
  elem.pair     = PAIR_COL_PREV;
  elem.pair_src = SRC_NP;
  program_add(elem);
  elem          = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_UCFST, 1, 2, op_r(SRC_NP), op_w(SRC_P));
  elem.pair     = PAIR_COL_NEXT;
  elem.pair_src = SRC_P;
  program_add(elem);
  elem          = march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_UCFST, 1, 2, op_r(SRC_P), op_w(SRC_NP));
  elem.pair     = PAIR_ROW_PREV;
  elem.pair_src = SRC_P;
  program_add(elem);
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_UCFST, 1, 1, op_r(SRC_NP)));
  program_add(end_elem());
endfunction

// Writes whose neighbour lies past an edge, counted in the model's stream
function automatic int pair_edge_writes(input int mem, input int relation);
  int              count;
  int              write;
  int              addr;
  bit [DATA_W-1:0] data;
  bit [31:0]       mask;
  count = 0;
  for (int i = 0; i < cmb_model_op_count(mem); i++) begin
    if (cmb_model_op_paired(mem, i) != 0) continue;
    cmb_model_get_op(mem, i, write, addr, data, mask);
    if (write && pair_neighbour(int'(type_of(mem)), addr, relation) < 0) count++;
  end
  return count;
endfunction

task automatic test_pair_edges(input int first_relation, input int last_relation, input int seed);
  bg_set_e sets [2];
  power_up();
  apb.idle_max = 2;
  for (int relation = first_relation; relation <= last_relation; relation++) begin
    sets[0] = BG_CHECKER;
    sets[1] = (relation <= 2) ? BG_COL_STRIPE : BG_ROW_STRIPE;
    foreach (sets[s]) begin
      string what;
      what = $sformatf("%s, %s", pair_name(relation), sets[s].name());
      build_pair_program(relation, sets[s]);
      model_setup(0);
      model_launches(ALL_MEMS);
      if (cmb_model_check_program() != 0) begin
        fail($sformatf("%s: model refuses the program", what));
        continue;
      end
      cmb_model_predict();
      for (int m = 0; m < NUM_MEMS; m++) begin
        int paired;
        paired = pair_stream_check(m, relation, what);
        $display("%s: mem %0d, %0d ops, %0d paired reads, %0d writes at the edge", what, m,
                 cmb_model_op_count(m), paired, pair_edge_writes(m, relation));
        if (is_two_port(type_of(m)) && paired == 0) fail($sformatf("%s: mem %0d has no paired read", what, m));
      end
      run_full(0, ALL_MEMS, 1'b0, what);
      pair_weights_agree(what);
    end

    // A read fault on a cell of the edge row or column, seen only by paired reads
    begin
      string what;
      what = $sformatf("%s, fault at the edge", pair_name(relation));
      build_pair_program(relation, BG_CHECKER);
      model_setup(0);
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (is_two_port(type_of(m))) pair_fault(m, INTERPORT_READ, relation, 1'b1);
      end
      cmb_model_predict();
      pair_expect_detected(what);
      run_diag(0, ALL_MEMS, DIAG_FULL_LOG, what);
      pair_check_records(INTERPORT_READ, what);
    end
  end

  // Sources P and not P, with a read fault of each relation in every two-port memory
  if (first_relation == 1) begin
    build_pair_previous_program();
    model_setup(0);
    model_launches(ALL_MEMS);
    if (cmb_model_check_program() != 0) fail("sources P and not P: model refuses the program");
    run_full(0, ALL_MEMS, 1'b0, "sources P and not P");
    model_setup(0);
    pair_inject(INTERPORT_READ, 4'b1111);
    cmb_model_predict();
    pair_expect_detected("sources P and not P, faults");
    run_diag(0, ALL_MEMS, DIAG_FULL_LOG, "sources P and not P, faults");
    pair_check_records(INTERPORT_READ, "sources P and not P, faults");
  end
endtask

`CMB_TEST("pair_edges_col", test_pair_edges(1, 2, test_seed))
`CMB_TEST("pair_edges_row", test_pair_edges(3, 4, test_seed))
