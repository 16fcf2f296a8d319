// Program check of the START pass. Each element read from the program store is decoded
// into a short record as it arrives, refused if its own fields break a rule, and queued
// in program order. The plan takes the records from the queue head, where the rules on an
// element's place in the program are checked against the state carried from the elements
// taken before it, and the first error or END is kept until the next START.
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
    logic        first_src;
    logic        last_write_src;
    logic [3:0]  plain_ops;
    logic [3:0]  hammer_ops;
    logic [7:0]  hammer_count;
    logic [23:0] delay_count;
    logic [3:0]  delay_shift;
  } elem_info_t;

  // State carried from element to element. The polarity is 1 for not D.
  typedef struct packed {
    logic  loop_open;
    logic  march_seen;
    walk_e walk;
    logic  plain_seen;
    logic  sig_up;
    logic  sig_down;
    logic  polarity;
  } order_t;

  // The mask pattern and pair source are the group's own fields, so the check leaves them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elem_info_t decode(input elem_t elem, input logic transparent_mode);
    elem_info_t info;
    logic       sig_bad;
    logic       any_write;
    logic       masked_write;
    logic       pair_bad;
    logic       pattern_src;
    logic       sig_src_bad;
    logic       trans_bad;
    info = '0;
    sig_bad = 1'b0;
    any_write = 1'b0;
    masked_write = 1'b0;
    pattern_src = 1'b0;
    sig_src_bad = 1'b0;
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
      info.first_src = elem.ops[0].src[0];
      for (int k = 0; k < MAX_OPS; k++) begin
        if (k < int'(elem.op_count)) begin
          info.has_mask = info.has_mask | elem.ops[k].mask;
          sig_bad = sig_bad | elem.ops[k].write | elem.ops[k].hammer | elem.ops[k].mask;
          any_write = any_write | elem.ops[k].write;
          masked_write = masked_write | (elem.ops[k].write & elem.ops[k].mask);
          pattern_src = pattern_src | elem.ops[k].src[1];
          sig_src_bad = sig_src_bad | (elem.ops[k].src != SRC_D);
          if (elem.ops[k].write) begin
            info.last_write_src = elem.ops[k].src[0];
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

      // Transparent mode: solid background, no loop, no pattern source, no mask, no pairing
      trans_bad = elem.loop_begin || elem.loop_end || pattern_src || info.has_mask ||
          (elem.bg_set != BG_SOLID) || (elem.bg_mode != BGM_FIXED) || (elem.bg_index != '0) ||
          (elem.intra != INTRA_ALL) || elem.intra_invert || elem.complement ||
          (elem.pair != PAIR_OFF) || (elem.signature && sig_src_bad);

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

      // Transparent mode: one walk, predictions first, each element opens with a read of the
      // polarity the word holds
      if (order.march_seen && (info.walk != order.walk)) begin
        trans_bad = 1'b1;
      end
      if (info.signature && order.plain_seen) begin
        trans_bad = 1'b1;
      end
      if (!info.signature && !(info.down ? order.sig_down : order.sig_up)) begin
        trans_bad = 1'b1;
      end
      if (!info.signature && !(info.first_read && (info.first_src == order.polarity))) begin
        trans_bad = 1'b1;
      end
    end
    if (info.is_end && order.loop_open) begin
      bad = 1'b1;
    end
    if (info.is_end && order.polarity) begin
      trans_bad = 1'b1;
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
        if (info.has_write) begin
          next.polarity = info.last_write_src;
        end
      end
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  elem_info_t               queue         [DEPTH];
  logic       [INDEX_W-1:0] queue_head;
  logic       [INDEX_W-1:0] queue_tail;
  elem_info_t               head;
  order_t                   order;
  logic       [        7:0] hammer_repeat;

  // Queue of decoded elements
  assign head = queue[queue_head];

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
      queue[queue_tail] <= decode(rsp_elem, transparent);
    end
  end

  // Check at the queue head
  assign head_err = head.bad || order_bad(head, order, transparent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order <= '0;
      error_seen <= 1'b0;
      end_seen <= 1'b0;
    end else if (clear) begin
      order <= '0;
      error_seen <= 1'b0;
      end_seen <= 1'b0;
    end else if (pop) begin
      if (head_err) begin
        error_seen <= 1'b1;
      end else if (head.is_end) begin
        end_seen <= 1'b1;
      end else begin
        order <= order_next(head, order);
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
