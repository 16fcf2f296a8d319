// Refused transparent programs and modes, on tb_tran

// Each refused program form, with TRANSPARENT and INFIELD set: PROG_ERR and nothing else
function automatic string tran_refused_program(input int form);
  tran_base_program();
  case (form)
    0: begin
      program_elems[2].loop_begin = 1'b1;
      program_elems[2].loop_end   = 1'b1;
      program_elems[2].loop_count = 8'd1;
      return "one-element loop";
    end
    1: begin
      program_elems[2].loop_begin = 1'b1;
      program_elems[3].loop_end   = 1'b1;
      program_elems[2].loop_count = 8'd1;
      return "loop over two elements";
    end
    2: begin
      program_elems[2].ops[1] = op_w(SRC_P);
      return "write of P";
    end
    3: begin
      program_elems[3].ops[2] = op_r(SRC_NP);
      return "verify read of not P";
    end
    4: begin
      program_elems[2].ops[1] = op_w(SRC_ND, 1'b0, 1'b1);
      return "byte-mask flag";
    end
    5: begin
      program_elems[2].bg_set = BG_CHECKER;
      return "checkerboard background";
    end
    6: begin
      program_elems[3].bg_mode = BGM_LAST;
      return "index mode last";
    end
    7: begin
      program_elems[2].bg_index = BG_INDEX_W'(1);
      return "index 1";
    end
    8: begin
      program_elems[2].intra = INTRA_UNRESTRICTED;
      return "intra-word class";
    end
    9: begin
      program_elems[3].intra_invert = 1'b1;
      return "class invert on the last element";
    end
    10: begin
      program_elems[2].complement = 1'b1;
      return "complement";
    end
    11: begin
      program_elems[3].pair = PAIR_COL_NEXT;
      return "pair field";
    end
    12: begin
      program_elems[3].walk = WALK_FAST_ROW;
      return "walk of a march element differs";
    end
    13: begin
      program_elems[2].walk = WALK_FAST_ROW;
      program_elems[3].walk = WALK_FAST_ROW;
      return "walk differs from the signature elements";
    end
    14: begin
      program_elems[5] = end_elem();
      program_elems[4] = program_elems[3];
      program_elems[3] = tran_sig(ORDER_UP);
      program_length   = 6;
      return "signature element after a march element";
    end
    15: begin
      program_elems[1] = tran_sig(ORDER_DOWN, SRC_ND);
      return "signature element reading not D";
    end
    16: begin
      program_elems[1] = tran_sig(ORDER_UP);
      return "down element without a down signature element";
    end
    17: begin
      program_elems[0] = tran_sig(ORDER_DOWN);
      program_elems[2].order = ORDER_EITHER;
      program_elems[3].order = ORDER_DOWN;
      return "either element without an up signature element";
    end
    18: begin
      program_elems[2] = tran_march(ORDER_UP, 2, op_w(SRC_ND), op_r(SRC_ND));
      return "first op a write";
    end
    19: begin
      program_elems[3].ops[0] = op_r(SRC_D);
      return "first read of D after an element that left not D";
    end
    default: begin
      program_elems[3] = end_elem();
      program_elems[4] = '0;
      program_length   = 4;
      return "END with the polarity at not D";
    end
  endcase
endfunction

localparam int TRAN_REFUSED_FORMS = 21;

