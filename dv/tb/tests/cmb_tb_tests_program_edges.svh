// User programs at the limits of the element format, against the model

function automatic element_bits_t edge_march(input int order, input int set, input int mode,
                                             input int index, input int count, input int op0,
                                             input int op1 = 0, input int op2 = 0,
                                             input int op3 = 0, input int op4 = 0,
                                             input int op5 = 0, input int op6 = 0,
                                             input int op7 = 0);
  element_bits_t bits;
  int            ops[MAX_OPS];
  bits = '0;
  ops  = '{op0, op1, op2, op3, op4, op5, op6, op7};
  put_field(bits, F_ORDER, 2, order);
  put_field(bits, F_OP_COUNT, 4, count);
  put_field(bits, F_BG_SET, 4, set);
  put_field(bits, F_BG_MODE, 2, mode);
  put_field(bits, F_BG_INDEX, 10, index);
  for (int k = 0; k < count; k++) put_field(bits, F_OPS + 5 * k, 5, ops[k]);
  return bits;
endfunction

function automatic element_bits_t edge_loop(input element_bits_t bits, input bit begin_mark,
                                            input bit end_mark, input int mode, input int count);
  bits[F_LOOP_BEGIN] = begin_mark;
  bits[F_LOOP_END]   = end_mark;
  put_field(bits, F_LOOP_MODE, 2, mode);
  put_field(bits, F_LOOP_COUNT, 8, count);
  return bits;
endfunction

function automatic element_bits_t edge_delay(input int count, input int shift);
  element_bits_t bits;
  bits = '0;
  put_field(bits, F_KIND, 2, 1);
  put_field(bits, F_DELAY_COUNT, 24, count);
  put_field(bits, F_DELAY_SHIFT, 4, shift);
  return bits;
endfunction

// Op encodings: write bit, data source, hammer and byte-mask flags
localparam int OP_WD = 1, OP_WND = 3, OP_WP = 5, OP_WNP = 7, OP_RD = 0, OP_RND = 2, OP_RP = 4;
localparam int OP_RNP = 6;
localparam int OP_HAMMER = 8;

