// Word-oriented transparent programs: select 14 and user programs over the other sets

// Requests seen at the pins since the last clear
logic [NUM_MEMS-1:0] tran_requests_seen = '0;

always @(posedge clk) begin
  if (rst_n && tran_watch) tran_requests_seen |= mem_req;
end

// Ops of each enabled memory against the counts per word of the specification, and the
// model's cycles of ops and gaps against the same table
task automatic tran_word_counts(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                                input string what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int want;
    if (!enables[m]) continue;
    if (is_rom(type_of(m))) begin
      want = 2 * int'(MEM_TYPES[type_of(m)].depth);
    end else begin
      want = int'(MEM_TYPES[type_of(m)].depth) * tran_ops_per_word(prog_sel, type_of(m));
      if (cmb_model_cycles_per_memory(int'(type_of(m))) != tran_work(prog_sel, type_of(m))) begin
        fail($sformatf("%s: model counts %0d cycles of ops and gaps on mem %0d, %0d + %0dG per word gives %0d",
                       what, cmb_model_cycles_per_memory(int'(type_of(m))), m,
                       tran_ops_per_word(prog_sel, type_of(m)), tran_gaps_per_word(prog_sel, type_of(m)),
                       tran_work(prog_sel, type_of(m))));
      end
    end
    if (op_seen[m] != want) begin
      fail($sformatf("%s: mem %0d issued %0d ops, %0d expected from the ops per word", what, m,
                     op_seen[m], want));
    end
  end
endtask

// Select 14 on every transparent-capable SRAM and the ROM, fault-free, from four contents,
// with and without INFIELD
task automatic test_tran_word_clean(input int seed);
  diag_mode_e modes [4];
  power_up();
  modes = '{DIAG_FIRST_FAIL, DIAG_FULL_LOG, DIAG_GONOGO, DIAG_FIRST_FAIL};
  for (int round = 0; round < 4; round++) begin
    bit    infield;
    string what;
    infield = round % 2 == 0;
    what    = $sformatf("select 14 fault-free, round %0d, %s", round,
                        tran_text(infield, "INFIELD and TRANSPARENT", "TRANSPARENT alone"));
    tran_model_setup(int'(PROG_TRANS_UCF), seed * 5 + round, infield);
    tran_requests_seen = '0;
    tran_run(int'(PROG_TRANS_UCF), tran_mems(), modes[round], '0, what, infield);
    tran_word_counts(int'(PROG_TRANS_UCF), tran_mems(), what);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (tran_mems()[m] && cmb_model_fail(m) != 0) begin
        fail($sformatf("%s: model fails fault-free mem %0d", what, m));
      end
    end
    if (infield && tran_requests_seen != tran_mems()) begin
      fail($sformatf("%s: requests %b, enabled %b", what, tran_requests_seen, tran_mems()));
    end
    if (!infield && tran_requests_seen != '0) begin
      fail($sformatf("%s: requests %b with INFIELD clear", what, tran_requests_seen));
    end
  end
endtask

// Faults of select 14's classes on tf and tg (uCFst and rCFst within a word) and single-cell
// faults, one word of each SRAM but one, which stays fault-free. Every fault must be caught,
// since the model's fault simulation finds none of these classes lost from any content.
localparam int TRAN_WORD_ROUNDS = 4;

function automatic int tran_word_class(input int round, input int mem);
  int classes [TRAN_WORD_ROUNDS];
  classes = '{WC_UCFST, WC_RCFST, WC_SAF, WC_TF};
  // Sub-array types sit the loop out, so they take single-cell faults in every round
  if (MEM_TYPES[type_of(mem)].org == ORG_SUBARRAY) return round % 2 == 0 ? WC_SAF : WC_TF;
  return classes[round];
endfunction

task automatic test_tran_word_faults(input diag_mode_e mode, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  int                  good;
  int                  count;
  int                  signatures;
  int                  reads;
  power_up();
  signatures = 0;
  reads      = 0;
  for (int round = 0; round < TRAN_WORD_ROUNDS; round++) begin
    string what;
    tran_model_setup(int'(PROG_TRANS_UCF), seed * 13 + round);
    void'($urandom(seed * 29 + round + 100 * int'(mode)));
    faulty = '0;
    good   = (seed + round) % $countones(tran_srams());
    count  = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      int addr;
      int fault_class;
      if (!tran_srams()[m]) continue;
      count++;
      if (count == good + 1) continue;
      addr        = $urandom_range(int'(MEM_TYPES[type_of(m)].depth) - 1);
      fault_class = tran_word_class(round, m);
      add_word_fault(int'(PROG_TRANS_UCF), round, m, fault_class, addr);
      session_word_classes[m][fault_class] = 1'b1;
      faulty[m] = 1'b1;
    end
    what = $sformatf("select 14, round %0d (class %0d on tf and tg), mode %0d", round,
                     tran_word_class(round, 0), mode);
    tran_run(int'(PROG_TRANS_UCF), tran_mems(), mode, faulty, what);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (faulty[m] && cmb_model_fail(m) == 0) begin
        fail($sformatf("%s: the model misses the class %0d fault on mem %0d", what,
                       tran_word_class(round, m), m));
      end
      foreach (diag_seen[m][r]) begin
        if (record_is_signature(diag_seen[m][r])) signatures++;
        else reads++;
      end
    end
  end

  // Both kinds of record must have come up, or the comparisons above proved little
  $display("select 14 faults, mode %0d: %0d signature records and %0d read records", mode,
           signatures, reads);
  if (mode != DIAG_GONOGO && (signatures == 0 || reads == 0)) begin
    fail($sformatf("mode %0d: %0d signature records and %0d read records, both kinds expected", mode,
                   signatures, reads));
  end
endtask

// Program elements
function automatic elem_t tran_word_elem(input order_e order, input bg_set_e set,
                                         input bg_mode_e index_mode, input int index,
                                         input intra_e intra, input bit invert, input int count,
                                         input op_t op0, input op_t op1 = '0, input op_t op2 = '0,
                                         input op_t op3 = '0, input op_t op4 = '0);
  elem_t elem;
  elem              = march_elem(order, WALK_FAST_COL, 1'b0, set, index, count, op0, op1, op2, op3,
                                 op4);
  elem.bg_mode      = index_mode;
  elem.intra        = intra;
  elem.intra_invert = invert;
  return elem;
endfunction

function automatic elem_t tran_word_loop(input elem_t elem, input bit first, input bit last,
                                         input loop_mode_e count_mode = LOOP_FIXED,
                                         input int count = 0);
  elem.loop_begin = first;
  elem.loop_end   = last;
  if (first) begin
    elem.loop_mode  = count_mode;
    elem.loop_count = 8'(count);
  end
  return elem;
endfunction

// (rP, w not D, r not D, wD, rD) in loop index mode from level index
function automatic elem_t tran_word_level(input bg_set_e set, input int index, input intra_e intra,
                                          input bit invert = 1'b0);
  return tran_word_elem(ORDER_EITHER, set, BGM_LOOP, index, intra, invert, 5, op_r(SRC_P),
                        op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D));
endfunction

// Select 12 as a user program, without its END
function automatic void tran_word_base();
  program_clear();
  program_add(tran_sig(ORDER_UP));
  program_add(tran_sig(ORDER_DOWN));
  program_add(tran_march(ORDER_UP, 2 + int'(tran_cm_verify(2)), op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
  program_add(tran_march(ORDER_UP, 2 + int'(tran_cm_verify(3)), op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)));
  program_add(tran_march(ORDER_DOWN, 2 + int'(tran_cm_verify(4)), op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
  program_add(tran_march(ORDER_DOWN, 2 + int'(tran_cm_verify(5)), op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)));
  program_add(tran_march(ORDER_EITHER, 1, op_r(SRC_D)));
endfunction

// Select 14's loop element
function automatic elem_t tran_word_ucf_loop();
  return tran_word_loop(tran_word_level(BG_UCFST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1, LOOP_LOG2B, 1);
endfunction

// Program forms that the transparent check must refuse. Each is select 12's elements and
// then the form, so that the form's own rule is the first one broken, at the element given.
// A loop rule is broken at the loop's end, and an END rule at the END.
localparam int TRAN_WORD_REFUSED = 18;

function automatic string tran_word_refused_program(input int form, output int element);
  tran_word_base();
  element = 7;
  case (form)
    0: begin
      element = 8;
      program_add(tran_word_elem(ORDER_UP, BG_RCFST, BGM_FIXED, 1, INTRA_RESTRICTED, 1'b0, 2,
                                 op_r(SRC_P), op_w(SRC_ND)));
      program_add(tran_march(ORDER_DOWN, 2, op_r(SRC_D), op_w(SRC_D)));
      program_add(end_elem());
      return "adjacent types hold not D of set 5 and the next element reads solid D";
    end
    1: begin
      element = 8;
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_FIXED, 1, INTRA_RESTRICTED, 1'b1, 2,
                                 op_r(SRC_P), op_w(SRC_ND)));
      program_add(tran_word_elem(ORDER_DOWN, BG_SOLID, BGM_FIXED, 0, INTRA_UNRESTRICTED, 1'b0, 2,
                                 op_r(SRC_D), op_w(SRC_D)));
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_FIXED, 1, INTRA_UNRESTRICTED, 1'b1, 2,
                                 op_r(SRC_ND), op_w(SRC_P)));
      program_add(end_elem());
      return "interleaved types hold not D of set 4 and the next element reads solid D";
    end
    2: begin
      element = 8;
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_FIXED, 1, INTRA_UNRESTRICTED, 1'b1, 2,
                                 op_r(SRC_P), op_w(SRC_ND)));
      program_add(tran_march(ORDER_DOWN, 2, op_r(SRC_D), op_w(SRC_D)));
      program_add(end_elem());
      return "sub-array types hold not D of set 4 and the next element reads solid D";
    end
    3: begin
      program_add(tran_word_elem(ORDER_UP, BG_CHECKER, BGM_FIXED, 0, INTRA_ALL, 1'b0, 2,
                                 op_r(SRC_P), op_w(SRC_ND)));
      program_add(tran_word_elem(ORDER_DOWN, BG_CHECKER, BGM_FIXED, 0, INTRA_ALL, 1'b0, 2,
                                 op_r(SRC_ND), op_w(SRC_D)));
      program_add(end_elem());
      return "checkerboard element pair after solid D";
    end
    4: begin
      program_add(tran_word_loop(tran_word_elem(ORDER_EITHER, BG_UCFST, BGM_LOOP, 0,
                                                INTRA_UNRESTRICTED, 1'b0, 3, op_r(SRC_D),
                                                op_w(SRC_ND), op_r(SRC_ND)),
                                 1'b1, 1'b1, LOOP_LOG2B, 1));
      program_add(end_elem());
      return "loop body leaves not D of level i and reads level i + 1 next";
    end
    5: begin
      element = 8;
      program_add(tran_word_loop(tran_word_elem(ORDER_UP, BG_UCFST, BGM_LOOP, 1, INTRA_UNRESTRICTED,
                                                1'b0, 2, op_r(SRC_P), op_w(SRC_ND)),
                                 1'b1, 1'b0, LOOP_LOG2B, 1));
      program_add(tran_word_loop(tran_word_elem(ORDER_DOWN, BG_UCFST, BGM_LOOP, 1, INTRA_RESTRICTED,
                                                1'b0, 2, op_r(SRC_ND), op_w(SRC_D)),
                                 1'b0, 1'b1));
      program_add(end_elem());
      return "loop wrap broken for interleaved types only";
    end
    6: begin
      program_add(tran_word_loop(tran_word_elem(ORDER_EITHER, BG_UCFST, BGM_LOOP, 1,
                                                INTRA_UNRESTRICTED, 1'b0, 5, op_r(SRC_D),
                                                op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_D),
                                                op_r(SRC_D)),
                                 1'b1, 1'b1, LOOP_LOG2B, 1));
      program_add(end_elem());
      return "first loop iteration reads level 1 after solid D";
    end
    7: begin
      program_add(tran_word_loop(tran_word_level(BG_UCFST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                                 LOOP_LOG2B, 0));
      program_add(end_elem());
      return "set 4 loop ending on level ceil(log2 B), which depends on the type";
    end
    8: begin
      program_add(tran_word_loop(tran_word_level(BG_CCFST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                                 LOOP_LOG2B, 1));
      program_add(end_elem());
      return "set 7 loop under count mode 1";
    end
    9: begin
      element = 8;
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_FIXED, 1, INTRA_ALL, 1'b0, 2,
                                 op_r(SRC_P), op_w(SRC_ND)));
      program_add(end_elem());
      return "END with every type at not D of set 4";
    end
    10: begin
      element = 8;
      program_add(tran_word_elem(ORDER_UP, BG_RCFST, BGM_FIXED, 1, INTRA_RESTRICTED, 1'b0, 3,
                                 op_r(SRC_P), op_w(SRC_ND), op_r(SRC_ND)));
      program_add(end_elem());
      return "END with adjacent types at not D of set 5";
    end
    11: begin
      element = 8;
      program_add(tran_word_loop(tran_word_level(BG_CRCFST, 1, INTRA_RESTRICTED), 1'b1, 1'b1,
                                 LOOP_FIXED, 3));
      program_add(end_elem());
      return "END after a count-mode-0 loop on set 6 leaves level 3";
    end
    12: begin
      element = 8;
      program_add(tran_word_ucf_loop());
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_LAST, 0, INTRA_UNRESTRICTED, 1'b0, 1,
                                 op_r(SRC_D)));
      program_elems[program_length-1].loop_mode  = LOOP_LOG2B;
      program_elems[program_length-1].loop_count = 8'd1;
      program_add(end_elem());
      return "index mode 2 after select 14's loop";
    end
    13: begin
      element = 0;
      program_elems[0].loop_begin = 1'b1;
      program_elems[0].loop_end   = 1'b1;
      program_elems[0].loop_count = 8'd1;
      program_add(end_elem());
      return "signature element in a loop";
    end
    14: begin
      element = 1;
      program_elems[1].bg_set = BG_UCFST;
      program_add(end_elem());
      return "signature element on set 4";
    end
    15: begin
      program_add(tran_word_ucf_loop());
      program_elems[program_length-1].complement = 1'b1;
      program_add(end_elem());
      return "select 14's loop element with complement";
    end
    16: begin
      program_add(tran_word_loop(tran_word_level(BG_RCFST, 1, INTRA_RESTRICTED), 1'b1, 1'b1,
                                 LOOP_LOG2B, 2));
      program_add(end_elem());
      return "set 5 loop under count mode 1, past the set's range on every width";
    end
    default: begin
      program_add(tran_word_loop(tran_word_level(BG_CCFST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                                 LOOP_B, 0));
      program_add(end_elem());
      return "set 7 loop under count mode 2 with index plus count 1";
    end
  endcase
endfunction

// Each refused form through the program RAM: PROG_ERR from the model and at the top, nothing
// launched, the content untouched. Select 12 and 14 in RAM form must be accepted by the model.
task automatic test_tran_word_refused(input int seed);
  string what;
  power_up();
  tran_content_seed = seed * 1000 + 7;
  for (int form = 0; form < TRAN_WORD_REFUSED; form++) begin
    int element;
    what = tran_word_refused_program(form, element);
    tran_refusal(0, 1'b1, 1'b1, 1'b0, tran_mems(), 32'h01, $sformatf("word form %0d, %s", form, what));
    void'(tran_model_error(0, 1'b1, 1'b1, 1'b0, tran_mems()));
    if (cmb_model_refused_element() != element) begin
      fail($sformatf("word form %0d, %s: the model refuses element %0d, the form breaks its rule at %0d",
                     form, what, cmb_model_refused_element(), element));
    end
  end

  tran_word_base();
  program_add(end_elem());
  if (tran_model_error(0, 1'b1, 1'b1, 1'b0, tran_mems()) != 0) fail("model refuses select 12 from RAM");
  tran_word_base();
  program_add(tran_word_ucf_loop());
  program_add(end_elem());
  if (tran_model_error(0, 1'b1, 1'b1, 1'b0, tran_mems()) != 0) fail("model refuses select 14 from RAM");
endtask

// Word-oriented user programs that the check accepts, each run against the model from
// fresh content and with the content kept
localparam int TRAN_WORD_ACCEPTED = 8;

function automatic string tran_word_accepted_program(input int form);
  tran_word_base();
  case (form)
    0: begin
      program_add(tran_word_ucf_loop());
      program_add(end_elem());
      return "select 14 from the program RAM";
    end
    1: begin
      program_add(tran_word_elem(ORDER_UP, BG_RCFST, BGM_FIXED, 1, INTRA_RESTRICTED, 1'b0, 3,
                                 op_r(SRC_P), op_w(SRC_ND), op_r(SRC_ND)));
      program_add(tran_word_elem(ORDER_DOWN, BG_RCFST, BGM_FIXED, 1, INTRA_RESTRICTED, 1'b0, 3,
                                 op_r(SRC_ND), op_w(SRC_P), op_r(SRC_P)));
      program_add(end_elem());
      return "fixed-index pair on set 5 (bits alternating within the word), adjacent types";
    end
    2: begin
      program_add(tran_word_elem(ORDER_UP, BG_UCFST, BGM_FIXED, 1, INTRA_ALL, 1'b0, 3,
                                 op_r(SRC_P), op_w(SRC_D), op_r(SRC_D)));
      program_add(tran_word_elem(ORDER_DOWN, BG_UCFST, BGM_FIXED, 1, INTRA_ALL, 1'b0, 5,
                                 op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND), op_w(SRC_P), op_r(SRC_P)));
      program_add(end_elem());
      return "fixed-index pair on set 4, every type";
    end
    3: begin
      program_add(tran_word_loop(tran_word_level(BG_CRCFST, 1, INTRA_RESTRICTED), 1'b1, 1'b1,
                                 LOOP_FIXED, 4));
      program_add(end_elem());
      return "loop over set 6, count mode 0, count 4, adjacent types";
    end
    4: begin
      program_add(tran_word_loop(tran_word_level(BG_CRCFST, 1, INTRA_RESTRICTED), 1'b1, 1'b1,
                                 LOOP_FIXED, 3));
      program_add(tran_word_elem(ORDER_EITHER, BG_CRCFST, BGM_FIXED, 4, INTRA_RESTRICTED, 1'b0, 3,
                                 op_r(SRC_P), op_w(SRC_D), op_r(SRC_D)));
      program_add(end_elem());
      return "loop over set 6, count mode 0, count 3, then level 3 back to solid";
    end
    5: begin
      program_add(tran_word_loop(tran_word_level(BG_CCFST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                                 LOOP_B, 1));
      program_add(end_elem());
      return "loop over set 7, count mode 2, count 1";
    end
    6: begin
      program_add(tran_word_loop(tran_word_level(BG_UCFDST, 1, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                                 LOOP_LOG2B, 1));
      program_add(end_elem());
      return "select 14's loop over set 8";
    end
    default: begin
      program_elems[2].bg_index = BG_INDEX_W'(1);
      program_elems[3].loop_begin = 1'b1;
      program_elems[4].loop_end   = 1'b1;
      program_elems[3].loop_count = 8'd2;
      program_add(end_elem());
      return "solid index 1 and a two-element loop over solid data";
    end
  endcase
endfunction

task automatic test_tran_word_accepted(input int seed);
  power_up();
  for (int form = 0; form < TRAN_WORD_ACCEPTED; form++) begin
    string what;
    what = tran_word_accepted_program(form);
    if (tran_model_error(0, 1'b0, 1'b0, 1'b0, tran_srams()) != 0) begin
      fail($sformatf("accepted form %0d: model refuses it with TRANSPARENT clear", form));
    end
    tran_model_setup(0, seed * 17 + form);
    tran_run(0, tran_mems(), diag_mode_e'(form % 3), '0, $sformatf("accepted form %0d, %s", form, what));
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (tran_mems()[m] && cmb_model_fail(m) != 0) begin
        fail($sformatf("accepted form %0d: model fails fault-free mem %0d", form, m));
      end
    end
  end
endtask

// Random word-oriented programs: blocks that leave solid data for a level of a set and come
// back, as element pairs or loops, and now and then one field changed so that the check sees
// a near miss. The top must give the model's verdict, and every accepted program runs.
function automatic order_e tran_random_order();
  return order_e'($urandom_range(2));
endfunction

function automatic bg_set_e tran_random_set();
  bg_set_e sets [6];
  sets = '{BG_UCFST, BG_RCFST, BG_CRCFST, BG_CCFST, BG_UCFDST, BG_CRCFDST};
  return sets[$urandom_range(5)];
endfunction

// Highest level of a set whose pattern is not all zero at every width of tb_tran, for the
// count-mode-0 loops
function automatic int tran_set_range(input bg_set_e set);
  case (set)
    BG_RCFST:             return 1;
    BG_CRCFST, BG_CRCFDST: return 3;
    default:              return 0;
  endcase
endfunction

// One block: a fixed-index pair, a loop with one or two body elements, or a solid pair
function automatic void tran_random_block();
  bg_set_e set;
  intra_e  intra;
  bit      invert;
  bit      verify;
  src_e    level;
  intra  = intra_e'($urandom_range(2));
  invert = intra != INTRA_ALL && $urandom_range(3) == 0;
  verify = $urandom_range(1);
  set    = tran_random_set();
  level  = $urandom_range(1) ? SRC_D : SRC_ND;
  case ($urandom_range(3))
    0: begin
      program_add(tran_word_elem(tran_random_order(), set, BGM_FIXED, 1, intra, invert, 2 + verify,
                                 op_r(SRC_P), op_w(level), op_r(level)));
      program_add(tran_word_elem(tran_random_order(), set, BGM_FIXED, 1, intra, invert, 2 + verify,
                                 op_r(level), op_w(SRC_P), op_r(SRC_P)));
    end
    1, 2: begin
      loop_mode_e mode;
      int         count;
      bit         closing;
      closing = 1'b0;
      case (set)
        BG_UCFST, BG_UCFDST: begin
          mode  = LOOP_LOG2B;
          count = 1 + $urandom_range(1);
        end
        BG_CCFST: begin
          mode  = LOOP_B;
          count = 1;
        end
        default: begin
          mode    = LOOP_FIXED;
          count   = 1 + $urandom_range(tran_set_range(set) + 1);
          closing = count <= tran_set_range(set);
        end
      endcase
      if ($urandom_range(1)) begin
        program_add(tran_word_loop(tran_word_level(set, 1, intra, invert), 1'b1, 1'b1, mode, count));
      end else begin
        program_add(tran_word_loop(tran_word_elem(tran_random_order(), set, BGM_LOOP, 1, intra, invert,
                                                  2, op_r(SRC_P), op_w(SRC_ND)),
                                   1'b1, 1'b0, mode, count));
        program_add(tran_word_loop(tran_word_elem(tran_random_order(), set, BGM_LOOP, 1, intra, invert,
                                                  2 + verify, op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)),
                                   1'b0, 1'b1));
      end
      // A count-mode-0 loop that stops inside the set's range leaves its last level, which
      // elements at the next fixed indices walk up past the range and so back to solid data
      if (closing) begin
        for (int index = 1 + count; index <= tran_set_range(set) + 1; index++) begin
          program_add(tran_word_elem(tran_random_order(), set, BGM_FIXED, index, intra, invert,
                                     2 + verify, op_r(SRC_P), op_w(SRC_D), op_r(SRC_D)));
        end
      end
    end
    default: begin
      program_add(tran_march(tran_random_order(), 2 + verify, op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
      program_add(tran_march(tran_random_order(), 2, op_r(SRC_ND), op_w(SRC_D)));
    end
  endcase
endfunction

// Changes one field of one march element after the signature elements
function automatic string tran_random_mutation();
  int element;
  int op;
  element = 2 + $urandom_range(program_length - 3);
  case ($urandom_range(4))
    0: begin
      program_elems[element].ops[0].src = src_e'($urandom_range(3));
      return $sformatf("element %0d first op source %0d", element, program_elems[element].ops[0].src);
    end
    1: begin
      op = $urandom_range(int'(program_elems[element].op_count) - 1);
      program_elems[element].ops[op].src = src_e'($urandom_range(3));
      return $sformatf("element %0d op %0d source %0d", element, op, program_elems[element].ops[op].src);
    end
    2: begin
      program_elems[element].bg_index = program_elems[element].bg_index + BG_INDEX_W'(1);
      return $sformatf("element %0d index %0d", element, program_elems[element].bg_index);
    end
    3: begin
      program_elems[element].intra = intra_e'($urandom_range(2));
      return $sformatf("element %0d class %0d", element, program_elems[element].intra);
    end
    default: begin
      program_elems[element].bg_set = tran_random_set();
      return $sformatf("element %0d set %0d", element, program_elems[element].bg_set);
    end
  endcase
endfunction

task automatic test_tran_word_random(input int seed);
  int trials;
  int accepted;
  int refused;
  if (!$value$plusargs("TRIALS=%d", trials)) trials = 24;
  power_up();
  void'($urandom(seed * 7919));
  tran_content_seed = seed * 1000 + 500;
  accepted = 0;
  refused  = 0;
  for (int trial = 0; trial < trials; trial++) begin
    string what;
    string change;
    int    model_errors;
    program_clear();
    program_add(tran_sig(ORDER_UP));
    program_add(tran_sig(ORDER_DOWN));
    for (int block = 1 + $urandom_range(2); block > 0; block--) tran_random_block();
    change = "";
    if ($urandom_range(2) == 0) change = tran_random_mutation();
    program_add(end_elem());
    what = $sformatf("random program %0d, %0d elements", trial, program_length);
    if (change != "") what = {what, ", ", change};

    // Unchanged programs keep to the pattern rules, so both verdicts come only from changes
    model_errors = tran_model_error(0, 1'b1, 1'b1, 1'b0, tran_mems());
    if (model_errors != 0 && change == "") begin
      fail($sformatf("%s: the model refuses an unchanged program at element %0d", what,
                     cmb_model_refused_element()));
    end
    if (model_errors != 0) begin
      refused++;
      $display("%s: refused at element %0d", what, cmb_model_refused_element());
      tran_refusal(0, 1'b1, 1'b1, 1'b0, tran_mems(), 32'(model_errors), what);
    end else begin
      accepted++;
      // A changed source can make a compared read of a fault-free memory fail, which the
      // monitors take only from a memory marked faulty. Gaps are checked as minimums, since a
      // run of passes that a small type sits out costs fetch cycles that the model leaves out
      // (doc/known_issues.rst).
      tran_model_setup(0, seed * 31 + trial);
      if (change == "") tran_run(0, tran_mems(), diag_mode_e'(trial % 3), '0, what, 1'b1, 1'b0);
      else tran_run(0, tran_mems(), DIAG_GONOGO, tran_srams(), what, 1'b1, 1'b0);
    end
  end
  $display("random programs: %0d accepted, %0d refused", accepted, refused);
  if (accepted == 0 || refused == 0) fail("random programs: both verdicts expected");
endtask

`CMB_TEST("tran_word_clean",         test_tran_word_clean(test_seed))
`CMB_TEST("tran_word_faults_gonogo", test_tran_word_faults(DIAG_GONOGO, test_seed))
`CMB_TEST("tran_word_faults_first",  test_tran_word_faults(DIAG_FIRST_FAIL, test_seed))
`CMB_TEST("tran_word_faults_full",   test_tran_word_faults(DIAG_FULL_LOG, test_seed))
`CMB_TEST("tran_word_stuck",         test_tran_stuck_addresses(int'(PROG_TRANS_UCF), test_seed))
`CMB_TEST("tran_word_log_full",      test_tran_log_full(int'(PROG_TRANS_UCF), test_seed))
`CMB_TEST("tran_word_refused",       test_tran_word_refused(test_seed))
`CMB_TEST("tran_word_random",        test_tran_word_random(test_seed))
`CMB_TEST("tran_word_accepted",      test_tran_word_accepted(test_seed))