// A START that must be refused: the ERROR bits given, IRQ_STATUS.ERROR and irq, no DONE,
// no SESSIONS, and no request, macro take-over or op at any memory
task automatic tran_expect_refused(input logic [31:0] errors, input logic [NUM_MEMS-1:0] enables,
                                   input string what);
  logic [31:0] status;
  logic [31:0] data;
  tran_clear();
  tran_activity = '0;
  reg_write(REG_CTRL, CMD_START);
  repeat (200) @(posedge clk);
  reg_read(REG_STATUS, status);
  reg_read(REG_ERROR, data);
  if (data !== errors) fail($sformatf("%s: ERROR %h, expected %h", what, data, errors));
  if (status[ST_BUSY] !== 1'b0 || status[ST_DONE] !== 1'b0 || status[ST_ERROR] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h, expected ERROR without BUSY or DONE", what, status));
  end
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h5, {what, ": IRQ_STATUS"});
  if (irq !== 1'b1) fail($sformatf("%s: irq low with IRQ_STATUS.ERROR set", what));
  reg_expect(REG_SESSIONS, 32'h0, '1, {what, ": SESSIONS"});
  reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
  if (tran_activity != '0) fail($sformatf("%s: macro side active at memories %b", what, tran_activity));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != 0) fail($sformatf("%s: mem %0d issued %0d ops", what, m, op_seen[m]));
  end
  content_check(enables, '0, what);

  // A START that ran anyway is stopped, so that the next case starts from idle
  if (status[ST_BUSY] === 1'b1) begin
    reg_write(REG_CTRL, CMD_ABORT);
    wait_status(ST_DONE, 1'b1, 100000, status, 20);
  end
  tran_clear();
endtask

// Model reset with the memories and the program, no ROM content
function automatic void model_setup_quiet(input int prog_sel);
  cmb_model_reset();
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_add_memory(m, int'(type_of(m)));
  if (prog_sel == 0) begin
    for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
      for (int w = 0; w < ELEM_WORDS; w++) cmb_model_set_program_word(e, w, program_word(e, w));
    end
  end
  cmb_model_select_program(prog_sel);
endfunction

// Model START errors for a mode and a set of enabled memories
function automatic int tran_model_error(input int prog_sel, input bit transparent,
                                        input bit infield, input bit repair,
                                        input logic [NUM_MEMS-1:0] enables);
  model_setup_quiet(prog_sel);
  cmb_model_set_transparent(int'(transparent));
  cmb_model_set_infield(int'(infield));
  cmb_model_set_repair_mode(int'(repair), 3);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(16'hFFFF);
  return cmb_model_start_error();
endfunction


// One refused START against the model and the specification's error bits
int tran_content_seed = 1;

task automatic tran_refusal(input int prog_sel, input bit transparent, input bit infield,
                            input bit repair, input logic [NUM_MEMS-1:0] enables,
                            input logic [31:0] errors, input string what);
  int model_errors;
  model_errors = tran_model_error(prog_sel, transparent, infield, repair, enables);
  content_seed(tran_content_seed++);
  if (model_errors != int'(errors)) begin
    fail($sformatf("%s: model gives START errors %h, the spec %h", what, model_errors, errors));
  end
  cmb_model_predict();
  predict_and_arm('0, 1'b0);
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode_bits(transparent, infield, repair, DIAG_FIRST_FAIL));
  tb_repair_mode = repair;
  tran_expect_refused(errors, enables, what);
  tb_repair_mode = 1'b0;
endtask

// Refused program forms and mode combinations, the random start content of each SRAM
// untouched afterwards; then the base program and INFIELD alone with March C- run
task automatic test_tran_refused(input int seed);
  string what;
  logic [NUM_MEMS-1:0] capable;
  logic [NUM_MEMS-1:0] with_plain;
  power_up();
  capable = tran_mems();
  tran_content_seed = seed * 1000;

  for (int form = 0; form < TRAN_REFUSED_FORMS; form++) begin
    what = tran_refused_program(form);
    // The pattern rules accept a two-element loop over solid data, a verify read that
    // the check does not follow, and solid data at index 1
    if (form inside {1, 3, 7}) begin
      if (tran_model_error(0, 1'b1, 1'b1, 1'b0, capable) != 0) begin
        fail($sformatf("program form %0d, %s: the model refuses it", form, what));
      end
      continue;
    end
    tran_refusal(0, 1'b1, 1'b1, 1'b0, capable, 32'h01, $sformatf("program form %0d, %s", form, what));
  end

  // The transparent rules apply only with TRANSPARENT set
  what = tran_refused_program(5);
  if (tran_model_error(0, 1'b0, 1'b0, 1'b0, capable) != 0) begin
    fail("model refuses a checkerboard element with TRANSPARENT clear");
  end

  // Modes
  with_plain = capable;
  for (int m = 0; m < NUM_MEMS; m++) if (!is_rom(type_of(m)) && !is_transparent(type_of(m))) with_plain[m] = 1'b1;
  tran_refusal(int'(PROG_TRANS_CM), 1'b1, 1'b0, 1'b1, capable, 32'h40, "REPAIR_MODE with TRANSPARENT");
  tran_refusal(int'(PROG_MARCH_CM), 1'b0, 1'b1, 1'b1, capable, 32'h40, "REPAIR_MODE with INFIELD");
  tran_refusal(int'(PROG_TRANS_LR), 1'b1, 1'b1, 1'b1, capable, 32'h40, "REPAIR_MODE with both");
  tran_refusal(int'(PROG_TRANS_CM), 1'b0, 1'b1, 1'b0, capable, 32'h40, "select 12 with INFIELD alone");
  tran_refusal(int'(PROG_TRANS_LR), 1'b0, 1'b0, 1'b0, capable, 32'h40, "select 13 with neither bit");
  tran_refusal(int'(PROG_TRANS_CM), 1'b0, 1'b0, 1'b0, capable, 32'h40, "select 12 with neither bit");
  for (int m = 0; m < NUM_MEMS; m++) begin
    logic [NUM_MEMS-1:0] enables;
    if (is_rom(type_of(m)) || is_transparent(type_of(m))) continue;
    enables    = capable;
    enables[m] = 1'b1;
    tran_refusal(int'(PROG_TRANS_CM), 1'b1, 1'b1, 1'b0, enables, 32'h40,
                 $sformatf("select 12 with mem %0d (not transparent-capable) enabled", m));
    tran_refusal(int'(PROG_TRANS_LR), 1'b1, 1'b0, 1'b0, NUM_MEMS'(1) << m, 32'h40,
                 $sformatf("select 13 with only mem %0d enabled", m));
  end
  what = tran_refused_program(19);
  tran_refusal(0, 1'b1, 1'b1, 1'b1, capable, 32'h41, {"REPAIR_MODE and ", what});
  tran_refusal(int'(PROG_TRANS_CM), 1'b1, 1'b1, 1'b0, with_plain, 32'h40,
               "select 12 with every memory enabled");

  // The base program runs and leaves the content as it was
  tran_base_program();
  tran_model_setup(0, seed + 1);
  tran_run(0, capable, DIAG_FIRST_FAIL, '0, "base program");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after the base program");

  // INFIELD alone with an ordinary program: a destructive run with the handshake
  reg_write(REG_MODE, tran_mode_bits(1'b0, 1'b1, 1'b0, DIAG_GONOGO));
  model_setup(int'(PROG_MARCH_CM));
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  run_full(int'(PROG_MARCH_CM), with_plain, 1'b0, "March C- with INFIELD alone");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after March C- with INFIELD");
endtask

`CMB_TEST("tran_refused",        test_tran_refused(test_seed))
