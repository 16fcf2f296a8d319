// Element walker of one sequencer context. It fetches the program's elements in order, sets up
// and replays loops, and works out for each pass which collar types of the batch take part and
// the barrier (the deepest such depth). Passes that nobody takes part in are dropped, and every
// other pass, delay or END is offered to the context's pass queue.
module cmb_seq_walker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_seq_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                   test_start,
    input logic                   launch,
    input logic [NUM_COLLARS-1:0] start_collars,
    input logic                   idle,
    input logic                   running,
    input logic                   stopping,
    input logic                   transparent,

    output logic                   fetch_req,
    output logic  [ELEM_IDX_W-1:0] fetch_index,
    input  logic                   fetch_take,
    input  logic                   elem_valid,
    input  elem_t                  elem,

    input  logic               room,
    output pass_t              plan,
    output logic               push,
    output logic               stopped,
    output logic  [ GAP_W-1:0] write_gap_cycles,
    output logic  [ADDR_W-1:0] depth_last
);

  localparam int unsigned BY_DEPTH = 0;
  localparam int unsigned BY_WIDTH = 1;

  typedef enum logic [2:0] {
    WALK_FETCH,
    WALK_WAIT,
    WALK_EVAL,
    WALK_PLAN,
    WALK_STOP,
    WALK_READY,
    WALK_REPLAY
  } walk_state_e;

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

  walk_state_e walk_state;
  logic [NUM_TYPES-1:0] present;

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
  logic march_loop_end;

  logic [NUM_TYPES-1:0] fresh_takes;
  logic [NUM_TYPES-1:0] fresh_part;
  logic [NUM_TYPES-1:0] in_count;
  logic [NUM_TYPES-1:0] first_in_count;
  logic [NUM_TYPES-1:0] next_in_count;
  logic [NUM_TYPES-1:0] loop_part;
  logic [NUM_TYPES-1:0] takes_part;
  logic [NUM_TYPES-1:0] deepest;
  logic [ADDR_W-1:0] barrier_last;
  logic [MAX_OPS-1:0] op_used;
  logic [MAX_OPS-1:0] write_used;
  logic [NUM_TYPES-1:0] deepest_present;
  logic has_mask;
  logic fresh_mask;
  loop_mode_e plan_loop_mode;
  logic [7:0] plan_loop_count;
  logic plan_march;
  logic plan_delay;
  logic plan_keep;
  logic plan_done;
  logic loop_again;
  logic prefetching;
  logic replay;
  // Only the class, the signature flag and the ops of an arriving element are read before it
  // is registered
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t arrival;
  /* verilator lint_on UNUSEDSIGNAL */

  // Batch types and widest type
  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
    localparam logic [NUM_COLLARS-1:0] COLLARS = collars_of_type(t);
    localparam logic [NUM_TYPES-1:0] DEEPER = beaten_by(t, BY_DEPTH);
    localparam logic [NUM_TYPES-1:0] WIDER = beaten_by(t, BY_WIDTH);
    localparam logic [ITER_W-1:0] LEVELS = ITER_W'(type_levels(t));
    localparam logic [ITER_W-1:0] WIDTH = ITER_W'(MEM_TYPES[t].width);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        present[t] <= 1'b0;
      end else if (launch) begin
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
      end else if (launch) begin
        in_count[t] <= 1'b1;
      end else begin
        in_count[t] <= !in_loop || (iteration < type_limit[t]);
      end
    end

    assign fresh_takes[t] = elem_takes_part(
        t, arrival.intra, arrival.intra_invert, fresh_mask, arrival.signature, transparent
    );
    assign fresh_part[t] = present[t] && in_count[t] && fresh_takes[t];

    // Count flags of the first and the next iteration of a loop
    assign first_in_count[t] = (type_base[t] + ITER_W'(work_elem.loop_count)) != '0;
    assign next_in_count[t] = ({1'b0, iteration} + (ITER_W + 1)'(1)) < {1'b0, type_limit[t]};

    assign deepest[t] = takes_part[t] && !(|(takes_part & DEEPER));
    assign deepest_present[t] = present[t] && !(|(present & DEEPER));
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

  // Batch depth and write gap, for the transparent issuer and its restore pass
  always_comb begin
    depth_last = '0;
    write_gap_cycles = '0;
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      depth_last |= deepest_present[t] ? ADDR_W'(MEM_TYPES[t].depth - 1) : '0;
      if (transparent && present[t] && (GAP_W'(write_gap(t)) > write_gap_cycles)) begin
        write_gap_cycles = GAP_W'(write_gap(t));
      end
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

  // Writes among the used ops. A signature element only reads.
  always_comb begin
    for (int unsigned k = 0; k < MAX_OPS; k++) begin
      write_used[k] = op_used[k] && work_elem.ops[k].write && !work_elem.signature;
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
    plan.desc.signature = work_elem.signature;
    plan.desc.pair = work_elem.pair;
    plan.desc.pair_src = work_elem.pair_src;
    plan.ops = work_elem.ops;
    plan.op_last = OP_INDEX_W'(work_elem.op_count - 4'd1);
    plan.repeat_last = (work_elem.hammer_count == '0) ? '0 : work_elem.hammer_count - 8'd1;
    plan.step_last = barrier_last;
    plan.delay_last = work_elem.delay_count - DELAY_W'(1);
    plan.tick_last = TICK_W'((1 << work_elem.delay_shift) - 1);
    plan.has_write = (write_used != '0);
    for (int k = MAX_OPS - 1; k >= 0; k--) begin
      if (write_used[k]) begin
        plan.first_write = OP_INDEX_W'(k);
      end
    end
  end

  assign plan_march = (work_elem.kind == KIND_MARCH) && (takes_part != '0);
  assign plan_delay = (work_elem.kind == KIND_DELAY) && (work_elem.delay_count != '0);
  assign plan_keep = plan_march || plan_delay || (work_elem.kind == KIND_END);
  assign plan_done = (walk_state == WALK_PLAN) && !stopping && (room || !plan_keep);
  assign push = plan_done && plan_keep;

  // Loop marks count on march elements only
  assign march_loop_end = work_elem.loop_end && (work_elem.kind == KIND_MARCH);

  // A loop ends early once an iteration had nothing to run, because every later one is empty too
  assign loop_again = in_loop && march_loop_end && (iteration != iteration_last)
      && (iteration_active || plan_march || plan_delay);

  assign enter_loop = !in_loop && work_elem.loop_begin && (work_elem.kind == KIND_MARCH);

  // The first element is fetched at START while the context is idle, and kept until the launch
  assign prefetching = idle && !launch;
  assign replay = (walk_state == WALK_REPLAY);
  assign arrival = replay ? work_elem : elem;
  assign fetch_req = ((running && !stopping) || prefetching) && (walk_state == WALK_FETCH);
  assign fetch_index = work_index;

  // Walk states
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
    end else if (launch) begin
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
              if (in_loop && march_loop_end) begin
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

  assign stopped = (walk_state == WALK_STOP);

endmodule
