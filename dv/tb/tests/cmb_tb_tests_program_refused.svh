// Programs that START must refuse, each the program just run with one rule of
// the program check broken

// March elements up to END, and the places at which no loop is open
function automatic void program_places(output int marches[$], output int outside[$]);
  bit in_loop;
  int last;
  marches.delete();
  outside.delete();
  in_loop = 1'b0;
  last    = end_index();
  for (int e = 0; e <= last; e++) begin
    element_bits_t bits;
    bits = element_of(e);
    if (!in_loop) outside.push_back(e);
    if (get_field(bits, F_KIND, 2) != 0) continue;
    marches.push_back(e);
    if (bits[F_LOOP_BEGIN] && !in_loop) in_loop = 1'b1;
    if (bits[F_LOOP_END]) in_loop = 1'b0;
  end
endfunction

// Returns the rule broken, or "" when the program leaves no room for it
function automatic string break_rule(input int rule, output int prog_sel);
  int            marches[$];
  int            outside[$];
  int            e;
  element_bits_t bits;
  prog_sel = 0;
  program_places(marches, outside);
  case (rule)
    0: begin
      for (e = end_index(); e < PROG_RAM_ELEMS; e++) begin
        set_element(e, ($urandom_range(3) == 0) ? random_delay() : random_march(1'b0));
      end
      program_length = PROG_RAM_ELEMS;
      return "no END in the program RAM";
    end
    1: begin
      e = $urandom_range(end_index());
      bits = element_of(e);
      put_field(bits, F_KIND, 2, 3);
      set_element(e, bits);
      return $sformatf("reserved kind in element %0d", e);
    end
    2: begin
      int    field;
      string names[4];
      e     = marches[$urandom_range(marches.size() - 1)];
      bits  = element_of(e);
      field = $urandom_range(3);
      case (field)
        0: put_field(bits, F_ORDER, 2, 3);
        1: put_field(bits, F_BG_MODE, 2, 3);
        2: put_field(bits, F_CLASS, 2, 3);
        default: put_field(bits, F_LOOP_MODE, 2, 3);
      endcase
      set_element(e, bits);
      names = '{"order", "index mode", "intra-word class", "count mode"};
      return $sformatf("reserved %s in march element %0d", names[field], e);
    end
    3: begin
      e = marches[$urandom_range(marches.size() - 1)];
      bits = element_of(e);
      put_field(bits, F_BG_SET, 4, $urandom_range(10, 15));
      set_element(e, bits);
      return $sformatf("background set %0d in element %0d", get_field(bits, F_BG_SET, 4), e);
    end
    4: begin
      e = marches[$urandom_range(marches.size() - 1)];
      bits = element_of(e);
      put_field(bits, F_OP_COUNT, 4, $urandom_range(1) ? 0 : $urandom_range(9, 15));
      set_element(e, bits);
      return $sformatf("op count %0d in element %0d", get_field(bits, F_OP_COUNT, 4), e);
    end
    5: begin
      if (end_index() >= PROG_RAM_ELEMS - 1) return "";
      e = outside[$urandom_range(outside.size() - 1)];
      bits = random_march(1'b0);
      bits[F_LOOP_END] = 1'b1;
      insert_element(e, bits);
      return $sformatf("loop end without a loop in element %0d", e);
    end
    6: begin
      int second;
      if (end_index() >= PROG_RAM_ELEMS - 3) return "";
      e = outside[$urandom_range(outside.size() - 1)];
      bits = random_march(1'b0);
      bits[F_LOOP_BEGIN] = 1'b1;
      put_field(bits, F_LOOP_MODE, 2, 0);
      put_field(bits, F_LOOP_COUNT, 8, 2);
      insert_element(e, bits);
      second = e + 1;
      if ($urandom_range(1)) begin
        insert_element(second, random_delay());
        second++;
      end
      bits = random_march(1'b0);
      bits[F_LOOP_BEGIN] = 1'b1;
      bits[F_LOOP_END]   = $urandom_range(1);
      put_field(bits, F_LOOP_MODE, 2, 0);
      put_field(bits, F_LOOP_COUNT, 8, 1);
      insert_element(second, bits);
      return $sformatf("loop begin in element %0d inside the loop of element %0d", second, e);
    end
    7: begin
      int delays;
      // A loop opened and never closed before END; the delays in between
      // carry loop end marks, which do not count on a delay
      e = outside[$urandom_range(outside.size() - 1)];
      if (e > PROG_RAM_ELEMS - 4) return "";
      bits = random_march(1'b0);
      bits[F_LOOP_BEGIN] = 1'b1;
      put_field(bits, F_LOOP_MODE, 2, 0);
      put_field(bits, F_LOOP_COUNT, 8, 1);
      set_element(e, bits);
      delays = $urandom_range(2);
      for (int d = 0; d < delays; d++) begin
        e++;
        bits = random_delay();
        bits[F_LOOP_END] = 1'b1;
        set_element(e, bits);
      end
      set_element(e + 1, random_end());
      if (program_length < e + 2) program_length = e + 2;
      return $sformatf("END in element %0d inside an open loop", e + 1);
    end
    8: begin
      e = outside[$urandom_range(outside.size() - 1)];
      if (end_index() >= PROG_RAM_ELEMS - 1) return "";
      bits = random_march(1'b0);
      bits[F_LOOP_BEGIN] = 1'b1;
      bits[F_LOOP_END]   = 1'b1;
      put_field(bits, F_LOOP_MODE, 2, 0);
      put_field(bits, F_LOOP_COUNT, 8, 0);
      insert_element(e, bits);
      return $sformatf("fixed loop count 0 in element %0d", e);
    end
    default: begin
      prog_sel = $urandom_range(int'(PROG_SEL_MAX) + 1, 15);
      return $sformatf("program select %0d", prog_sel);
    end
  endcase
endfunction

task automatic random_refusal(input int number);
  int    rule;
  int    prog_sel;
  string what;
  what = "";
  for (int tries = 0; tries < 10 && what == ""; tries++) begin
    rule = $urandom_range(9);
    what = break_rule(rule, prog_sel);
  end
  if (what == "") return;
  what = $sformatf("refusal %0d: %s", number, what);
  model_setup(prog_sel);
  if (cmb_model_check_program() == 0) begin
    print_program(what);
    fail($sformatf("%s: model accepts the program", what));
    return;
  end
  print_program(what);
  predict_and_arm('0, 1'b0);
  host_program(0);
  if (prog_sel != 0) reg_write(REG_PROG_SEL, 32'(prog_sel));
  expect_start_error(ERR_PROG, what);
endtask

// Random programs with a refused variant of each, the first by JTAG