task automatic edge_run(input string what, input bit faulty = 1'b0);
  model_setup(0);
  if (cmb_model_check_program() != 0) begin
    print_program(what);
    fail($sformatf("%s: model refuses the program", what));
    return;
  end
  program_run({what, " (edge"}, ALL_MEMS, faulty, 1'b0);
endtask

task automatic test_program_edges(input int seed);
  element_bits_t bits;
  bit            polarity;
  void'($urandom(seed));
  power_up();

  // Last-level index outside a loop from the element's own count: fixed 0
  // (index -1), ceil(log2 B) and B
  program_clear();
  for (int mode = 0; mode < 3; mode++) begin
    bits = edge_march(mode % 2, 7, 2, 0, 4, OP_WD, OP_RD, OP_RP, OP_WNP);
    program_add(elem_t'(edge_loop(bits, 1'b0, 1'b0, mode, 0)));
    bits = edge_march(0, 8, 2, 0, 3, OP_WND, OP_RND, OP_RNP);
    program_add(elem_t'(edge_loop(bits, 1'b0, 1'b0, mode, 1)));
  end
  program_add(elem_t'(random_end()));
  edge_run("last level outside a loop");

  // The longest fixed loop, with the iteration in every record
  program_clear();
  program_add(elem_t'(edge_march(0, 0, 0, 0, 1, OP_WD)));
  bits = edge_march(1, 7, 1, 0, 2, OP_WD, OP_RD);
  program_add(elem_t'(edge_loop(bits, 1'b1, 1'b1, 0, 255)));
  program_add(elem_t'(random_end()));
  edge_run("loop count 255", 1'b1);

  // The longest hammer, on every op of an element of eight
  program_clear();
  bits = edge_march(0, 1, 0, 0, 8, OP_WD | OP_HAMMER, OP_RD | OP_HAMMER, OP_WND | OP_HAMMER,
                                  OP_RND | OP_HAMMER, OP_WD | OP_HAMMER, OP_RD | OP_HAMMER,
                                  OP_WND | OP_HAMMER, OP_RND | OP_HAMMER);
  put_field(bits, F_HAMMER, 8, 24);
  program_add(elem_t'(bits));
  bits = edge_march(1, 2, 0, 0, 2, OP_WD, OP_RD | OP_HAMMER);
  put_field(bits, F_HAMMER, 8, 255);
  program_add(elem_t'(bits));
  program_add(elem_t'(random_end()));
  edge_run("hammer counts 24 and 255", 1'b1);

  // Delays of zero cycles (count 0, with and without a shift), one of 2^15
  // and the longest count unshifted, in and out of a loop
  program_clear();
  program_add(elem_t'(edge_march(0, 3, 0, 0, 1, OP_WD)));
  program_add(elem_t'(edge_delay(0, 0)));
  program_add(elem_t'(edge_delay(0, 9)));
  bits = edge_march(1, 3, 0, 0, 2, OP_RD, OP_WND);
  program_add(elem_t'(edge_loop(bits, 1'b1, 1'b0, 0, 2)));
  program_add(elem_t'(edge_delay(0, 15)));
  program_add(elem_t'(edge_delay(1, 0)));
  bits = edge_march(0, 3, 0, 0, 2, OP_RND, OP_WD);
  program_add(elem_t'(edge_loop(bits, 1'b0, 1'b1, 0, 0)));
  program_add(elem_t'(edge_delay(1, 15)));
  program_add(elem_t'(edge_march(0, 3, 0, 0, 1, OP_RD)));
  program_add(elem_t'(random_end()));
  edge_run("delays of 0, 1 and 32768 cycles", 1'b1);

  // Every element of the RAM in one loop, ceil(log2 B) plus 1 times, with
  // delays in the body carrying loop marks that do not count
  program_clear();
  bits = edge_march(0, 7, 1, 0, 2, OP_WD, OP_RD);
  program_add(elem_t'(edge_loop(bits, 1'b1, 1'b0, 1, 1)));
  polarity = 0;
  for (int e = 1; e < PROG_RAM_ELEMS - 2; e++) begin
    if (e % 5 == 0) begin
      bits = edge_delay(e, 0);
      bits[F_LOOP_BEGIN] = e % 2;
      bits[F_LOOP_END]   = !bits[F_LOOP_BEGIN];
    end else begin
      bits = polarity ? edge_march(e % 3, 7, 1, 0, 2, OP_RND, OP_WD) :
                        edge_march(e % 3, 7, 1, 0, 2, OP_RD, OP_WND);
      polarity = !polarity;
    end
    program_add(elem_t'(bits));
  end
  bits = edge_march(2, 7, 1, 0, 1, polarity ? OP_RND : OP_RD);
  program_add(elem_t'(edge_loop(bits, 1'b0, 1'b1, 0, 0)));
  program_add(elem_t'(random_end()));
  edge_run("one loop over the whole RAM", 1'b1);

  // Programs that issue nothing: END first, and delays only
  program_clear();
  program_add(elem_t'(random_end()));
  edge_run("END in element 0");
  program_clear();
  program_add(elem_t'(edge_delay(40, 1)));
  bits = edge_delay(3, 2);
  bits[F_LOOP_BEGIN] = 1'b1;
  program_add(elem_t'(bits));
  program_add(elem_t'(random_end()));
  edge_run("delays only");
endtask

// Loop index plus iteration past the 10-bit index field, on sets whose
// patterns depend on the index. Every j above a set's range is all zeros,
// 1025 included.
task automatic test_program_index_wrap(input int seed);
  element_bits_t bits;
  void'($urandom(seed));
  power_up();

  program_clear();
  bits = edge_march(0, 4, 1, 1023, 1, OP_WND);
  program_add(elem_t'(edge_loop(bits, 1'b1, 1'b1, 0, 3)));
  program_add(elem_t'(random_end()));
  edge_run("index 1023 in loop mode, three iterations");

  program_clear();
  bits = edge_march(0, 7, 1, 1022, 4, OP_WD, OP_RD, OP_WND, OP_RND);
  program_add(elem_t'(edge_loop(bits, 1'b1, 1'b0, 0, 5)));
  program_add(elem_t'(edge_march(1, 8, 1, 1021, 5, OP_WP, OP_RP, OP_WD, OP_RD, OP_RNP)));
  bits = edge_march(0, 4, 1, 1023, 3, OP_WND, OP_RND, OP_RP);
  program_add(elem_t'(edge_loop(bits, 1'b0, 1'b1, 0, 0)));
  program_add(elem_t'(random_end()));
  edge_run("indices 1021 to 1023 in loop mode, five iterations");
endtask

// PAUSE in a retention delay that is the last element. PAUSED must stay clear
// while the delay counts, as in any other delay. No op follows it, so the
// test then ends as usual.
task automatic test_program_pause_end(input int seed);
  localparam int Delay = 3000;
  localparam int PinLatency = 50;
  logic [31:0] status;
  logic [31:0] last;
  longint      delay_over;
  longint      paused_at;
  longint      done_at;
  bit          in_delay;
  void'($urandom(seed));
  power_up();
  program_clear();
  program_add(elem_t'(edge_march(0, 1, 0, 0, 1, OP_WD)));
  program_add(elem_t'(edge_march(1, 1, 0, 0, 1, OP_RD)));
  program_add(elem_t'(edge_delay(Delay, 0)));
  program_add(elem_t'(random_end()));
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);

  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) if (op_seen[m] != op_expected[m]) in_delay = 1'b0;
  end
  if (!in_delay) fail("memories never reached the final delay");
  delay_over = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (last_op_cycle[m] + Delay > delay_over) delay_over = last_op_cycle[m] + Delay;
  end
  repeat (100 + $urandom_range(400)) @(posedge clk);
  reg_write(REG_CTRL, CMD_PAUSE);
  $display("PAUSE at cycle %0d, last delay over at about cycle %0d", cycle, delay_over);

  // Every change of STATUS until DONE
  paused_at = -1;
  done_at   = -1;
  last      = '0;
  while (done_at < 0 && cycle < delay_over + 20000) begin
    repeat (2) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status !== last) $display("cycle %0d: STATUS %h", cycle, status);
    last = status;
    if (status[ST_PAUSED] === 1'b1 && paused_at < 0) paused_at = cycle;
    if (status[ST_DONE] === 1'b1) done_at = cycle;
  end
  if (paused_at >= 0 && paused_at < delay_over - PinLatency) begin
    fail($sformatf("PAUSED at cycle %0d while the final delay counts until about %0d", paused_at,
                   delay_over));
  end
  if (done_at < 0) begin
    reg_write(REG_CTRL, CMD_RESUME);
    wait_done(20000, status);
  end
  check_results(ALL_MEMS, 1'b0, "paused in the final delay");
endtask
