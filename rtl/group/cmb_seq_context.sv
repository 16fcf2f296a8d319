// One sequencer context runs the program over the collars of one batch. A walker fetches the
// elements in program order, resolves loops and works out for each pass which collar types take
// part and the barrier (the deepest such depth), dropping passes that nobody takes part in. The
// planned passes wait in a three-slot queue, and the issuer sends one op per cycle from the head
// slot and each descriptor ahead of its pass.
module cmb_seq_context
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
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

    input logic [NUM_COLLARS-1:0] collar_busy,
    input logic [NUM_COLLARS-1:0] collar_test,

    output logic                   fetch_req,
    output logic  [ELEM_IDX_W-1:0] fetch_index,
    input  logic                   fetch_take,
    input  logic                   elem_valid,
    input  elem_t                  elem,

    output op_word_t op,
    output logic     desc_valid,
    output desc_t    desc,
    output logic     test_active,

    output logic busy,
    output logic done,
    output logic held
);

  localparam int unsigned OP_INDEX_W = $clog2(MAX_OPS);
  localparam int unsigned REPEAT_W = 8;
  localparam int unsigned DELAY_W = 24;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned TICK_W = (1 << SHIFT_W) - 1;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned BY_DEPTH = 0;
  localparam int unsigned BY_WIDTH = 1;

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

  typedef enum logic [2:0] {
    WALK_FETCH,
    WALK_WAIT,
    WALK_EVAL,
    WALK_PLAN,
    WALK_STOP,
    WALK_READY,
    WALK_REPLAY
  } walk_state_e;

  // One planned pass, a delay or the end of the program
  typedef struct packed {
    kind_e                 kind;
    desc_t                 desc;
    op_t [MAX_OPS-1:0]     ops;
    logic [OP_INDEX_W-1:0] op_last;
    logic [REPEAT_W-1:0]   repeat_last;
    logic [ADDR_W-1:0]     step_last;
    logic [DELAY_W-1:0]    delay_last;
    logic [TICK_W-1:0]     tick_last;
  } pass_t;

  // Type table of this group
  function automatic logic [NUM_COLLARS-1:0] collars_of_type(input int unsigned type_id);
    logic [NUM_COLLARS-1:0] result;
    for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
      result[c] = (mem_type(GROUP, c) == type_id);
    end
    return result;
  endfunction

  // Types that beat type_id in a maximum of depth or of width
  function automatic logic [NUM_TYPES-1:0] beaten_by(input int unsigned type_id,
                                                     input int unsigned which_field);
    logic [NUM_TYPES-1:0] result;
    int unsigned mine;
    int unsigned other;
    for (int unsigned u = 0; u < NUM_TYPES; u++) begin
      mine = (which_field == BY_DEPTH) ? MEM_TYPES[type_id].depth : MEM_TYPES[type_id].width;
      other = (which_field == BY_DEPTH) ? MEM_TYPES[u].depth : MEM_TYPES[u].width;
      result[u] = (other > mine) || ((other == mine) && (u < type_id));
    end
    return result;
  endfunction

  ctx_state_e state;
  walk_state_e walk_state;

  logic [NUM_COLLARS-1:0] batch;
  logic [NUM_TYPES-1:0] present;
  logic launch_now;
  logic abort_seen;
  logic stopping;

  // Walker
  elem_t work_elem;
  logic [ELEM_IDX_W-1:0] work_index;
  elem_t loop_elem;
  logic [ELEM_IDX_W-1:0] loop_index;
  logic in_loop;
  logic [ITER_W-1:0] iteration;
  logic [ITER_W-1:0] iteration_last;
  logic iteration_active;
  logic [NUM_TYPES-1:0][ITER_W-1:0] type_limit;

  logic [NUM_TYPES-1:0] widest;
  logic [ITER_W-1:0] batch_width;
  logic [ITER_W-1:0] batch_levels;
  logic [NUM_TYPES-1:0][ITER_W-1:0] type_base;
  logic [ITER_W-1:0] batch_base;
  logic enter_loop;

  logic [NUM_TYPES-1:0] fresh_runs;
  logic [NUM_TYPES-1:0] fresh_part;
  logic [NUM_TYPES-1:0] in_count;
  logic [NUM_TYPES-1:0] first_in_count;
  logic [NUM_TYPES-1:0] next_in_count;
  logic [NUM_TYPES-1:0] loop_part;
  logic [NUM_TYPES-1:0] takes_part;
  logic [NUM_TYPES-1:0] deepest;
  logic [ADDR_W-1:0] barrier_last;
  logic [MAX_OPS-1:0] op_used;
  logic has_mask;
  logic fresh_mask;
  loop_mode_e plan_loop_mode;
  logic [7:0] plan_loop_count;
  pass_t plan;
  logic plan_march;
  logic plan_delay;
  logic plan_keep;
  logic plan_room;
  logic plan_done;
  logic loop_again;
  logic walk_stopped;

  // Pass queue
  pass_t [SLOTS-1:0] slot;
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_described;
  pass_t [SLOTS-1:0] slot_next;
  logic [SLOTS-1:0] slot_valid_next;
  logic [SLOTS-1:0] slot_described_next;
  logic push;
  logic pop;

  // Issuer
  logic [ADDR_W-1:0] step;
  logic [OP_INDEX_W-1:0] op_index;
  logic [REPEAT_W-1:0] repeat_count;
  logic [DELAY_W-1:0] delay_units;
  logic [TICK_W-1:0] delay_ticks;
  logic pass_started;
  logic desc_allowed;
  logic desc_ripe;
  op_t head_op;
  logic head_march;
  logic head_delay;
  logic head_end;
  logic last_repeat;
  logic last_op;
  logic last_step;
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
  logic prefetching;
  logic replay;
  // Only the class and the ops of an arriving element are read before it is registered
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t arrival;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drained;
  logic released;

  assign launch_now = start && (state == CTX_IDLE);
  assign stopping   = abort_seen || abort_req;
  assign batch_busy = |(collar_busy & batch);
  assign batch_test = |(collar_test & batch);

  // Batch types and widest type
  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
    localparam logic [NUM_COLLARS-1:0] COLLARS = collars_of_type(t);
    localparam logic [NUM_TYPES-1:0] DEEPER = beaten_by(t, BY_DEPTH);
    localparam logic [NUM_TYPES-1:0] WIDER = beaten_by(t, BY_WIDTH);
    localparam logic [ITER_W-1:0] LEVELS = ITER_W'(type_levels(t));
    localparam logic [ITER_W-1:0] WIDTH = ITER_W'(MEM_TYPES[t].width);
    localparam logic HAS_MASK = MEM_TYPES[t].mask_bytes != 0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        present[t] <= 1'b0;
      end else if (launch_now) begin
        present[t] <= |(start_collars & COLLARS);
      end
    end

    assign widest[t] = present[t] && !(|(present & WIDER));

    always_comb begin
      case (work_elem.loop_mode)
        LOOP_LOG2B: type_base[t] = LEVELS;
        LOOP_B: type_base[t] = WIDTH;
        default: type_base[t] = '0;
      endcase
    end

    // Take part in a fresh element. The count flag may lag by a cycle because in_loop and
    // iteration settle at least two cycles before the element arrives. A launch clears the
    // loop, so the flag is set at once for an element taken from the prefetch.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_count[t] <= 1'b1;
      end else if (launch_now) begin
        in_count[t] <= 1'b1;
      end else begin
        in_count[t] <= !in_loop || (iteration < type_limit[t]);
      end
    end

    assign fresh_runs[t] = intra_runs(t, arrival.intra, arrival.intra_invert);
    assign fresh_part[t] = present[t] && in_count[t] && fresh_runs[t] && (HAS_MASK || !fresh_mask);

    // Count flags of the first and the next iteration of a loop
    assign first_in_count[t] = (type_base[t] + ITER_W'(work_elem.loop_count)) != '0;
    assign next_in_count[t] = ({1'b0, iteration} + (ITER_W + 1)'(1)) < {1'b0, type_limit[t]};

    assign deepest[t] = takes_part[t] && !(|(takes_part & DEEPER));
  end

  always_comb begin
    batch_width  = '0;
    batch_levels = '0;
    barrier_last = '0;
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      batch_width |= widest[t] ? ITER_W'(MEM_TYPES[t].width) : '0;
      batch_levels |= widest[t] ? ITER_W'(type_levels(t)) : '0;
      barrier_last |= deepest[t] ? ADDR_W'(MEM_TYPES[t].depth - 1) : '0;
    end
  end

  always_comb begin
    case (work_elem.loop_mode)
      LOOP_LOG2B: batch_base = batch_levels;
      LOOP_B: batch_base = batch_width;
      default: batch_base = '0;
    endcase
  end

  // Element fields of the pass
  always_comb begin
    for (int unsigned k = 0; k < MAX_OPS; k++) begin
      op_used[k] = (k < work_elem.op_count);
    end
  end

  assign has_mask = |(op_used & {work_elem.ops[7].mask, work_elem.ops[6].mask,
      work_elem.ops[5].mask, work_elem.ops[4].mask, work_elem.ops[3].mask,
      work_elem.ops[2].mask, work_elem.ops[1].mask, work_elem.ops[0].mask});

  always_comb begin
    fresh_mask = 1'b0;
    for (int unsigned k = 0; k < MAX_OPS; k++) begin
      fresh_mask |= (k < arrival.op_count) && arrival.ops[k].mask;
    end
  end

  assign plan_loop_mode  = in_loop ? loop_elem.loop_mode : work_elem.loop_mode;
  assign plan_loop_count = in_loop ? loop_elem.loop_count : work_elem.loop_count;

  always_comb begin
    plan = '0;
    plan.kind = work_elem.kind;
    plan.desc.elem_index = work_index;
    plan.desc.iteration = in_loop ? iteration : '0;
    plan.desc.in_loop = in_loop;
    plan.desc.order = (work_elem.order == ORDER_DOWN) ? ORDER_DOWN : ORDER_UP;
    plan.desc.walk = work_elem.walk;
    plan.desc.complement = work_elem.complement;
    plan.desc.bg_set = work_elem.bg_set;
    plan.desc.bg_mode = work_elem.bg_mode;
    plan.desc.bg_index = work_elem.bg_index;
    plan.desc.intra = work_elem.intra;
    plan.desc.intra_invert = work_elem.intra_invert;
    plan.desc.loop_mode = plan_loop_mode;
    plan.desc.loop_count = plan_loop_count;
    plan.desc.has_mask = has_mask;
    plan.desc.mask_pattern = work_elem.mask_pattern;
    plan.ops = work_elem.ops;
    plan.op_last = OP_INDEX_W'(work_elem.op_count - 4'd1);
    plan.repeat_last = (work_elem.hammer_count == '0) ? '0 : work_elem.hammer_count - 8'd1;
    plan.step_last = barrier_last;
    plan.delay_last = work_elem.delay_count - DELAY_W'(1);
    plan.tick_last = TICK_W'((1 << work_elem.delay_shift) - 1);
  end

  assign plan_march = (work_elem.kind == KIND_MARCH) && (takes_part != '0);
  assign plan_delay = (work_elem.kind == KIND_DELAY) && (work_elem.delay_count != '0);
  assign plan_keep = plan_march || plan_delay || (work_elem.kind == KIND_END);
  assign plan_room = !slot_valid[SLOTS-1];
  assign plan_done = (walk_state == WALK_PLAN) && !stopping && (plan_room || !plan_keep);
  assign push = plan_done && plan_keep;

  // A loop ends early once an iteration had nothing to run, because every later one is empty too
  assign loop_again = in_loop && work_elem.loop_end && (iteration != iteration_last)
      && (iteration_active || plan_march || plan_delay);

  assign enter_loop = !in_loop && work_elem.loop_begin
      && (work_elem.kind == KIND_MARCH || work_elem.kind == KIND_DELAY);

  // The first element is fetched at START while the context is idle, and kept until the launch
  assign prefetching = (state == CTX_IDLE) && !launch_now;
  assign replay = (walk_state == WALK_REPLAY);
  assign arrival = replay ? work_elem : elem;
  assign fetch_req = (((state == CTX_RUN) && !stopping) || prefetching) && (walk_state == WALK_FETCH);
  assign fetch_index = work_index;

  // Walker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state <= WALK_STOP;
      work_elem <= '0;
      work_index <= '0;
      loop_elem <= '0;
      loop_index <= '0;
      in_loop <= 1'b0;
      iteration <= '0;
      iteration_last <= '0;
      iteration_active <= 1'b0;
      type_limit <= '0;
      takes_part <= '0;
      loop_part <= '0;
    end else if (launch_now) begin
      in_loop <= 1'b0;
      iteration <= '0;
      iteration_active <= 1'b0;
      if (walk_state == WALK_READY) begin
        walk_state <= WALK_REPLAY;
      end else if ((walk_state == WALK_WAIT) && elem_valid) begin
        work_elem  <= elem;
        walk_state <= WALK_REPLAY;
      end else if ((walk_state == WALK_WAIT) || ((walk_state == WALK_FETCH) && fetch_take)) begin
        walk_state <= WALK_WAIT;
      end else begin
        walk_state <= WALK_FETCH;
        work_index <= '0;
      end
    end else if (prefetching && test_start) begin
      walk_state <= WALK_FETCH;
      work_index <= '0;
    end else if (prefetching) begin
      case (walk_state)
        WALK_FETCH: begin
          if (fetch_take) begin
            walk_state <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          if (elem_valid) begin
            work_elem  <= elem;
            walk_state <= WALK_READY;
          end
        end

        default: ;
      endcase
    end else begin
      case (walk_state)
        WALK_FETCH: begin
          if (stopping) begin
            walk_state <= WALK_STOP;
          end else if (fetch_take) begin
            walk_state <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          if (elem_valid) begin
            work_elem  <= elem;
            takes_part <= fresh_part;
            if (stopping) begin
              walk_state <= WALK_STOP;
            end else if (!in_loop && elem.loop_begin) begin
              walk_state <= WALK_EVAL;
            end else begin
              walk_state <= WALK_PLAN;
            end
          end
        end

        // The prefetched element, taken as if it had just arrived
        WALK_REPLAY: begin
          takes_part <= fresh_part;
          if (stopping) begin
            walk_state <= WALK_STOP;
          end else if (!in_loop && work_elem.loop_begin) begin
            walk_state <= WALK_EVAL;
          end else begin
            walk_state <= WALK_PLAN;
          end
        end

        // Loop set-up, one cycle ahead of the take-part work that needs it
        WALK_EVAL: begin
          if (stopping) begin
            walk_state <= WALK_STOP;
          end else begin
            walk_state <= WALK_PLAN;
            if (enter_loop) begin
              in_loop <= 1'b1;
              iteration <= '0;
              iteration_active <= 1'b0;
              loop_elem <= work_elem;
              loop_index <= work_index;
              loop_part <= takes_part;
              takes_part <= takes_part & first_in_count;
              iteration_last <= batch_base + ITER_W'(work_elem.loop_count) - ITER_W'(1);
              for (int unsigned t = 0; t < NUM_TYPES; t++) begin
                type_limit[t] <= type_base[t] + ITER_W'(work_elem.loop_count);
              end
            end
          end
        end

        WALK_PLAN: begin
          if (stopping) begin
            walk_state <= WALK_STOP;
          end else if (plan_done) begin
            if (work_elem.kind == KIND_END) begin
              walk_state <= WALK_STOP;
            end else if (loop_again) begin
              work_elem <= loop_elem;
              work_index <= loop_index;
              takes_part <= loop_part & next_in_count;
              iteration <= iteration + ITER_W'(1);
              iteration_active <= 1'b0;
              walk_state <= WALK_PLAN;
            end else begin
              work_index <= work_index + ELEM_IDX_W'(1);
              walk_state <= WALK_FETCH;
              if (in_loop && work_elem.loop_end) begin
                in_loop   <= 1'b0;
                iteration <= '0;
              end else begin
                iteration_active <= iteration_active || plan_march || plan_delay;
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  assign walk_stopped = (walk_state == WALK_STOP);

  // Head of the queue
  assign head_op = slot[0].ops[op_index];
  assign head_march = slot_valid[0] && (slot[0].kind == KIND_MARCH);
  assign head_delay = slot_valid[0] && (slot[0].kind == KIND_DELAY);
  assign head_end = slot_valid[0] && (slot[0].kind == KIND_END);

  assign last_repeat = !head_op.hammer || (repeat_count == slot[0].repeat_last);
  assign last_op = (op_index == slot[0].op_last);
  assign last_step = (step == slot[0].step_last);

  assign issue = (state == CTX_RUN) && !stopping && !hold && head_march && slot_described[0]
      && (pass_started || desc_ripe);
  assign pass_end = issue && last_repeat && last_op && last_step;
  assign delay_end = (state == CTX_RUN) && !stopping && head_delay
      && (delay_units == slot[0].delay_last) && (delay_ticks == slot[0].tick_last);
  assign pop = pass_end || delay_end;

  // Next descriptor: the oldest march slot not yet described
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      desc_candidate[i] = slot_valid[i] && (slot[i].kind == KIND_MARCH) && !slot_described[i];
    end
    desc_pick = desc_candidate & ~(desc_candidate - SLOTS'(1));
  end

  assign desc_send = (state == CTX_RUN) && !stopping && desc_allowed && (desc_candidate != '0);

  always_comb begin
    desc_next = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      desc_next |= desc_pick[i] ? slot[i].desc : '0;
    end
  end

  // Queue update: mark, pop, push
  always_comb begin
    pass_t [SLOTS-1:0] marked_slot;
    logic  [SLOTS-1:0] marked_valid;
    logic  [SLOTS-1:0] marked_described;

    marked_slot = slot;
    marked_valid = slot_valid;
    marked_described = slot_described | (desc_send ? desc_pick : '0);

    if (pop) begin
      marked_slot = {pass_t'('0), slot[SLOTS-1:1]};
      marked_valid = {1'b0, slot_valid[SLOTS-1:1]};
      marked_described = {1'b0, marked_described[SLOTS-1:1]};
    end

    slot_next = marked_slot;
    slot_valid_next = marked_valid;
    slot_described_next = marked_described;
    if (push) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (!marked_valid[i] && (i == 0 || marked_valid[i-1])) begin
          slot_next[i] = plan;
          slot_valid_next[i] = 1'b1;
          slot_described_next[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_described <= '0;
    end else if (launch_now) begin
      slot_valid <= '0;
      slot_described <= '0;
    end else begin
      slot_valid <= slot_valid_next;
      slot_described <= slot_described_next;
    end
  end

  // The slots are data qualified by slot_valid, so they take no reset, which keeps the reset
  // tree off the whole pass queue
  always_ff @(posedge clk) begin
    slot <= slot_next;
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
    end else if (pop || (launch_now)) begin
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
      if ((state == CTX_RUN) && !stopping && head_delay) begin
        if (delay_ticks == slot[0].tick_last) begin
          delay_ticks <= '0;
          delay_units <= delay_units + DELAY_W'(1);
        end else begin
          delay_ticks <= delay_ticks + TICK_W'(1);
        end
      end
    end
  end

  // Descriptor pacing: the next one goes after this pass's first op, two cycles before its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_allowed <= 1'b0;
      desc_ripe <= 1'b0;
    end else if (launch_now) begin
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
        op.last <= last_repeat && last_op;
        op.write <= head_op.write;
        op.src <= head_op.src;
        op.mask <= head_op.mask;
        op.op_index <= op_index;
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
          if (stopping || head_end) begin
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

  // Held: stopped by hold (or in a delay, or finishing) with the last op settled.
  // Not once test_active has fallen, because the collars' repair analysis follows.
  assign held = !busy || (hold && (quiet == SETTLE_W'(SETTLE)) && test_active);

endmodule
