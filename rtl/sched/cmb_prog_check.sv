// Program check of the START pass. Each element read from the program store is decoded
// into a short record as it arrives, refused if its own fields break a rule, and queued
// in program order. The plan takes the records from the queue head, where the rules on an
// element's place in the program are checked against the state carried from the elements
// taken before it, and the first error or END is kept until the next START.
module cmb_prog_check
  import cmb_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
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
    output logic       [        3:0] head_plain_ops,
    output logic       [        3:0] head_hammer_ops,
    output logic       [        7:0] head_hammer_count,
    output logic       [       23:0] head_delay_count,
    output logic       [        3:0] head_delay_shift,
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
    logic [3:0]  plain_ops;
    logic [3:0]  hammer_ops;
    logic [7:0]  hammer_count;
    logic [23:0] delay_count;
    logic [3:0]  delay_shift;
  } elem_info_t;

  // State carried from element to element
  typedef struct packed {logic loop_open;} order_t;

  // Walk, background index and mask pattern are the group's own fields, so the check reads the rest
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elem_info_t decode(input elem_t elem);
    elem_info_t info;
    logic       sig_bad;
    logic       any_write;
    logic       masked_write;
    logic       pair_bad;
    info = '0;
    sig_bad = 1'b0;
    any_write = 1'b0;
    masked_write = 1'b0;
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
      for (int k = 0; k < MAX_OPS; k++) begin
        if (k < int'(elem.op_count)) begin
          info.has_mask = info.has_mask | elem.ops[k].mask;
          sig_bad = sig_bad | elem.ops[k].write | elem.ops[k].hammer | elem.ops[k].mask;
          any_write = any_write | elem.ops[k].write;
          masked_write = masked_write | (elem.ops[k].write & elem.ops[k].mask);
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

      if ((elem.order == ORDER_RSVD) || (elem.bg_mode == BGM_RSVD) || (elem.intra == INTRA_RSVD) ||
          (elem.loop_mode == LOOP_RSVD) || (elem.bg_set > BG_CRCFDST) || (elem.op_count == 4'd0) ||
          (elem.op_count > 4'(MAX_OPS)) || (elem.signature && sig_bad) || pair_bad ||
          (elem.loop_begin && (elem.loop_mode == LOOP_FIXED) && (elem.loop_count == 8'd0))) begin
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
  function automatic logic order_bad(input elem_info_t info, input order_t order);
    logic bad;
    bad = 1'b0;
    if (info.is_march) begin
      if (info.loop_begin && order.loop_open) begin
        bad = 1'b1;
      end
      if (info.loop_end && !order.loop_open && !info.loop_begin) begin
        bad = 1'b1;
      end
    end
    if (info.is_end && order.loop_open) begin
      bad = 1'b1;
    end
    return bad;
  endfunction

  function automatic order_t order_next(input elem_info_t info, input order_t order);
    order_t next;
    next = order;
    if (info.is_march) begin
      next.loop_open = (order.loop_open || info.loop_begin) && !info.loop_end;
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  elem_info_t               queue      [DEPTH];
  logic       [INDEX_W-1:0] queue_head;
  logic       [INDEX_W-1:0] queue_tail;
  elem_info_t               head;
  order_t                   order;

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
      queue[queue_tail] <= decode(rsp_elem);
    end
  end

  // Check at the queue head
  assign head_err = head.bad || order_bad(head, order);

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
  assign head_in_loop      = head.is_march ? (order.loop_open || head.loop_begin) : order.loop_open;
  assign head_march        = head.is_march;
  assign head_delay        = head.is_delay;
  assign head_end          = head.is_end;
  assign head_loop_begin   = head.loop_begin;
  assign head_loop_end     = head.loop_end;
  assign head_loop_mode    = head.loop_mode;
  assign head_loop_count   = head.loop_count;
  assign head_intra        = head.intra;
  assign head_intra_invert = head.intra_invert;
  assign head_has_mask     = head.has_mask;
  assign head_signature    = head.signature;
  assign head_paired_write = head.paired_write;
  assign head_plain_ops    = head.plain_ops;
  assign head_hammer_ops   = head.hammer_ops;
  assign head_hammer_count = head.hammer_count;
  assign head_delay_count  = head.delay_count;
  assign head_delay_shift  = head.delay_shift;

endmodule
