  // ---------------------------------------------------------------------------
  // Transparent programs

  // Memories that a transparent run may enable: ROMs and transparent-capable SRAMs
  function automatic logic [NUM_MEMS-1:0] transparent_set();
    logic [NUM_MEMS-1:0] set;
    for (int m = 0; m < mem_limit; m++) begin
      int unsigned t;
      t = mem_type(m / NC, m % NC);
      set[m] = (MEM_TYPES[t].kind == MEM_ROM) || (MEM_TYPES[t].transparent != 0);
    end
    return set;
  endfunction

  function automatic logic [NUM_MEMS-1:0] port_rom_set();
    logic [NUM_MEMS-1:0] set;
    for (int m = 0; m < mem_limit; m++) set[m] = (MEM_TYPES[mem_type(m / NC, m % NC)].kind == MEM_ROM);
    return set;
  endfunction

  task automatic show_type_cycles(string label);
    for (int t = 0; t < type_limit; t++) begin
      if (type_used(t)) begin
        $display("SCHED %s type %0d cycles %0d (G %0d)", label, t, expect_cycles[t], MEM_TYPES[t].latency + 1);
      end
    end
  endtask

  // Cycles per word of selects 12 to 14 from the table of the specification, 0 where it gives none
  function automatic int unsigned table_word_cycles(int unsigned t, int unsigned select);
    int unsigned row[3];
    if (MEM_TYPES[t].kind == MEM_ROM) return 2;
    case (t)
      TYPE_SPAD:  row = '{25, 27, 97};
      TYPE_CACHE: row = '{29, 31, 92};
      TYPE_BUF:   row = '{25, 27, 89};
      TYPE_FIFO:  row = '{21, 23, 21};
      TYPE_TF:    row = '{21, 23, 56};
      TYPE_TG:    row = '{25, 27, 57};
      TYPE_TH:    row = '{29, 31, 29};
      default:    return 0;
    endcase
    return row[select - PROG_TRANS_CM];
  endfunction

  task automatic check_word_cycles(int unsigned select);
    for (int t = 0; t < type_limit; t++) begin
      if (type_used(t) && table_word_cycles(t, select) != 0 &&
          expect_cycles[t] != longint'(MEM_TYPES[t].depth) * table_word_cycles(t, select)) begin
        fail($sformatf("select %0d type %0d: %0d cycles, the table gives %0d per word at depth %0d", select,
                       t, expect_cycles[t], table_word_cycles(t, select), MEM_TYPES[t].depth));
      end
    end
  endtask

  // The cycle pass of selects 12 to 14 against the table, each run aborted once the pass is done,
  // for builds whose full runs take millions of cycles
  task automatic scenario_word_cycles();
    logic [NUM_MEMS-1:0] usable;
    bit                  repair_was;
    longint unsigned     waited;
    usable = transparent_set();
    repair_was = ctrl.repair_mode;
    ctrl.repair_mode = 1'b0;
    ctrl.transparent = 1'b1;
    for (int p = PROG_TRANS_CM; p <= PROG_TRANS_UCF; p++) begin
      prog_select = p;
      begin_test(65535, usable);
      command(CMD_START);
      waited = 0;
      while (!u_dut.plan_done && waited < 10000) begin
        @(negedge clk);
        waited++;
      end
      if (!u_dut.plan_done) fail($sformatf("select %0d: no end of the cycle pass", p));
      for (int t = 0; t < type_limit; t++) begin
        if (type_used(t) && u_dut.type_cycles[t] != CYCLE_W'(expect_cycles[t])) begin
          fail($sformatf("select %0d type %0d: test cycles %0d, expected %0d", p, t, u_dut.type_cycles[t],
                         expect_cycles[t]));
        end
      end
      check_word_cycles(p);
      show_type_cycles($sformatf("word-cycles-sel%0d", p));
      command(CMD_ABORT);
      waited = 0;
      while (ctrl.busy && waited < 100000) begin
        idle_cycles(1);
        waited++;
      end
      sb_in_test = 0;
      if (ctrl.busy || !ctrl.done) fail($sformatf("select %0d: no DONE after ABORT", p));
    end
    ctrl.transparent = 1'b0;
    ctrl.repair_mode = repair_was;
  endtask

  // Reference of the program check. A pattern is (set, level, inverse); a loop level stands
  // for level + i in iteration i. Sets 1 to 3 carry no level, set 8 reads as set 4, and every
  // pattern that is zero at any width is set 0.
  typedef struct {
    int unsigned set;
    bit          looped;
    int          level;
    bit          inverse;
  } ref_pattern_t;

  function automatic ref_pattern_t ref_plain(ref_pattern_t p);
    int unsigned top;
    if (p.set == 8) p.set = 4;
    case (p.set)
      5: top = 1;
      6, 9: top = 3;
      default: top = 1023;
    endcase
    if (p.set >= 1 && p.set <= 3) begin
      p.looped = 0;
      p.level = 0;
    end else if (p.set == 0 || (!p.looped && (p.level <= 0 || p.level > top))) begin
      p.set = 0;
      p.looped = 0;
      p.level = 0;
    end
    return p;
  endfunction

  function automatic bit ref_same(ref_pattern_t a, ref_pattern_t b);
    return a.set == b.set && a.looped == b.looped && a.level == b.level && a.inverse == b.inverse;
  endfunction

  function automatic ref_pattern_t ref_solid();
    ref_pattern_t p;
    p.set = 0;
    p.looped = 0;
    p.level = 0;
    p.inverse = 0;
    return p;
  endfunction

  // Pattern of a source, at iteration 0 or with the iteration left open
  function automatic ref_pattern_t ref_source(elem_t elem, src_e src, bit open);
    ref_pattern_t p;
    int           index;
    index = int'(elem.bg_index) - ((src == SRC_P || src == SRC_NP) ? 1 : 0);
    p.set = elem.bg_set;
    p.inverse = (src == SRC_ND || src == SRC_NP);
    p.looped = open && (elem.bg_mode == BGM_LOOP);
    p.level = (p.looped || index > 0) ? index : 0;
    return ref_plain(p);
  endfunction

  // Organizations 0 adjacent, 1 interleaved, 2 sub-array
  function automatic bit ref_runs(elem_t elem, int org);
    bit runs;
    case (elem.intra)
      INTRA_UNRESTRICTED: runs = (org != 2);
      INTRA_RESTRICTED:   runs = (org == 0);
      default:            runs = 1;
    endcase
    return runs != elem.intra_invert;
  endfunction

  // What a loop leaves after its last iteration; refused is set where that depends on the type
  function automatic ref_pattern_t ref_after_loop(ref_pattern_t p, loop_mode_e mode, int count,
                                                  output bit refused);
    refused = 0;
    if (p.set == 0) return p;
    if (mode == LOOP_FIXED) begin
      if (p.looped) begin
        p.looped = 0;
        p.level = (p.level + count - 1 > 0) ? p.level + count - 1 : 0;
        p.level = (p.level > 1023) ? 0 : p.level;
      end
      return ref_plain(p);
    end
    if (p.looped && p.level + count >= 2 &&
        ((mode == LOOP_LOG2B && p.set == 4) || (mode == LOOP_B && p.set == 7))) begin
      p.set = 0;
      p.looped = 0;
      p.level = 0;
      return p;
    end
    refused = 1;
    return p;
  endfunction

  // Verdict of the program check on a program, with TRANSPARENT as set now; the reason goes to
  // the log
  function automatic bit ref_refused(int unsigned select, output string reason);
    ref_pattern_t held[3];
    ref_pattern_t body_read[3];
    bit           in_body[3];
    bit           wrote_body[3];
    bit           loop_open;
    loop_mode_e   loop_mode;
    int           loop_count;
    bit           march_seen;
    walk_e        walk;
    bit           plain_seen;
    bit           sig_up;
    bit           sig_down;
    bit           transparent_on;
    elem_t        e;
    transparent_on = ctrl.transparent;
    foreach (held[o]) held[o] = ref_solid();
    foreach (in_body[o]) in_body[o] = 0;
    loop_open = 0;
    march_seen = 0;
    plain_seen = 0;
    sig_up = 0;
    sig_down = 0;
    loop_mode = LOOP_FIXED;
    loop_count = 0;
    walk = WALK_FAST_COL;
    for (int index = 0; index < RAM_LEN; index++) begin
      bit           masked;
      bit           written;
      bit           masked_write;
      bit           sig_ops;
      bit           not_d;
      src_e         write_src;
      bit           in_loop;
      e = prog_elem(select, index);
      reason = $sformatf("element %0d", index);
      if (e.kind == KIND_RSVD) return 1;
      if (e.kind == KIND_DELAY) continue;
      if (e.kind == KIND_END) begin
        if (loop_open) return 1;
        for (int o = 0; o < 3; o++) begin
          if (transparent_on && !ref_same(held[o], ref_solid())) begin
            reason = $sformatf("END with organization %0d not at solid D", o);
            return 1;
          end
        end
        reason = "";
        return 0;
      end

      // Rules of every mode
      masked = 0;
      written = 0;
      masked_write = 0;
      sig_ops = 0;
      not_d = 0;
      write_src = SRC_D;
      for (int k = 0; k < e.op_count && k < MAX_OPS; k++) begin
        masked |= e.ops[k].mask;
        written |= e.ops[k].write;
        masked_write |= e.ops[k].mask && e.ops[k].write;
        sig_ops |= e.ops[k].write || e.ops[k].hammer || e.ops[k].mask;
        not_d |= e.ops[k].src != SRC_D;
        if (e.ops[k].write) write_src = e.ops[k].src;
      end
      if (e.order == ORDER_RSVD || e.bg_mode == BGM_RSVD || e.intra == INTRA_RSVD || e.loop_mode == LOOP_RSVD ||
          e.bg_set > 9 || e.op_count == 0 || e.op_count > 8) return 1;
      if ((e.loop_begin && loop_open) || (e.loop_end && !loop_open && !e.loop_begin)) return 1;
      if (e.loop_begin && e.loop_mode == LOOP_FIXED && e.loop_count == 0) return 1;
      if (e.signature && sig_ops) return 1;
      if (e.pair > PAIR_ROW_PREV) return 1;
      if (e.pair != PAIR_OFF && (e.complement || e.signature || masked_write)) return 1;
      in_loop = loop_open || e.loop_begin;
      if (e.loop_begin) begin
        loop_mode = e.loop_mode;
        loop_count = e.loop_count;
        foreach (in_body[o]) in_body[o] = 0;
        foreach (wrote_body[o]) wrote_body[o] = 0;
      end
      loop_open = in_loop && !e.loop_end;
      if (!transparent_on) continue;

      // Transparent rules on the element alone and on its order in the program
      if (masked || e.complement || e.pair != PAIR_OFF || e.bg_mode == BGM_LAST) return 1;
      if (march_seen && e.walk != walk) return 1;
      if (!march_seen) walk = e.walk;
      march_seen = 1;
      if (e.signature) begin
        if (e.loop_begin || e.loop_end || e.bg_set != BG_SOLID || not_d || plain_seen) return 1;
        if (e.order == ORDER_DOWN) sig_down = 1;
        else sig_up = 1;
        continue;
      end
      plain_seen = 1;
      if (e.order == ORDER_DOWN ? !sig_down : !sig_up) return 1;

      // Patterns, one organization at a time
      for (int o = 0; o < 3; o++) begin
        bit first;
        if (!ref_runs(e, o)) continue;
        first = in_loop && !in_body[o];
        if (e.ops[0].write || !ref_same(ref_source(e, e.ops[0].src, in_loop && !first), held[o])) begin
          reason = $sformatf("element %0d: first read of organization %0d", index, o);
          return 1;
        end
        if (first) begin
          in_body[o] = 1;
          body_read[o] = ref_source(e, e.ops[0].src, 1);
          if (body_read[o].looped) body_read[o].level++;
        end
        if (written) held[o] = ref_source(e, write_src, in_loop);
        if (written && in_loop) wrote_body[o] = 1;
      end
      if (e.loop_end) begin
        for (int o = 0; o < 3; o++) begin
          bit refused;
          if (!in_body[o]) continue;
          if (!ref_same(body_read[o], held[o])) begin
            reason = $sformatf("element %0d: next iteration of organization %0d", index, o);
            return 1;
          end
          if (!wrote_body[o]) continue;
          held[o] = ref_after_loop(held[o], loop_mode, loop_count, refused);
          if (refused) begin
            reason = $sformatf("element %0d: pattern of organization %0d after the loop", index, o);
            return 1;
          end
        end
      end
    end
    reason = "no END";
    return 1;
  endfunction

  // Run the RAM program in both modes and compare the verdicts with the reference
  task automatic judge_program(string label, logic [NUM_MEMS-1:0] usable, int expected = -1);
    int unsigned outcome;
    bit          refused;
    string       reason;
    prog_select = 0;
    for (int mode = 1; mode >= 0; mode--) begin
      ctrl.transparent = mode[0];
      refused = ref_refused(0, reason);
      if (mode == 1 && expected >= 0 && refused != expected[0]) begin
        fail($sformatf("%s: the reference gives %0d (%s), the case expects %0d", label, refused, reason,
                       expected));
      end
      $display("PATTERN %s, TRANSPARENT %0d: %s %s", label, mode, refused ? "refused" : "accepted", reason);
      run_test(65535, mode ? usable : all_present(), outcome);
      expect_outcome(outcome, refused, $sformatf("%s, TRANSPARENT %0d %s", label, mode, reason));
      if (!refused) check_done($sformatf("%s-%0d", label, mode));
      idle_cycles($urandom_range(0, 2));
    end
    ctrl.transparent = 1'b1;
  endtask

  // Word-oriented element of the tests below
  function automatic elem_t word_elem(order_e order, int unsigned count, op_t op0, op_t op1, op_t op2 = '0,
                                      op_t op3 = '0, op_t op4 = '0, bg_set_e set = BG_UCFST,
                                      bg_mode_e mode = BGM_FIXED, int unsigned index = 1,
                                      intra_e intra = INTRA_UNRESTRICTED);
    elem_t e;
    e = mk_march(order, count, op0, op1, op2, op3, op4);
    e.bg_set = set;
    e.bg_mode = mode;
    e.bg_index = BG_INDEX_W'(index);
    e.intra = intra;
    return e;
  endfunction

  function automatic elem_t looping(elem_t e, bit first, bit last, loop_mode_e mode, int unsigned count);
    e.loop_begin = first;
    e.loop_end = last;
    e.loop_mode = mode;
    e.loop_count = 8'(count);
    return e;
  endfunction

  // Programs of the pattern test. Every case starts from the predictions. Cases 0 to 8, 36 to 38
  // and 40 are accepted by the specification, the others refused.
  localparam int unsigned PATTERN_CASES = 41;

  function automatic bit pattern_accepted(int unsigned k);
    return k < 9 || (k >= 36 && k <= 38) || k == 40;
  endfunction

  function automatic int unsigned pick_accepted();
    int unsigned k;
    k = $urandom_range(0, 11);
    return (k < 9) ? k : k + 27;
  endfunction

  task automatic pattern_case(int unsigned k, output string label);
    op_t w0, w1, r0, r1, rp, wp;
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    rp = mk_op(0, SRC_P);
    wp = mk_op(1, SRC_P);
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
    ram_prog[0] = mk_sig(ORDER_UP, 1, r0);
    ram_prog[1] = mk_sig(ORDER_DOWN, 1, r0);
    if (k < 24 || k == 35) begin
      for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = prog_elem((k < 12) ? PROG_TRANS_UCF : PROG_TRANS_CM, i);
    end
    case (k)
      // Accepted
      0: label = "select 14";
      1: begin
        label = "fixed-index pair";
        ram_prog[2] = word_elem(ORDER_UP, 3, rp, w0, r0);
        ram_prog[3] = word_elem(ORDER_DOWN, 2, r0, wp);
        ram_prog[4] = mk_end();
      end
      2: begin
        label = "set 6 loop, count mode 0, past the range";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_CRCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 1, 1, LOOP_FIXED, 4);
        ram_prog[3] = mk_end();
      end
      3: begin
        label = "set 6 loop, count mode 0, fixed level restored after it";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_CRCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 1, 1, LOOP_FIXED, 3);
        ram_prog[3] = word_elem(ORDER_UP, 2, rp, w0, '0, '0, '0, BG_CRCFST, BGM_FIXED, 4, INTRA_RESTRICTED);
        ram_prog[4] = mk_end();
      end
      4: begin
        label = "set 8 for set 4";
        ram_prog[7].bg_set = BG_UCFDST;
      end
      5: begin
        label = "set 7 loop, count mode 2";
        ram_prog[7].bg_set = BG_CCFST;
        ram_prog[7].loop_mode = LOOP_B;
      end
      6: begin
        label = "set 5 loop, count mode 0, count 2";
        ram_prog[7].bg_set = BG_RCFST;
        ram_prog[7].loop_mode = LOOP_FIXED;
        ram_prog[7].loop_count = 8'd2;
        ram_prog[7].intra = INTRA_RESTRICTED;
      end
      7: begin
        label = "two-element body, fixed level kept by count mode 0";
        ram_prog[2] = word_elem(ORDER_UP, 2, rp, w0);
        ram_prog[3] = looping(word_elem(ORDER_UP, 3, r0, w1, r1), 1, 0, LOOP_FIXED, 2);
        ram_prog[4] = mk_delay(5, 0);
        ram_prog[5] = looping(word_elem(ORDER_DOWN, 2, r1, w0), 0, 1, LOOP_FIXED, 0);
        ram_prog[6] = word_elem(ORDER_DOWN, 2, r0, wp);
        ram_prog[7] = mk_end();
      end
      8: begin
        label = "loop body on adjacent types, then on the others";
        ram_prog[7].intra = INTRA_RESTRICTED;
        ram_prog[8] = ram_prog[7];
        ram_prog[8].intra_invert = 1'b1;
        ram_prog[8].intra = INTRA_RESTRICTED;
        ram_prog[8].bg_set = BG_SOLID;
        ram_prog[8].ops[0] = r0;
        ram_prog[9] = mk_end();
      end

      // Refused, on select 14
      9: begin
        label = "complement";
        ram_prog[7].complement = 1'b1;
      end
      10: begin
        label = "last-level index";
        ram_prog[7].bg_mode = BGM_LAST;
      end
      11: begin
        label = "first body read at loop index 0";
        ram_prog[7].ops[0] = r0;
      end
      default: pattern_case_refused(k, label);
    endcase
  endtask

  // Refused cases from 12 on: 12 to 23 and 35 start from select 12, 24 to 34 from the
  // predictions alone
  task automatic pattern_case_refused(int unsigned k, output string label);
    op_t w0, w1, r0, r1, rp, rnp, wp;
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    rp = mk_op(0, SRC_P);
    rnp = mk_op(0, SRC_NP);
    wp = mk_op(1, SRC_P);
    case (k)
      12: begin
        label = "byte-mask op";
        ram_prog[3].ops[1].mask = 1'b1;
      end
      13: begin
        label = "pair";
        ram_prog[4] = mk_pair(ram_prog[4], PAIR_COL_NEXT, SRC_D);
      end
      14: begin
        label = "walk of a march element";
        ram_prog[5].walk = WALK_FAST_ROW;
      end
      15: begin
        label = "walk of a signature element";
        ram_prog[1].walk = WALK_FAST_ROW;
      end
      16: begin
        label = "signature element with a loop mark";
        ram_prog[1] = looping(ram_prog[1], 1, 1, LOOP_FIXED, 1);
      end
      17: begin
        label = "signature element on set 4";
        ram_prog[0].bg_set = BG_UCFST;
      end
      18: begin
        label = "signature element reading P";
        ram_prog[1].ops[0] = rp;
      end
      19: begin
        label = "signature element after a march element";
        ram_prog[6] = mk_sig(ORDER_UP, 1, r0);
      end
      20: begin
        label = "down order without its signature element";
        ram_prog[1] = mk_sig(ORDER_UP, 1, r0);
      end
      21: begin
        label = "first op a write";
        ram_prog[2].ops[0] = w0;
      end
      22: begin
        label = "first read of the wrong inverse";
        ram_prog[3].ops[0] = r0;
      end
      23: begin
        label = "END with not D held";
        ram_prog[5] = mk_end();
      end
      24: begin
        label = "first read of the wrong level";
        ram_prog[2] = word_elem(ORDER_UP, 3, rp, w0, r0);
        ram_prog[3] = word_elem(ORDER_DOWN, 2, r0, wp, '0, '0, '0, BG_UCFST, BGM_FIXED, 2);
        ram_prog[4] = mk_end();
      end
      25: begin
        label = "sub-array types still at solid D";
        ram_prog[2] = word_elem(ORDER_UP, 3, rp, w0, r0);
        ram_prog[3] = word_elem(ORDER_DOWN, 2, r0, wp, '0, '0, '0, BG_UCFST, BGM_FIXED, 1, INTRA_ALL);
        ram_prog[4] = mk_end();
      end
      26: begin
        label = "END with interleaved types at level 1";
        ram_prog[2] = word_elem(ORDER_UP, 3, rp, w0, r0);
        ram_prog[3] = word_elem(ORDER_DOWN, 2, r0, wp, '0, '0, '0, BG_UCFST, BGM_FIXED, 1, INTRA_RESTRICTED);
        ram_prog[4] = mk_end();
      end
      27: begin
        label = "loop that reads the next level over an inverse";
        ram_prog[2] = word_elem(ORDER_UP, 2, rp, w0);
        ram_prog[3] = looping(word_elem(ORDER_UP, 3, r0, w1, r1, '0, '0, BG_UCFST, BGM_LOOP), 1, 1, LOOP_LOG2B, 1);
        ram_prog[4] = mk_end();
      end
      28: begin
        label = "loop body that ends at not D";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w0, r0, w1, r1, BG_UCFST, BGM_LOOP), 1, 1,
                              LOOP_LOG2B, 1);
        ram_prog[3] = mk_end();
      end
      29: begin
        label = "set 4 loop below the range after it";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_UCFST, BGM_LOOP), 1, 1,
                              LOOP_LOG2B, 0);
        ram_prog[3] = mk_end();
      end
      30: begin
        label = "set 7 under count mode 1";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_CCFST, BGM_LOOP), 1, 1,
                              LOOP_LOG2B, 1);
        ram_prog[3] = mk_end();
      end
      31: begin
        label = "set 4 under count mode 2";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_UCFST, BGM_LOOP), 1, 1,
                              LOOP_B, 1);
        ram_prog[3] = mk_end();
      end
      32: begin
        label = "set 5 under count mode 1";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_RCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 1, 1, LOOP_LOG2B, 1);
        ram_prog[3] = mk_end();
      end
      33: begin
        label = "fixed level left by a loop of count mode 1";
        ram_prog[2] = word_elem(ORDER_UP, 2, rp, w0);
        ram_prog[3] = looping(word_elem(ORDER_UP, 3, r0, w1, r1), 1, 0, LOOP_LOG2B, 0);
        ram_prog[4] = looping(word_elem(ORDER_DOWN, 2, r1, w0), 0, 1, LOOP_FIXED, 0);
        ram_prog[5] = word_elem(ORDER_DOWN, 2, r0, wp);
        ram_prog[6] = mk_end();
      end
      34: begin
        label = "END with the fixed level of a count mode 0 loop";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_CRCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 1, 1, LOOP_FIXED, 3);
        ram_prog[3] = mk_end();
      end
      35: begin
        label = "interleaved and sub-array types left at not D";
        ram_prog[3].intra = INTRA_RESTRICTED;
      end
      36: begin
        label = "set 4 loop from index 0, count mode 0";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 5, rp, w1, r1, w0, r0, BG_UCFST, BGM_LOOP, 0), 1, 1,
                              LOOP_FIXED, 1);
        ram_prog[3] = mk_end();
      end
      37: begin
        label = "loop index mode outside a loop";
        ram_prog[2] = word_elem(ORDER_UP, 3, rp, w0, r0, '0, '0, BG_UCFST, BGM_LOOP, 1);
        ram_prog[3] = word_elem(ORDER_DOWN, 2, r0, wp);
        ram_prog[4] = mk_end();
      end
      38: begin
        label = "read-only loop of count mode 1 over a fixed level";
        ram_prog[2] = word_elem(ORDER_UP, 2, rp, w0);
        ram_prog[3] = looping(word_elem(ORDER_EITHER, 1, r0, '0), 1, 1, LOOP_LOG2B, 0);
        ram_prog[4] = word_elem(ORDER_DOWN, 2, r0, wp);
        ram_prog[5] = mk_end();
      end
      39: begin
        label = "loop body that ends inverted, solid D restored after it";
        ram_prog[2] = looping(word_elem(ORDER_EITHER, 3, rp, w1, r1, '0, '0, BG_UCFST, BGM_LOOP, 1),
                              1, 1, LOOP_LOG2B, 1);
        ram_prog[3] = word_elem(ORDER_UP, 2, r1, w0, '0, '0, '0, BG_SOLID, BGM_FIXED, 0);
        ram_prog[4] = mk_end();
      end

      // The loop end reads without writing, so the level after the loop comes from the kept
      // pattern and the count of the loop's first element
      40: begin
        label = "two-element set 6 loop of count 3, read-only loop end";
        ram_prog[2] = word_elem(ORDER_UP, 2, r0, w1, '0, '0, '0, BG_SOLID, BGM_FIXED, 0, INTRA_RESTRICTED);
        ram_prog[3] = looping(word_elem(ORDER_EITHER, 2, rnp, w1, '0, '0, '0, BG_CRCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 1, 0, LOOP_FIXED, 3);
        ram_prog[4] = looping(word_elem(ORDER_EITHER, 1, r1, '0, '0, '0, '0, BG_CRCFST, BGM_LOOP, 1,
                                        INTRA_RESTRICTED), 0, 1, LOOP_FIXED, 0);
        ram_prog[5] = word_elem(ORDER_UP, 2, rnp, w0, '0, '0, '0, BG_CRCFST, BGM_FIXED, 4, INTRA_RESTRICTED);
        ram_prog[6] = mk_end();
      end
      default: ;
    endcase
  endtask

  // One field of one element changed at random
  task automatic mutate_program();
    int unsigned index;
    index = $urandom_range(2, 8);
    case ($urandom_range(0, 11))
      0: ram_prog[index].bg_set = bg_set_e'($urandom_range(0, 9));
      1: ram_prog[index].bg_mode = bg_mode_e'($urandom_range(0, 2));
      2: ram_prog[index].bg_index = BG_INDEX_W'($urandom_range(0, 4));
      3: ram_prog[index].intra = intra_e'($urandom_range(0, 2));
      4: ram_prog[index].intra_invert = !ram_prog[index].intra_invert;
      5: ram_prog[index].ops[$urandom_range(0, 4)].src = src_e'($urandom_range(0, 3));
      6: ram_prog[index].ops[$urandom_range(0, 4)].write = $urandom_range(0, 1);
      7: ram_prog[index].loop_mode = loop_mode_e'($urandom_range(0, 2));
      8: ram_prog[index].loop_count = 8'($urandom_range(0, 5));
      9: ram_prog[index].loop_end = !ram_prog[index].loop_end;
      10: ram_prog[index].op_count = 4'($urandom_range(1, 5));
      default: ram_prog[index].order = order_e'($urandom_range(0, 2));
    endcase
  endtask

  // The pattern rules: every case in both modes against the reference, then random changes to
  // the accepted cases
  task automatic scenario_pattern();
    logic [NUM_MEMS-1:0] usable;
    bit                  repair_was;
    string               label;
    int unsigned         mutations;
    if (!$value$plusargs("mutations=%d", mutations)) mutations = 0;
    usable = transparent_set();
    repair_was = ctrl.repair_mode;
    ctrl.repair_mode = 1'b0;
    for (int k = 0; k < PATTERN_CASES; k++) begin
      pattern_case(k, label);
      judge_program($sformatf("case %0d (%s)", k, label), usable, pattern_accepted(k) ? 0 : 1);
    end
    for (int r = 0; r < mutations; r++) begin
      int unsigned k;
      k = pick_accepted();
      pattern_case(k, label);
      mutate_program();
      if ($urandom_range(0, 3) == 0) mutate_program();
      judge_program($sformatf("change %0d of case %0d", r, k), usable);
    end
    ctrl.transparent = 1'b0;
    ctrl.repair_mode = repair_was;
  endtask

  // Transparent mode: mode errors, the built-in programs and their cycles with the write gap,
  // and the take-part rule of signature elements
  task automatic scenario_transparent();
    int unsigned         outcome;
    logic [NUM_MEMS-1:0] usable;
    logic [NUM_MEMS-1:0] opaque;
    op_t                 w0, w1, r0, r1;
    bit                  repair_was;
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    usable = transparent_set();
    repair_was = ctrl.repair_mode;
    ctrl.repair_mode = 1'b0;

    // Selects 12 to 14, and a March C- from the RAM
    ctrl.transparent = 1'b1;
    for (int p = PROG_TRANS_CM; p <= PROG_TRANS_UCF; p++) begin
      prog_select = p;
      run_test(65535, usable, outcome);
      expect_outcome(outcome, 0, $sformatf("transparent: select %0d", p));
      check_done($sformatf("trans-sel%0d", p));
      check_word_cycles(p);
      show_type_cycles($sformatf("trans-sel%0d", p));
      run_test(max_weight(usable), usable, outcome);
      expect_outcome(outcome, 0, $sformatf("transparent: select %0d at the heaviest weight", p));
      check_done($sformatf("trans-sel%0d-tight", p));
    end
    prog_select = 0;
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = prog_elem(PROG_TRANS_CM, i);
    ram_prog[3].hammer_count = 8'd3;
    ram_prog[3].ops[1].hammer = 1'b1;
    ram_prog[4] = mk_delay(11, 2);
    ram_prog[5] = mk_march(ORDER_DOWN, 3, r0, w1, r1);
    ram_prog[6] = mk_march(ORDER_DOWN, 3, r1, w0, r0);
    ram_prog[7] = mk_march(ORDER_EITHER, 1, r0);
    ram_prog[8] = mk_end();
    run_test(65535, usable, outcome);
    expect_outcome(outcome, 0, "transparent: RAM program with a hammer op and a delay");
    check_done("trans-ram");

    // Mode errors, alone and with the check's errors
    ctrl.repair_mode = 1'b1;
    prog_select = PROG_TRANS_CM;
    run_test(65535, usable, outcome);
    expect_outcome(outcome, 4, "transparent: with REPAIR_MODE");
    ctrl.transparent = 1'b0;
    ctrl.infield = 1'b1;
    prog_select = 2;
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 4, "INFIELD with REPAIR_MODE");
    ctrl.repair_mode = 1'b0;
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "INFIELD alone");
    check_done("infield");
    ctrl.infield = 1'b0;
    for (int p = PROG_TRANS_CM; p <= PROG_TRANS_UCF; p++) begin
      prog_select = p;
      run_test(65535, all_present(), outcome);
      expect_outcome(outcome, 4, $sformatf("select %0d without TRANSPARENT", p));
      run_test(0, all_present(), outcome);
      expect_outcome(outcome, 6, $sformatf("select %0d without TRANSPARENT at budget 0", p));
    end
    ctrl.transparent = 1'b1;
    prog_select = PROG_TRANS_UCF;
    if (usable != '1) begin
      run_test(65535, all_present(), outcome);
      expect_outcome(outcome, 4, "transparent: an SRAM that is not transparent-capable");
      prog_select = 0;
      for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = prog_elem(PROG_TRANS_CM, i);
      ram_prog[2].ops[0] = w0;
      run_test(65535, all_present(), outcome);
      expect_outcome(outcome, 5, "transparent: refused program and an SRAM that is not capable");
    end

    // Elements ahead of the refused one count in the budget check, the predictions included
    prog_select = 0;
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = prog_elem(PROG_TRANS_CM, i);
    ram_prog[2] = mk_march(ORDER_UP, 3, r1, w1, r1);
    run_test(0, usable, outcome);
    expect_outcome(outcome, (usable != '0) ? 3 : 1, "transparent: refused element 2 at budget 0");

    // The refused element itself flags no type. Its verdict comes a cycle after it has entered
    // the pass, so we enable only SRAMs that are not transparent-capable, which the predictions
    // do not flag and element 2 would.
    opaque = '0;
    for (int m = 0; m < mem_limit; m++) opaque[m] = !usable[m];
    if (opaque != '0) begin
      run_test(0, opaque, outcome);
      expect_outcome(outcome, 5, "transparent: refused element 2 on SRAMs that are not capable at budget 0");

      // Nor is the element behind it taken when it is already queued. Two loops in which no type
      // takes part (class 0 inverted) hold the pass long enough for the queue to fill, and
      // element 5 reads what the refused element 4 left.
      for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
      ram_prog[0] = mk_sig(ORDER_UP, 1, r0);
      ram_prog[1] = mk_sig(ORDER_DOWN, 1, r0);
      for (int i = 2; i < 4; i++) begin
        ram_prog[i] = looping(mk_march(ORDER_UP, 1, r0), 1, 1, LOOP_FIXED, 255);
        ram_prog[i].intra_invert = 1'b1;
      end
      ram_prog[4] = mk_march(ORDER_UP, 3, r1, w1, r1);
      ram_prog[5] = mk_march(ORDER_UP, 2, r1, w0);
      run_test(0, opaque, outcome);
      expect_outcome(outcome, 5, "transparent: refused element 4 behind two loops, budget 0");
    end

    // Signature elements alone run on the transparent-capable SRAMs in transparent mode only
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
    ram_prog[0] = mk_sig(ORDER_UP, 1, r0);
    ram_prog[1] = mk_sig(ORDER_DOWN, 1, r0);
    run_test(max_weight(usable), usable, outcome);
    expect_outcome(outcome, 0, "transparent: predictions only");
    check_done("trans-sig");
    if (usable != '0 && max_weight(usable) > 1) begin
      run_test(max_weight(usable) - 1, usable, outcome);
      expect_outcome(outcome, 2, "transparent: predictions only, budget below the heaviest");
    end
    ctrl.transparent = 1'b0;
    run_test(0, usable & ~port_rom_set(), outcome);
    expect_outcome(outcome, 0, "predictions only with TRANSPARENT clear");
    check_done("opaque-sig");
    if (sb_launches != 0) fail("an SRAM launched under signature elements with TRANSPARENT clear");
    ctrl.repair_mode = repair_was;
  endtask
