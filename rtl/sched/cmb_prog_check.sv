// Program check of the START pass. Each element read from the program store is decoded
// into a short record as it arrives, refused if its own fields break a rule, and queued
// in program order. The plan takes the records from the queue head, where the rules on an
// element's place in the program are checked against the state carried from the elements
// taken before it, and the first error or END is kept until the next START. In transparent mode
// the record also carries the patterns of the element's first read and last write, which
// cmb_prog_pattern follows through the program.
module cmb_prog_check
  import cmb_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned OPW_W   = 11
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     transparent,
    input  logic                     flush,
    input  logic                     push,
    input  elem_t                    rsp_elem,
    input  logic                     pop,
    output logic       [COUNT_W-1:0] queued,
    output logic                     head_err,
    output logic                     pattern_err,
    output logic                     head_in_loop,
    output logic                     head_march,
    output logic                     head_delay,
    output logic                     head_end,
    output logic                     head_loop_begin,
    output logic                     head_loop_end,
    output loop_mode_e               head_loop_mode,
    output logic       [        7:0] head_loop_count,
    output intra_e                   head_intra,
    output logic                     head_intra_invert,
    output logic                     head_has_mask,
    output logic                     head_signature,
    output logic                     head_paired_write,
    output logic                     head_has_write,
    output logic       [  OPW_W-1:0] head_opw,
    output logic       [CYCLE_W-1:0] head_delay_cycles,
    output logic                     error_seen,
    output logic                     end_seen
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  // Loop count of a loop-begin element against the levels that the pattern check compares
  typedef struct packed {
    logic signed [8:0] last;
    logic signed [3:0] reach_2;
    logic signed [3:0] reach_3;
    logic signed [3:0] reach_5;
  } after_t;

  // Decoded element, as kept in the queue
  typedef struct packed {
    logic        bad;
    logic        is_march;
    logic        is_delay;
    logic        is_end;
    logic        loop_begin;
    logic        loop_end;
    loop_mode_e  loop_mode;
    logic [7:0]  loop_count;
    intra_e      intra;
    logic        intra_invert;
    logic        has_mask;
    logic        signature;
    logic        paired_write;
    logic        has_write;
    walk_e       walk;
    logic        down;
    logic        first_read;
    logic [2:0]  orgs;
    pattern_t    read_start;
    pattern_t    read_open;
    pattern_t    read_next;
    pattern_t    write_start;
    pattern_t    write_open;
    after_t      after;
    logic [3:0]  plain_ops;
    logic [3:0]  hammer_ops;
    logic [7:0]  hammer_count;
    logic [23:0] delay_count;
    logic [3:0]  delay_shift;
  } elem_info_t;

  // State carried from element to element
  typedef struct packed {
    logic  loop_open;
    logic  march_seen;
    walk_e walk;
    logic  plain_seen;
    logic  sig_up;
    logic  sig_down;
  } order_t;

  // Pattern named by a source at the element's index, at loop index 0 or with the loop index left
  // open, brought to the form in which equal patterns compare equal
  function automatic pattern_t pattern_of(input bg_set_e set, input bg_mode_e mode,
                                          input logic [BG_INDEX_W-1:0] index, input src_e src,
                                          input logic open);
    pattern_t result;
    logic     previous;
    previous = src[1];
    result.set = (set == BG_UCFDST) ? BG_UCFST : set;
    result.inverse = src[0];
    result.relative = open && (mode == BGM_LOOP);
    if (result.relative) begin
      result.level = $signed({1'b0, index}) - $signed((BG_INDEX_W + 1)'(previous));
    end else if (previous && (index != '0)) begin
      result.level = $signed({1'b0, index - BG_INDEX_W'(1)});
    end else begin
      result.level = $signed({1'b0, index});
    end

    if (result.set inside {BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE}) begin
      result.relative = 1'b0;
      result.level = '0;
    end else if ((result.set == BG_SOLID) || (!result.relative && ((result.level == '0) ||
                 ((result.set == BG_RCFST) && (result.level > 1)) ||
                 ((result.set inside {BG_CRCFST, BG_CRCFDST}) && (result.level > 3))))) begin
      result.set = BG_SOLID;
      result.relative = 1'b0;
      result.level = '0;
    end
    return result;
  endfunction

  // Threshold t such that level + count >= k holds exactly when level >= t, for levels of -1 up
  function automatic logic signed [3:0] reach(input logic [7:0] count, input int unsigned k);
    return (count > 8'(k)) ? -4'sd1 : 4'(k - int'(count));
  endfunction

  // The mask pattern and pair source are the group's own fields, so the check leaves them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elem_info_t decode(input elem_t elem, input logic transparent_mode);
    elem_info_t info;
    logic       sig_bad;
    logic       any_write;
    logic       masked_write;
    logic       pair_bad;
    logic       sig_src_bad;
    logic       trans_bad;
    src_e       write_src;
    info = '0;
    sig_bad = 1'b0;
    any_write = 1'b0;
    masked_write = 1'b0;
    sig_src_bad = 1'b0;
    write_src = SRC_D;
    info.is_march = (elem.kind == KIND_MARCH);
    info.is_delay = (elem.kind == KIND_DELAY);
    info.is_end = (elem.kind == KIND_END);
    info.bad = (elem.kind == KIND_RSVD);
    if (info.is_march) begin
      info.loop_begin = elem.loop_begin;
      info.loop_end = elem.loop_end;
      info.loop_mode = elem.loop_mode;
      info.loop_count = elem.loop_count;
      info.intra = elem.intra;
      info.intra_invert = elem.intra_invert;
      info.hammer_count = elem.hammer_count;
      info.signature = elem.signature;
      info.walk = elem.walk;
      info.down = (elem.order == ORDER_DOWN);
      info.first_read = !elem.ops[0].write;
      for (int k = 0; k < MAX_OPS; k++) begin
        if (k < int'(elem.op_count)) begin
          info.has_mask = info.has_mask | elem.ops[k].mask;
          sig_bad = sig_bad | elem.ops[k].write | elem.ops[k].hammer | elem.ops[k].mask;
          any_write = any_write | elem.ops[k].write;
          masked_write = masked_write | (elem.ops[k].write & elem.ops[k].mask);
          sig_src_bad = sig_src_bad | (elem.ops[k].src != SRC_D);
          if (elem.ops[k].write) begin
            write_src = elem.ops[k].src;
          end
          if (elem.ops[k].hammer) begin
            info.hammer_ops = info.hammer_ops + 4'd1;
          end else begin
            info.plain_ops = info.plain_ops + 4'd1;
          end
        end
      end

      // Paired reads: no reserved relation, no complement, no masked write, no signature
      pair_bad = (elem.pair != PAIR_OFF) &&
          (elem.complement || masked_write || elem.signature || (3'(elem.pair) > 3'(PAIR_ROW_PREV)));
      info.paired_write = (elem.pair != PAIR_OFF) && any_write;
      info.has_write = any_write;

      // Organizations that take part: adjacent, interleaved, sub-array
      info.orgs[0] = !elem.intra_invert;
      info.orgs[1] = (elem.intra inside {INTRA_ALL, INTRA_UNRESTRICTED}) ^ elem.intra_invert;
      info.orgs[2] = (elem.intra == INTRA_ALL) ^ elem.intra_invert;

      // Patterns of the first read and the last write
      info.read_start = pattern_of(elem.bg_set, elem.bg_mode, elem.bg_index, elem.ops[0].src, 1'b0);
      info.read_open = pattern_of(elem.bg_set, elem.bg_mode, elem.bg_index, elem.ops[0].src, 1'b1);

      // Next iteration's read, index + 1 - previous, taken from the index beside the open form
      info.read_next = info.read_open;
      if (info.read_open.relative) begin
        info.read_next.level = $signed({1'b0, elem.bg_index}) +
            $signed((BG_INDEX_W + 1)'(!elem.ops[0].src[1]));
      end
      info.write_start = pattern_of(elem.bg_set, elem.bg_mode, elem.bg_index, write_src, 1'b0);
      info.write_open = pattern_of(elem.bg_set, elem.bg_mode, elem.bg_index, write_src, 1'b1);
      info.after.last = $signed({1'b0, elem.loop_count}) - 9'sd1;
      info.after.reach_2 = reach(elem.loop_count, 2);
      info.after.reach_3 = reach(elem.loop_count, 3);
      info.after.reach_5 = reach(elem.loop_count, 5);

      // Transparent mode: no mask, complement, pairing or last-level index, and signature
      // elements read solid D outside loops
      trans_bad = info.has_mask || elem.complement || (elem.pair != PAIR_OFF) ||
          (elem.bg_mode == BGM_LAST) || (elem.signature && (sig_src_bad ||
          elem.loop_begin || elem.loop_end || (elem.bg_set != BG_SOLID)));

      if ((elem.order == ORDER_RSVD) || (elem.bg_mode == BGM_RSVD) || (elem.intra == INTRA_RSVD) ||
          (elem.loop_mode == LOOP_RSVD) || (elem.bg_set > BG_CRCFDST) || (elem.op_count == 4'd0) ||
          (elem.op_count > 4'(MAX_OPS)) || (elem.signature && sig_bad) || pair_bad ||
          (elem.loop_begin && (elem.loop_mode == LOOP_FIXED) && (elem.loop_count == 8'd0)) ||
          (transparent_mode && trans_bad)) begin
        info.bad = 1'b1;
      end
    end
    if (info.is_delay) begin
      info.delay_count = elem.delay_count;
      info.delay_shift = elem.delay_shift;
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rules on the element's place, against the elements taken before it. Each rule reads only a
  // few fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic order_bad(input elem_info_t info, input order_t order,
                                     input logic transparent_mode);
    logic bad;
    logic trans_bad;
    bad = 1'b0;
    trans_bad = 1'b0;
    if (info.is_march) begin
      if (info.loop_begin && order.loop_open) begin
        bad = 1'b1;
      end
      if (info.loop_end && !order.loop_open && !info.loop_begin) begin
        bad = 1'b1;
      end

      // Transparent mode: one walk, and the predictions of every order come first
      if (order.march_seen && (info.walk != order.walk)) begin
        trans_bad = 1'b1;
      end
      if (info.signature && order.plain_seen) begin
        trans_bad = 1'b1;
      end
      if (!info.signature && !(info.down ? order.sig_down : order.sig_up)) begin
        trans_bad = 1'b1;
      end
    end
    if (info.is_end && order.loop_open) begin
      bad = 1'b1;
    end
    return bad || (transparent_mode && trans_bad);
  endfunction

  function automatic order_t order_next(input elem_info_t info, input order_t order);
    order_t next;
    next = order;
    if (info.is_march) begin
      next.loop_open  = (order.loop_open || info.loop_begin) && !info.loop_end;
      next.march_seen = 1'b1;
      if (!order.march_seen) begin
        next.walk = info.walk;
      end
      if (info.signature) begin
        next.sig_up   = order.sig_up || !info.down;
        next.sig_down = order.sig_down || info.down;
      end else begin
        next.plain_seen = 1'b1;
      end
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  elem_info_t               queue         [DEPTH];
  logic       [INDEX_W-1:0] queue_head;
  logic       [INDEX_W-1:0] queue_tail;
  elem_info_t               entry;
  elem_info_t               head;
  logic       [INDEX_W-1:0] head_next;
  order_t                   order;
  logic                     take;
  logic                     pattern_bad;
  logic                     pattern_bad_q;
  logic                     pattern_taken;
  logic       [        7:0] hammer_repeat;

  // Queue of decoded elements
  assign entry = decode(rsp_elem, transparent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      queued <= '0;
    end else if (flush || clear) begin
      queue_head <= '0;
      queue_tail <= '0;
      queued <= '0;
    end else begin
      if (push) begin
        queue_tail <= queue_tail + INDEX_W'(1);
      end
      if (pop) begin
        queue_head <= queue_head + INDEX_W'(1);
      end
      queued <= queued + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[queue_tail] <= entry;
    end
  end

  // The head record has a register of its own, loaded with the entry that will be at the head,
  // so the checks at the head start from a flop. Read through the queue's mux, whose select fans
  // out to every bit of the record, the kept-pattern update missed the clock in the chip build.
  // The load ignores a flush or START, which empty the queue, because nothing reads the head of
  // an empty queue and the first push after them loads it again.
  assign head_next = pop ? queue_head + INDEX_W'(1) : queue_head;

  always_ff @(posedge clk) begin
    head <= (push && (queue_tail == head_next)) ? entry : queue[head_next];
  end

  // Check at the queue head. The pattern verdict does not fit in the cycle with the queue read and
  // the state's enables, so it is registered and comes out a cycle after its element was taken.
  // The plan then takes nothing more and drops the element from its stage A, which ends a refused
  // program as if the head had been refused.
  assign head_err = head.bad || order_bad(head, order, transparent);
  assign take = pop && !head_err;
  assign pattern_err = pattern_taken && pattern_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear) begin
      pattern_taken <= 1'b0;
      pattern_bad_q <= 1'b0;
    end else begin
      pattern_taken <= take && transparent;
      pattern_bad_q <= pattern_bad;
    end
  end

  cmb_prog_pattern u_pattern (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .take       (take),
      .march      (head.is_march && !head.signature),
      .is_end     (head.is_end),
      .in_loop    (head_in_loop),
      .loop_begin (head.loop_begin),
      .loop_end   (head.loop_end),
      .orgs       (head.orgs),
      .first_read (head.first_read),
      .has_write  (head.has_write),
      .read_start (head.read_start),
      .read_open  (head.read_open),
      .read_next  (head.read_next),
      .write_start(head.write_start),
      .write_open (head.write_open),
      .after_mode (head.loop_mode),
      .after_last (head.after.last),
      .reach_2    (head.after.reach_2),
      .reach_3    (head.after.reach_3),
      .reach_5    (head.after.reach_5),
      .bad        (pattern_bad)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order <= '0;
      error_seen <= 1'b0;
      end_seen <= 1'b0;
    end else if (clear) begin
      order <= '0;
      error_seen <= 1'b0;
      end_seen <= 1'b0;
    end else begin
      if (pop) begin
        if (head_err) begin
          error_seen <= 1'b1;
        end else if (head.is_end) begin
          end_seen <= 1'b1;
        end else begin
          order <= order_next(head, order);
        end
      end
      if (pattern_err) begin
        error_seen <= 1'b1;
      end
    end
  end

  // Head record for the cycle pass
  assign head_in_loop = head.is_march ? (order.loop_open || head.loop_begin) : order.loop_open;
  assign head_march = head.is_march;
  assign head_delay = head.is_delay;
  assign head_end = head.is_end;
  assign head_loop_begin = head.loop_begin;
  assign head_loop_end = head.loop_end;
  assign head_loop_mode = head.loop_mode;
  assign head_loop_count = head.loop_count;
  assign head_intra = head.intra;
  assign head_intra_invert = head.intra_invert;
  assign head_has_mask = head.has_mask;
  assign head_signature = head.signature;
  assign head_paired_write = head.paired_write;
  assign head_has_write = head.has_write;

  // Ops per word, a hammer op counting max(1, hammer count), and the delay length
  assign hammer_repeat = (head.hammer_count == 8'd0) ? 8'd1 : head.hammer_count;
  assign head_opw = OPW_W'(head.plain_ops) + OPW_W'(head.hammer_ops) * OPW_W'(hammer_repeat);
  assign head_delay_cycles = CYCLE_W'(head.delay_count) << head.delay_shift;

endmodule
