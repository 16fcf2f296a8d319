// ABORT of a transparent run in one context. The context finishes the step it is in when that
// step belongs to a pass with a write, or stops at the next op boundary otherwise. Once the last
// op has reached the collars, we ask them whether any word is left under a pattern other than
// solid D. If one is, one restore pass reads each word and writes D. The collars know their own
// patterns, and we only mark the reads of the steps that the aborted pass has written.
module cmb_seq_restore
  import cmb_pkg::*;
  import cmb_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic launch,
    input logic idle,
    input logic running,
    input logic abort,

    input logic               issue,
    input logic               step_end,
    input logic               pass_end,
    input logic               pass_started,
    input logic               at_lead,
    input logic  [ADDR_W-1:0] step,
    input logic  [ADDR_W-1:0] depth_last,
    input logic               head_march,
    input logic               head_write,
    input desc_t              head_desc,
    input logic               settled,
    input logic               batch_need,

    output logic  finishing,
    output logic  issue_ok,
    output logic  clear,
    output logic  load,
    output pass_t plan,
    output logic  written,
    output logic  halt
);

  typedef enum logic [2:0] {
    RESTORE_IDLE,
    RESTORE_FINISH,
    RESTORE_LOAD,
    RESTORE_RUN,
    RESTORE_STOP
  } restore_state_e;

  restore_state_e state;

  logic any_issued;
  desc_t last_desc;
  order_e finish_order;
  order_e order;
  logic [ADDR_W-1:0] stop_step;
  logic switch_source;
  logic past_stop;

  logic in_write_step;
  logic at_write_step;
  logic decide;
  logic needed;

  // A started pass with a write, between two ops of one step
  assign in_write_step = head_march && head_write && pass_started && !at_lead;
  assign at_write_step = head_march && head_write && pass_started;

  assign finishing = (state == RESTORE_FINISH);
  // The ABORT stops issue in its own cycle, before the state below has moved, because it also
  // drops the hold that may have kept the next op back
  assign issue_ok = !(finishing || ((state == RESTORE_IDLE) && running && abort)) || in_write_step;
  assign decide = finishing && !in_write_step && settled;
  assign needed = any_issued && batch_need;
  assign clear = decide && needed;
  assign load = (state == RESTORE_LOAD);
  assign halt = (state == RESTORE_STOP);
  assign written = (state == RESTORE_RUN) && switch_source && !past_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RESTORE_IDLE;
      any_issued <= 1'b0;
      last_desc <= '0;
      finish_order <= ORDER_UP;
      order <= ORDER_UP;
      stop_step <= '0;
      switch_source <= 1'b0;
      past_stop <= 1'b0;
    end else if (launch) begin
      state <= RESTORE_IDLE;
      any_issued <= 1'b0;
    end else if (idle) begin
      state <= RESTORE_IDLE;
    end else begin
      if (issue) begin
        any_issued <= 1'b1;
        if (!pass_started) begin
          last_desc <= head_desc;
        end
      end

      case (state)
        RESTORE_IDLE: begin
          if (running && abort) begin
            state <= RESTORE_FINISH;
            finish_order <= (head_march && head_write && (pass_started || issue))
                ? head_desc.order : ORDER_UP;
          end
        end

        // A pass that ended while its last step finished leaves every word under its resting
        // pattern, and the restore keeps that pass's order
        RESTORE_FINISH: begin
          if (decide) begin
            state <= needed ? RESTORE_LOAD : RESTORE_STOP;
            order <= at_write_step ? head_desc.order : finish_order;
            stop_step <= step;
            switch_source <= at_write_step;
            past_stop <= 1'b0;
          end
        end

        RESTORE_LOAD: state <= RESTORE_RUN;

        RESTORE_RUN: begin
          if (step_end && switch_source && (step + ADDR_W'(1) == stop_step)) begin
            past_stop <= 1'b1;
          end
          if (pass_end) begin
            state <= RESTORE_STOP;
          end
        end

        default: ;
      endcase
    end
  end

  // Restore pass: read, with the steps below the stop step marked, then write D
  always_comb begin
    plan = '0;
    plan.kind = KIND_MARCH;
    plan.desc = last_desc;
    plan.desc.order = order;
    plan.desc.signature = 1'b0;
    plan.desc.has_mask = 1'b0;
    plan.desc.restore = 1'b1;
    plan.ops[0].src = SRC_D;
    plan.ops[1].write = 1'b1;
    plan.ops[1].src = SRC_D;
    plan.op_last = OP_INDEX_W'(1);
    plan.step_last = depth_last;
    plan.has_write = 1'b1;
    plan.first_write = OP_INDEX_W'(1);
  end

endmodule
