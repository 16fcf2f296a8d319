// ABORT of a transparent run in one context. The context finishes the step it is in when that
// step belongs to a pass with a write, or stops at the next op boundary otherwise. Unless every
// word already holds its content, one restore pass then reads each word under the polarity it
// is left at and writes D. We track the polarity of the batch's words through the run for this.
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
    input src_e               head_write_src,
    input desc_t              head_desc,

    output logic  finishing,
    output logic  issue_ok,
    output logic  clear,
    output logic  load,
    output pass_t plan,
    output logic  from_p0,
    output src_e  p0_src,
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
  src_e p1_src;
  order_e order;
  logic [ADDR_W-1:0] stop_step;
  logic switch_source;
  logic past_stop;
  src_e polarity;

  logic in_write_step;
  logic at_write_step;
  logic decide;
  src_e p1_next;
  logic needed;

  // A started pass with a write, between two ops of one step
  assign in_write_step = head_march && head_write && pass_started && !at_lead;
  assign at_write_step = head_march && head_write && pass_started;

  assign finishing = (state == RESTORE_FINISH);
  assign issue_ok = !finishing || in_write_step;
  assign decide = finishing && !in_write_step;
  assign p1_next = at_write_step ? head_write_src : polarity;
  assign needed = any_issued && ((polarity != SRC_D) || (p1_next != SRC_D));
  assign clear = decide && needed;
  assign load = (state == RESTORE_LOAD);
  assign halt = (state == RESTORE_STOP);
  assign from_p0 = (state == RESTORE_RUN) && past_stop;
  assign p0_src = polarity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RESTORE_IDLE;
      any_issued <= 1'b0;
      last_desc <= '0;
      polarity <= SRC_D;
      finish_order <= ORDER_UP;
      p1_src <= SRC_D;
      order <= ORDER_UP;
      stop_step <= '0;
      switch_source <= 1'b0;
      past_stop <= 1'b0;
    end else if (launch) begin
      state <= RESTORE_IDLE;
      any_issued <= 1'b0;
      polarity <= SRC_D;
    end else if (idle) begin
      state <= RESTORE_IDLE;
    end else begin
      if (issue) begin
        any_issued <= 1'b1;
        if (!pass_started) begin
          last_desc <= head_desc;
        end
      end

      // Polarity left by each pass with a write, the restore pass included
      if (pass_end && head_write) begin
        polarity <= head_write_src;
      end

      case (state)
        RESTORE_IDLE: begin
          if (running && abort) begin
            state <= RESTORE_FINISH;
            finish_order <= (head_march && head_write && (pass_started || issue))
                ? head_desc.order : ORDER_UP;
          end
        end

        // A pass that ended while its last step finished leaves every word under P1, and the
        // restore keeps that pass's order
        RESTORE_FINISH: begin
          if (decide) begin
            state <= needed ? RESTORE_LOAD : RESTORE_STOP;
            p1_src <= p1_next;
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

  // Restore pass: read under P1 below the stop step and P0 from it on, then write D
  always_comb begin
    plan = '0;
    plan.kind = KIND_MARCH;
    plan.desc = last_desc;
    plan.desc.order = order;
    plan.desc.signature = 1'b0;
    plan.desc.has_mask = 1'b0;
    plan.desc.restore = 1'b1;
    plan.ops[0].src = p1_src;
    plan.ops[1].write = 1'b1;
    plan.ops[1].src = SRC_D;
    plan.op_last = OP_INDEX_W'(1);
    plan.step_last = depth_last;
    plan.has_write = 1'b1;
    plan.first_write = OP_INDEX_W'(1);
    plan.last_write_src = SRC_D;
  end

endmodule
