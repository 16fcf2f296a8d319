// Bound assertions inside one sequencer context: held flag in a retention delay, reset state,
// descriptor pair fields, end flags, queue order and the restore decision
module cmb_seq_context_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned SLOTS   = 3,
    parameter int unsigned ISSUE_W = 1,
    parameter int unsigned DELAY_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic busy,
    input logic done,
    input logic held,
    input logic test_active,
    input op_word_t op,
    input logic desc_valid,
    input desc_t desc,
    input logic [ELEM_IDX_W-1:0] fetch_index,
    input logic elem_valid,
    input elem_t elem,

    // Context internals
    input logic                   idle,
    input logic                   head_delay,
    input logic [NUM_COLLARS-1:0] batch,
    input logic [  NUM_TYPES-1:0] present,
    input logic                   abort_seen,
    input logic                   in_loop,
    input logic [     ITER_W-1:0] iteration,
    input logic [      SLOTS-1:0] slot_valid,
    input logic [      SLOTS-1:0] slot_described,
    input logic [    ISSUE_W-1:0] issue_count,
    input logic [    DELAY_W-1:0] delay_count,
    input logic                   pass_started,
    input logic                   desc_allowed,

    // End flags against the compares they stand for
    input logic       head_valid,
    input logic       last_op,
    input logic       last_repeat,
    input logic       last_step,
    input logic       last_unit,
    input logic       last_tick,
    input logic       at_lead,
    input logic       compare_op,
    input logic       compare_repeat,
    input logic       compare_step,
    input logic       compare_unit,
    input logic       compare_tick,
    input logic       compare_lead,
    input logic [1:0] older,
    input logic [1:0] younger,

    // Restore decision after a transparent ABORT
    input logic restore_decide,
    input logic restore_settled,
    input logic restore_need,
    input logic restore_clear,
    input logic restore_halt
);

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  cmb_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  default disable iff (!rst_n || !reset_seen);

  // A retention delay keeps counting under hold, so the context is not held yet
  a_delay_not_held :
  assert property (busy && head_delay |-> !held)
  else $error("context reports held while a retention delay counts");

  // Reset state, from the first cycle after reset up to and including the first start
  logic launched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launched <= 1'b0;
    end else if (start) begin
      launched <= 1'b1;
    end
  end

  a_reset_idle :
  assert property (!launched |-> idle && !busy && !done && held && !test_active && !abort_seen
                   && batch == '0 && present == '0)
  else $error("context not idle before its first launch");

  a_reset_outputs :
  assert property (!launched |-> op == '0 && !desc_valid && desc == '0)
  else $error("context drives an op or descriptor before its first launch");

  a_reset_walker :
  assert property (!launched |-> !in_loop && iteration == '0)
  else $error("context walker inside a loop before its first launch");

  a_reset_queue :
  assert property (!launched |-> slot_valid == '0 && slot_described == '0)
  else $error("context pass queue not empty before its first launch");

  // Pair fields of every element that arrived, by index. A descriptor carries those of its own
  // element unchanged. The program cannot change while the context runs, so the last arrival
  // at an index is the element that a later descriptor describes.
  logic [(1 << ELEM_IDX_W)-1:0] arrived_valid;
  pair_e [(1 << ELEM_IDX_W)-1:0] arrived_pair;
  src_e [(1 << ELEM_IDX_W)-1:0] arrived_pair_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_valid <= '0;
      arrived_pair <= '{default: PAIR_OFF};
      arrived_pair_src <= '{default: SRC_D};
    end else if (elem_valid) begin
      arrived_valid[fetch_index] <= 1'b1;
      arrived_pair[fetch_index] <= elem.pair;
      arrived_pair_src[fetch_index] <= elem.pair_src;
    end
  end

  a_desc_pair :
  assert property (desc_valid |-> arrived_valid[desc.elem_index]
                   && desc.pair == arrived_pair[desc.elem_index]
                   && desc.pair_src == arrived_pair_src[desc.elem_index])
  else $error("descriptor of element %0d: pair %0d source %0d, element has %0d source %0d",
              $sampled(desc.elem_index), $sampled(desc.pair), $sampled(desc.pair_src),
              $sampled(arrived_pair[desc.elem_index]), $sampled(arrived_pair_src[desc.elem_index]));

  a_reset_issuer :
  assert property (!launched |-> issue_count == '0 && delay_count == '0 && !pass_started
                   && !desc_allowed)
  else $error("context issuer not cleared before its first launch");

  // Registered end flags equal the compares of the head and its counters
  a_end_flags :
  assert property (head_valid |-> last_op == compare_op && last_repeat == compare_repeat
                   && last_step == compare_step && last_unit == compare_unit
                   && last_tick == compare_tick)
  else $error("end flags op %0b repeat %0b step %0b unit %0b tick %0b, compares %0b %0b %0b %0b %0b",
              $sampled(last_op), $sampled(last_repeat), $sampled(last_step), $sampled(last_unit),
              $sampled(last_tick), $sampled(compare_op), $sampled(compare_repeat),
              $sampled(compare_step), $sampled(compare_unit), $sampled(compare_tick));

  // The lead flag marks the first issue at an address, in every mode
  a_lead :
  assert property (head_valid |-> at_lead == compare_lead)
  else $error("lead flag %0b with op index and repeat at %0b", $sampled(at_lead),
              $sampled(compare_lead));

  // The queue fills from the head, then the older slot behind it, then the younger
  a_queue_order :
  assert property ((!slot_valid[older] || slot_valid[0])
                   && (!slot_valid[younger] || slot_valid[older])
                   && older != younger && older != 2'd0 && younger != 2'd0)
  else $error("pass queue valid %b out of order, older slot %0d", $sampled(slot_valid),
              $sampled(older));

  // An empty slot carries no descriptor mark
  a_described_valid :
  assert property ((slot_described & ~slot_valid) == '0)
  else $error("pass queue marks an empty slot described: valid %b described %b",
              $sampled(slot_valid), $sampled(slot_described));

  // The restore is decided once the last op has settled in the collars, and runs only when a
  // collar of the batch has asked for it
  a_restore_settled :
  assert property (restore_decide |-> restore_settled)
  else $error("restore decided before the last op settled in the collars");

  a_restore_asked :
  assert property (restore_clear |-> restore_need)
  else $error("restore pass loaded with no collar of the batch asking for it");

  a_restore_skipped :
  assert property (restore_decide && !restore_need |=> restore_halt)
  else $error("context goes on after an ABORT that no collar needs restored");

  // The written mark only goes on a restore read
  a_written_read :
  assert property (op.valid && op.written |-> op.lead && !op.write)
  else $error("written mark on an op that is not a restore read");

endmodule

bind cmb_seq_context cmb_seq_context_checker #(
    .SLOTS  (SLOTS),
    .ISSUE_W(ADDR_W + OP_INDEX_W + REPEAT_W),
    .DELAY_W(DELAY_W + TICK_W)
) u_context_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .busy          (busy),
    .done          (done),
    .held          (held),
    .test_active   (test_active),
    .op            (op),
    .desc_valid    (desc_valid),
    .desc          (desc),
    .fetch_index   (fetch_index),
    .elem_valid    (elem_valid),
    .elem          (elem),
    .idle          (state == CTX_IDLE),
    .head_delay    (head_delay),
    .batch         (batch),
    .present       (u_walker.present),
    .abort_seen    (abort_seen),
    .in_loop       (u_walker.in_loop),
    .iteration     (u_walker.iteration),
    .slot_valid    (slot_valid),
    .slot_described(slot_described),
    .issue_count   ({step, op_index, repeat_count}),
    .delay_count   ({delay_units, delay_ticks}),
    .pass_started  (pass_started),
    .desc_allowed  (desc_allowed),
    .head_valid    (slot_valid[0]),
    .last_op       (last_op),
    .last_repeat   (last_repeat),
    .last_step     (last_step),
    .last_unit     (last_unit),
    .last_tick     (last_tick),
    .at_lead       (at_lead),
    .compare_op    (op_index == slot[0].op_last),
    .compare_repeat(!head_op.hammer || (repeat_count == slot[0].repeat_last)),
    .compare_step  (step == slot[0].step_last),
    .compare_unit  (delay_units == slot[0].delay_last),
    .compare_tick  (delay_ticks == slot[0].tick_last),
    .compare_lead  ((op_index == '0) && (repeat_count == '0)),
    .older         (older),
    .younger       (younger),
    .restore_decide (u_restore.decide),
    .restore_settled(quiet == SETTLE_W'(SETTLE)),
    .restore_need   (|(collar_restore & batch)),
    .restore_clear  (restore_clear),
    .restore_halt   (restore_halt)
);
