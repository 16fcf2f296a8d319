// One sequencer context runs the program over the collars of one batch. Its walker fetches the
// elements and plans the passes, which wait in a three-slot queue: a head register and a pair of
// slots behind it, read through a pointer. The issuer sends one op per cycle from the head and
// each descriptor ahead of its pass, and the context state follows the batch from launch through
// the drain of its last ops to done.
module cmb_seq_context
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_seq_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                   test_start,
    input logic                   start,
    input logic [NUM_COLLARS-1:0] start_collars,
    input logic                   hold,
    input logic                   abort_req,
    input logic                   restore_req,

    input logic                       transparent,
    input logic                       infield,
    input logic [GRANT_TIMEOUT_W-1:0] grant_timeout,

    input logic [NUM_COLLARS-1:0] collar_busy,
    input logic [NUM_COLLARS-1:0] collar_restore,
    input logic [NUM_COLLARS-1:0] collar_test,
    input logic [NUM_COLLARS-1:0] collar_wait,

    output logic                   fetch_req,
    output logic  [ELEM_IDX_W-1:0] fetch_index,
    input  logic                   fetch_take,
    input  logic                   elem_valid,
    input  elem_t                  elem,

    output op_word_t op,
    output logic     desc_valid,
    output desc_t    desc,
    output logic     test_active,
    output logic     grant_expire,

    output logic busy,
    output logic done,
    output logic held,
    output logic stopped
);

  localparam int unsigned SLOTS = 3;

  // Cycles from the last issued op until the collars' busy flags, as seen here, cover it
  localparam int unsigned SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // Cycles from dropping test_active until the collars' test-mode flags, as seen here, follow
  localparam int unsigned TEST_SETTLE = 5;
  localparam int unsigned TEST_SETTLE_W = $clog2(TEST_SETTLE + 1);

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_RUN,
    CTX_DRAIN
  } ctx_state_e;

  ctx_state_e state;

  logic [NUM_COLLARS-1:0] batch;
  logic launch_now;
  logic abort_seen;
  logic stopping;

  // Walker
  pass_t plan;
  logic push;
  logic walk_stopped;
  logic [GAP_W-1:0] write_gap_cycles;
  logic [ADDR_W-1:0] depth_last;

  // Grant wait and transparent ABORT
  logic grant_open;
  logic timed_out;
  logic finishing;
  logic restore_ok;
  logic restore_clear;
  logic restore_load;
  pass_t restore_plan;
  logic restore_written;
  logic restore_halt;
  logic restore_active;

  // Pass queue, slot 0 the head and slots 1 and 2 behind it
  pass_t [SLOTS-1:0] slot;
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_described;
  logic [SLOTS-1:0] slot_valid_next;
  logic [SLOTS-1:0] slot_described_next;
  logic behind_first;
  logic queue_full;
  logic [1:0] older;
  logic [1:0] younger;
  logic behind_any;
  logic [1:0] write_slot;
  logic [1:0] push_slot;
  logic head_load;
  pass_t head_source;
  logic pop;

  // Issuer
  logic [ADDR_W-1:0] step;
  logic [OP_INDEX_W-1:0] op_index;
  logic [REPEAT_W-1:0] repeat_count;
  logic [DELAY_W-1:0] delay_units;
  logic [TICK_W-1:0] delay_ticks;
  logic pass_started;
  logic at_lead;
  logic [GAP_W-1:0] gap_left;
  logic gap_block;
  logic step_end;
  logic delay_run;
  logic desc_allowed;
  logic desc_ripe;
  op_t head_op;
  logic head_march;
  logic head_delay;
  logic head_end;
  logic last_repeat;
  logic last_op;
  logic last_step;
  logic last_unit;
  logic last_tick;
  logic next_hammer;
  logic issue;
  logic pass_end;
  logic delay_end;
  logic [SLOTS-1:0] desc_candidate;
  logic [SLOTS-1:0] desc_pick;
  logic desc_send;
  desc_t desc_next;
  logic [SETTLE_W-1:0] quiet;
  logic [TEST_SETTLE_W-1:0] test_wait;
  logic batch_busy;
  logic batch_test;
  logic drained;
  logic released;

  assign launch_now = start && (state == CTX_IDLE);
  assign stopping   = abort_seen || abort_req || restore_halt || timed_out;
  assign batch_busy = |(collar_busy & batch);
  assign batch_test = |(collar_test & batch);

  // Walker
  cmb_seq_walker #(
      .GROUP(GROUP)
  ) u_walker (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_start      (test_start),
      .launch          (launch_now),
      .start_collars   (start_collars),
      .idle            (state == CTX_IDLE),
      .running         (state == CTX_RUN),
      .stopping        (stopping || restore_active),
      .transparent     (transparent),
      .fetch_req       (fetch_req),
      .fetch_index     (fetch_index),
      .fetch_take      (fetch_take),
      .elem_valid      (elem_valid),
      .elem            (elem),
      .room            (!queue_full),
      .plan            (plan),
      .push            (push),
      .stopped         (walk_stopped),
      .write_gap_cycles(write_gap_cycles),
      .depth_last      (depth_last)
  );

  // Grant wait
  cmb_seq_grant u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .idle         (state == CTX_IDLE),
      .infield      (infield),
      .grant_timeout(grant_timeout),
      .batch_wait   (|(collar_wait & batch)),
      .batch_test   (batch_test),
      .open         (grant_open),
      .expire       (grant_expire),
      .timed_out    (timed_out)
  );

  // Transparent ABORT and restore
  cmb_seq_restore u_restore (
      .clk         (clk),
      .rst_n       (rst_n),
      .launch      (launch_now),
      .idle        (state == CTX_IDLE),
      .running     (state == CTX_RUN),
      .abort       (restore_req),
      .issue       (issue),
      .step_end    (step_end),
      .pass_end    (pass_end),
      .pass_started(pass_started),
      .at_lead     (at_lead),
      .step        (step),
      .depth_last  (depth_last),
      .head_march  (head_march),
      .head_write  (slot[0].has_write),
      .head_desc   (slot[0].desc),
      .settled     (quiet == SETTLE_W'(SETTLE)),
      .batch_need  (|(collar_restore & batch)),
      .finishing   (finishing),
      .issue_ok    (restore_ok),
      .clear       (restore_clear),
      .load        (restore_load),
      .plan        (restore_plan),
      .written     (restore_written),
      .halt        (restore_halt)
  );

  assign restore_active = finishing || restore_load || restore_halt || (restore_req && busy);

  // Head of the queue
  assign head_op = slot[0].ops[op_index];
  assign head_march = slot_valid[0] && (slot[0].kind == KIND_MARCH);
  assign head_delay = slot_valid[0] && (slot[0].kind == KIND_DELAY);
  assign head_end = slot_valid[0] && (slot[0].kind == KIND_END);

  assign issue = (state == CTX_RUN) && !stopping && !hold && head_march && slot_described[0]
      && (pass_started || desc_ripe) && grant_open && !gap_block && restore_ok;
  assign step_end = issue && last_repeat && last_op;
  assign pass_end = step_end && last_step;
  assign delay_run = (state == CTX_RUN) && !stopping && !finishing && head_delay;
  assign delay_end = delay_run && last_unit && last_tick;
  assign pop = pass_end || delay_end;

  // Order behind the head
  assign older = behind_first ? 2'd2 : 2'd1;
  assign younger = behind_first ? 2'd1 : 2'd2;
  assign behind_any = slot_valid[older];
  assign write_slot = behind_any ? younger : older;
  assign push_slot = slot_valid[0] ? write_slot : 2'd0;

  // Next descriptor: the oldest march slot not yet described
  always_comb begin
    logic [SLOTS-1:0] ordered;

    for (int unsigned i = 0; i < SLOTS; i++) begin
      desc_candidate[i] = slot_valid[i] && (slot[i].kind == KIND_MARCH) && !slot_described[i];
    end

    ordered = {desc_candidate[younger], desc_candidate[older], desc_candidate[0]};
    ordered = ordered & ~(ordered - SLOTS'(1));
    desc_pick = '0;
    desc_pick[0] = ordered[0];
    desc_pick[older] = ordered[1];
    desc_pick[younger] = ordered[2];
  end

  assign desc_send = (state == CTX_RUN) && !stopping && !finishing && desc_allowed
      && (desc_candidate != '0);

  always_comb begin
    desc_next = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      desc_next |= desc_pick[i] ? slot[i].desc : '0;
    end
  end

  // Queue update: mark, pop, push
  always_comb begin
    logic [SLOTS-1:0] marked_described;

    marked_described = slot_described | (desc_send ? desc_pick : '0);
    slot_valid_next = slot_valid;
    slot_described_next = marked_described;

    if (pop) begin
      slot_valid_next[0] = behind_any || push;
      slot_described_next[0] = behind_any && marked_described[older];
      slot_valid_next[older] = 1'b0;
      slot_described_next[older] = 1'b0;
      if (push && behind_any) begin
        slot_valid_next[younger] = 1'b1;
        slot_described_next[younger] = 1'b0;
      end
    end else if (push) begin
      slot_valid_next[push_slot] = 1'b1;
      slot_described_next[push_slot] = 1'b0;
    end

    // The restore pass enters an emptied queue as its head
    if (restore_load) begin
      slot_valid_next[0] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_described <= '0;
      behind_first <= 1'b0;
      queue_full <= 1'b0;
    end else if (launch_now || restore_clear) begin
      slot_valid <= '0;
      slot_described <= '0;
      behind_first <= 1'b0;
      queue_full <= 1'b0;
    end else begin
      slot_valid <= slot_valid_next;
      slot_described <= slot_described_next;
      queue_full <= &slot_valid_next;
      if (pop && behind_any) begin
        behind_first <= !behind_first;
      end
    end
  end

  // The pop only loads the head. The slots behind it take a plan on push alone, and a plan
  // that a pop moves straight to the head lands in a slot that stays invalid.
  assign head_load   = pop || !slot_valid[0];
  assign head_source = behind_any ? slot[older] : (restore_load ? restore_plan : plan);

  // The slots are data qualified by slot_valid, so they take no reset, which keeps the reset
  // tree off the whole pass queue
  always_ff @(posedge clk) begin
    if (head_load) begin
      slot[0] <= head_source;
    end
    for (int unsigned i = 1; i < SLOTS; i++) begin
      if (push && slot_valid[0] && (write_slot == 2'(i))) begin
        slot[i] <= plan;
      end
    end
  end

  // Issue counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
      op_index <= '0;
      repeat_count <= '0;
      delay_units <= '0;
      delay_ticks <= '0;
      pass_started <= 1'b0;
    end else if (pop || launch_now || restore_clear) begin
      step <= '0;
      op_index <= '0;
      repeat_count <= '0;
      delay_units <= '0;
      delay_ticks <= '0;
      pass_started <= 1'b0;
    end else begin
      if (issue) begin
        pass_started <= 1'b1;
        if (!last_repeat) begin
          repeat_count <= repeat_count + REPEAT_W'(1);
        end else begin
          repeat_count <= '0;
          if (!last_op) begin
            op_index <= op_index + OP_INDEX_W'(1);
          end else begin
            op_index <= '0;
            step <= step + ADDR_W'(1);
          end
        end
      end

      // A delay keeps counting under hold
      if (delay_run) begin
        if (last_tick) begin
          delay_ticks <= '0;
          delay_units <= delay_units + DELAY_W'(1);
        end else begin
          delay_ticks <= delay_ticks + TICK_W'(1);
        end
      end
    end
  end

  // End flags, one cycle ahead of the counters they compare. A new head starts from zero counts.
  assign next_hammer = slot[0].ops[op_index+OP_INDEX_W'(1)].hammer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_op <= 1'b0;
      last_repeat <= 1'b0;
      last_step <= 1'b0;
      last_unit <= 1'b0;
      last_tick <= 1'b0;
    end else if (head_load) begin
      last_op <= (head_source.op_last == '0);
      last_repeat <= !head_source.ops[0].hammer || (head_source.repeat_last == '0);
      last_step <= (head_source.step_last == '0);
      last_unit <= (head_source.delay_last == '0);
      last_tick <= (head_source.tick_last == '0);
    end else begin
      if (issue) begin
        if (!last_repeat) begin
          last_repeat <= !head_op.hammer || (repeat_count + REPEAT_W'(1) == slot[0].repeat_last);
        end else if (!last_op) begin
          last_op <= (op_index + OP_INDEX_W'(1) == slot[0].op_last);
          last_repeat <= !next_hammer || (slot[0].repeat_last == '0);
        end else begin
          last_op <= (slot[0].op_last == '0);
          last_repeat <= !slot[0].ops[0].hammer || (slot[0].repeat_last == '0);
          last_step <= (step + ADDR_W'(1) == slot[0].step_last);
        end
      end

      if (delay_run) begin
        if (last_tick) begin
          last_tick <= (slot[0].tick_last == '0);
          last_unit <= (delay_units + DELAY_W'(1) == slot[0].delay_last);
        end else begin
          last_tick <= (delay_ticks + TICK_W'(1) == slot[0].tick_last);
        end
      end
    end
  end

  // Descriptor pacing: the next one goes after this pass's first op, two cycles before its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_allowed <= 1'b0;
      desc_ripe <= 1'b0;
    end else if (launch_now || restore_clear) begin
      desc_allowed <= 1'b1;
      desc_ripe <= 1'b0;
    end else begin
      desc_ripe <= !desc_send;
      if (desc_send) begin
        desc_allowed <= 1'b0;
      end else if (issue && !pass_started) begin
        desc_allowed <= 1'b1;
      end
    end
  end

  // First issue at each address, and the write gap in front of an element's first write at each
  // step. The gap counts down in every idle cycle, held ones included.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_lead   <= 1'b1;
      gap_left  <= '0;
      gap_block <= 1'b0;
    end else if (head_load || launch_now || restore_clear) begin
      at_lead   <= 1'b1;
      gap_left  <= '0;
      gap_block <= 1'b0;
    end else if (issue) begin
      at_lead <= last_repeat && last_op;
      if (last_repeat && !last_op && slot[0].has_write
          && (op_index + OP_INDEX_W'(1) == slot[0].first_write)) begin
        gap_left  <= write_gap_cycles;
        gap_block <= (write_gap_cycles != '0);
      end else begin
        gap_left  <= '0;
        gap_block <= 1'b0;
      end
    end else if (gap_left != '0) begin
      gap_left  <= gap_left - GAP_W'(1);
      gap_block <= (gap_left != GAP_W'(1));
    end
  end

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op <= '0;
      desc_valid <= 1'b0;
      desc <= '0;
    end else begin
      op <= '0;
      if (issue) begin
        op.valid <= 1'b1;
        op.first <= !pass_started;
        op.lead <= at_lead;
        op.last <= last_repeat && last_op;
        op.write <= head_op.write;
        op.src <= head_op.src;
        op.mask <= head_op.mask;
        op.op_index <= op_index;
        op.written <= restore_written && at_lead;
      end
      desc_valid <= desc_send;
      if (desc_send) begin
        desc <= desc_next;
      end
    end
  end

  // Context state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= '0;
    end else if (issue) begin
      quiet <= '0;
    end else if (quiet != SETTLE_W'(SETTLE)) begin
      quiet <= quiet + SETTLE_W'(1);
    end
  end

  assign drained  = (quiet == SETTLE_W'(SETTLE)) && !batch_busy && walk_stopped;
  assign released = (test_wait == TEST_SETTLE_W'(TEST_SETTLE)) && !batch_test;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CTX_IDLE;
      batch <= '0;
      abort_seen <= 1'b0;
      test_active <= 1'b0;
      test_wait <= '0;
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        CTX_IDLE: begin
          if (start) begin
            state <= CTX_RUN;
            batch <= start_collars;
            abort_seen <= 1'b0;
            test_active <= 1'b1;
            busy <= 1'b1;
          end
        end

        CTX_RUN: begin
          abort_seen <= abort_seen || abort_req;
          // The last op has already passed the collars' test_en gate when test_active drops,
          // and each collar keeps its macro until its own ops have completed.
          if (stopping || (head_end && !restore_active)) begin
            state <= CTX_DRAIN;
            test_active <= 1'b0;
            test_wait <= '0;
          end
        end

        CTX_DRAIN: begin
          if (test_wait != TEST_SETTLE_W'(TEST_SETTLE)) begin
            test_wait <= test_wait + TEST_SETTLE_W'(1);
          end
          if (drained && released) begin
            state <= CTX_IDLE;
            batch <= '0;
            busy  <= 1'b0;
            done  <= 1'b1;
          end
        end

        default: state <= CTX_IDLE;
      endcase
    end
  end

  // Stopped: no op can leave before hold drops, and the last one has settled. Not once
  // test_active has fallen, because the collars' repair analysis follows.
  assign stopped = !busy || (hold && (quiet == SETTLE_W'(SETTLE)) && test_active);

  // Held: stopped at an op of a march pass. A delay at the head keeps counting under hold, and
  // an empty head may still turn into one, so neither counts.
  assign held = stopped && (!busy || head_march);

endmodule
