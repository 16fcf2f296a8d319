// Collar front end, the first stage of the SRAM and the ROM collar. We hold the
// group's pending descriptor and decide from it, once per pass, whether this
// collar takes part and which background index the pass uses. The pending fields
// become the current pass on the input edge of the pass's first op, and the op
// register takes each op of a pass we take part in.
module cmb_collar_front
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      test_en,
    input  logic                      transparent,
    input  logic                      restore_take,
    input  logic                      desc_valid,
    input  desc_t                     desc,
    input  op_word_t                  op,
    // Pending descriptor and its take-part decision
    output desc_t                     pend_desc,
    output logic                      pend_fresh,
    output logic                      pend_take,
    output logic     [BG_INDEX_W-1:0] pend_index,
    // Current pass, loaded at pass_start
    output logic                      pass_start,
    output logic                      cur_take,
    output bg_set_e                   cur_set,
    output logic     [BG_INDEX_W-1:0] cur_index,
    output logic     [           3:0] cur_pattern,
    output logic     [ELEM_IDX_W-1:0] cur_elem,
    output logic     [    ITER_W-1:0] cur_iteration,
    output logic                      cur_pairs,
    output src_e                      cur_pair_src,
    // Op register
    output logic                      op_accept,
    output op_word_t                  op_q
);

  localparam logic [ITER_W-1:0] ONE_ITERATION = 1;

  logic [ITER_W-1:0] pend_own_count;
  logic [  ITER_W:0] loop_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_fresh <= 1'b0;
      pend_desc  <= '0;
    end else begin
      pend_fresh <= desc_valid;
      if (desc_valid) begin
        pend_desc <= desc;
      end
    end
  end

  // Take-part decision and pass index, once per pass from the pending descriptor
  always_comb begin
    pend_own_count = loop_iterations(TYPE, pend_desc.loop_mode, pend_desc.loop_count);

    pend_take = elem_takes_part(
      TYPE,
      pend_desc.intra,
      pend_desc.intra_invert,
      pend_desc.has_mask,
      pend_desc.signature,
      transparent
    );
    if (pend_desc.in_loop && pend_desc.iteration >= pend_own_count) begin
      pend_take = 1'b0;
    end
    // The restore pass carries the descriptor of the pass it follows, but runs only on the
    // collars whose words need it
    if (pend_desc.restore) begin
      pend_take = restore_take;
    end

    // A loop index past the field saturates, which still gives the all-zero pattern
    loop_index = {1'b0, pend_desc.iteration} + (ITER_W + 1)'(pend_desc.bg_index);
    case (pend_desc.bg_mode)
      BGM_LOOP: pend_index = loop_index[ITER_W] ? '1 : BG_INDEX_W'(loop_index);
      BGM_LAST: pend_index = pend_own_count - ONE_ITERATION;
      default:  pend_index = pend_desc.bg_index;
    endcase
  end

  assign pass_start = test_en && op.valid && op.first;
  assign op_accept  = test_en && op.valid && (op.first ? pend_take : cur_take);

  // The pending descriptor becomes current on the input edge of the first op,
  // so the last ops of the previous pass still see their own pass one stage on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_take      <= 1'b0;
      cur_set       <= BG_SOLID;
      cur_index     <= '0;
      cur_pattern   <= '0;
      cur_elem      <= '0;
      cur_iteration <= '0;
      cur_pairs     <= 1'b0;
      cur_pair_src  <= SRC_D;
    end else if (pass_start) begin
      cur_take      <= pend_take;
      cur_set       <= pend_desc.bg_set;
      cur_index     <= pend_index;
      cur_pattern   <= pend_desc.mask_pattern;
      cur_elem      <= pend_desc.elem_index;
      cur_iteration <= pend_desc.iteration;
      cur_pairs     <= pairs_reads(TYPE, pend_desc.pair);
      cur_pair_src  <= pend_desc.pair_src;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q <= '0;
    end else begin
      if (op_accept) begin
        op_q <= op;
      end
      op_q.valid <= op_accept;
    end
  end

endmodule
