// Per-type cycle pass of START. We stream the program from the store through the program check
// (cmb_prog_check), up to FETCH_CREDITS reads in flight, and add each accepted element's cost to
// one accumulator per memory type, flagging the types that take part and the two-port types that
// pay their paired weight. Loop bodies are multiplied by each type's iteration count with a
// shift-and-add, and the types are then ranked by test cycles for the batch chooser.
module cmb_sched_plan
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic                                              transparent,
    input  logic                 [ BUDGET_W-1:0]              budget,
    input  logic                 [ NUM_MEMS-1:0]              mem_enable,
           cmb_prog_if.requester                              prog,
    output logic                                              plan_done,
    output logic                                              prog_err,
    output logic                                              budget_err,
    output logic                 [NUM_TYPES-1:0][CYCLE_W-1:0] type_cycles,
    output logic                 [NUM_TYPES-1:0]              type_part,
    output logic                 [NUM_TYPES-1:0]              type_paired,
    output logic                 [NUM_TYPES-1:0][ TYPE_W-1:0] rank_type
);

  localparam int unsigned FETCH_CREDITS = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned OPW_W = 11;
  localparam int unsigned RANK_W = $clog2(NUM_TYPES);
  localparam logic [ELEM_IDX_W-1:0] LAST_INDEX = ELEM_IDX_W'(PROG_RAM_ELEMS - 1);
  localparam int unsigned LOW_W = CYCLE_W / 2;
  localparam int unsigned HIGH_W = CYCLE_W - LOW_W;
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = CYCLE_W / CHUNK_W;
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = '1;

  // Build constants
  function automatic logic [NUM_TYPES-1:0] types_present();
    logic [NUM_TYPES-1:0] present;
    present = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        present[mem_type(g, c)] = 1'b1;
      end
    end
    return present;
  endfunction

  function automatic logic [NUM_TYPES-1:0][NUM_MEMS-1:0] type_members();
    logic [NUM_TYPES-1:0][NUM_MEMS-1:0] members;
    members = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        members[mem_type(g, c)][g*NUM_COLLARS+c] = 1'b1;
      end
    end
    return members;
  endfunction

  localparam logic [NUM_TYPES-1:0] TYPE_PRESENT = types_present();
  localparam logic [NUM_TYPES-1:0][NUM_MEMS-1:0] TYPE_MEMBERS = type_members();

  // a > b and a == b, compared in byte chunks side by side
  function automatic logic above(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic more;
    logic equal;
    more  = 1'b0;
    equal = 1'b1;
    for (int k = CHUNKS - 1; k >= 0; k--) begin
      more  = more | (equal & (a[k*CHUNK_W+:CHUNK_W] > b[k*CHUNK_W+:CHUNK_W]));
      equal = equal & (a[k*CHUNK_W+:CHUNK_W] == b[k*CHUNK_W+:CHUNK_W]);
    end
    return more;
  endfunction

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_FETCH,
    PLAN_DRAIN,
    PLAN_RANK,
    PLAN_REPORT
  } plan_state_e;

  plan_state_e                                 state;

  // Fetch
  logic                                        fetch_on;
  logic                                        stopped;
  logic        [ELEM_IDX_W-1:0]                fetch_index;
  logic                                        last_requested;
  logic        [  CREDIT_W-1:0]                outstanding;
  logic        [  CREDIT_W-1:0]                queued;
  logic        [  CREDIT_W-1:0]                credits_next;
  logic                                        req_q;
  logic                                        want_next;
  logic                                        pop;
  logic                                        push;

  // Queue head, decoded and checked
  logic                                        head_err;
  logic                                        pattern_err;
  logic                                        head_in_loop;
  logic                                        head_march;
  logic                                        head_delay;
  logic                                        head_end;
  logic                                        head_loop_begin;
  logic                                        head_loop_end;
  loop_mode_e                                  head_loop_mode;
  logic        [           7:0]                head_loop_count;
  intra_e                                      head_intra;
  logic                                        head_intra_invert;
  logic                                        head_has_mask;
  logic                                        head_signature;
  logic                                        head_paired_write;
  logic                                        head_has_write;
  logic        [     OPW_W-1:0]                head_opw;
  logic        [   CYCLE_W-1:0]                head_delay_cycles;
  logic                                        error_seen;
  logic                                        end_seen;

  // Element pipeline
  logic                                        a_valid;
  logic                                        a_take;
  logic                                        a_loop_begin;
  logic                                        a_loop_end;
  logic                                        a_in_loop;
  logic                                        a_march;
  logic                                        a_delay;
  logic        [     OPW_W-1:0]                a_opw;
  logic        [   CYCLE_W-1:0]                a_delay_cycles;
  logic                                        a_gap;
  intra_e                                      a_intra;
  logic                                        a_intra_invert;
  logic                                        a_has_mask;
  logic                                        a_signature;
  logic                                        a_paired_write;
  loop_mode_e                                  a_loop_mode;
  logic        [           7:0]                a_loop_count;
  logic                                        b_valid;
  logic                                        b_loop_begin;
  logic                                        b_loop_end;
  loop_mode_e                                  b_loop_mode;
  logic        [           7:0]                b_loop_count;
  logic                                        closing;
  logic                                        multiplying;
  logic                                        settling;
  logic                                        stall;
  logic                                        pipe_empty;

  // Per-type accumulators
  logic        [ NUM_TYPES-1:0][  CYCLE_W-1:0] total;
  logic        [ NUM_TYPES-1:0]                type_multiply;
  logic        [ NUM_TYPES-1:0]                part;
  logic        [ NUM_TYPES-1:0]                paired;

  // Budget check
  logic        [  NUM_MEMS-1:0]                enable_q;
  logic        [  BUDGET_W-1:0]                budget_q;
  logic        [ NUM_TYPES-1:0]                type_over;
  logic                                        budget_bad;

  // Ranking
  logic        [ NUM_TYPES-1:0][NUM_TYPES-1:0] ahead;
  logic        [ NUM_TYPES-1:0][   RANK_W-1:0] rank_pos;

  // Fetch credits: granted reads not yet taken from the queue
  assign push = prog.rsp_valid && !stopped;
  assign pop = (queued != '0) && !pattern_err && !stall && !stopped && (state == PLAN_FETCH);
  assign credits_next = outstanding + queued + CREDIT_W'(req_q && prog.gnt) -
                        CREDIT_W'(prog.rsp_valid) - CREDIT_W'(pop) + CREDIT_W'(push);
  assign want_next = fetch_on && !stopped && !last_requested && (credits_next < CREDIT_W'(FETCH_CREDITS));

  assign prog.req = req_q;
  assign prog.index = fetch_index;
  assign prog.tag = fetch_index[CTX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      fetch_index <= '0;
      last_requested <= 1'b0;
      outstanding <= '0;
    end else if (start && (state == PLAN_IDLE)) begin
      req_q <= 1'b0;
      fetch_index <= '0;
      last_requested <= 1'b0;
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(req_q && prog.gnt) - CREDIT_W'(prog.rsp_valid);
      if (req_q && prog.gnt) begin
        if (fetch_index == LAST_INDEX) begin
          last_requested <= 1'b1;
          req_q <= 1'b0;
        end else begin
          fetch_index <= fetch_index + ELEM_IDX_W'(1);
          req_q <= want_next;
        end
      end else if (!req_q) begin
        req_q <= want_next;
      end
    end
  end

  // Program check and queue
  cmb_prog_check #(
      .DEPTH  (FETCH_CREDITS),
      .COUNT_W(CREDIT_W),
      .OPW_W  (OPW_W)
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start && (state == PLAN_IDLE)),
      .transparent      (transparent),
      .flush            (stopped),
      .push             (push),
      .rsp_elem         (prog.rsp_elem),
      .pop              (pop),
      .queued           (queued),
      .head_err         (head_err),
      .pattern_err      (pattern_err),
      .head_in_loop     (head_in_loop),
      .head_march       (head_march),
      .head_delay       (head_delay),
      .head_end         (head_end),
      .head_loop_begin  (head_loop_begin),
      .head_loop_end    (head_loop_end),
      .head_loop_mode   (head_loop_mode),
      .head_loop_count  (head_loop_count),
      .head_intra       (head_intra),
      .head_intra_invert(head_intra_invert),
      .head_has_mask    (head_has_mask),
      .head_signature   (head_signature),
      .head_paired_write(head_paired_write),
      .head_has_write   (head_has_write),
      .head_opw         (head_opw),
      .head_delay_cycles(head_delay_cycles),
      .error_seen       (error_seen),
      .end_seen         (end_seen)
  );

  // A loop end waits for its multiply before the next element enters
  assign stall = (a_valid && a_loop_end) || (b_valid && b_loop_end) || closing || multiplying;
  assign pipe_empty = !a_valid && !b_valid && !closing && !multiplying && !settling;

  // Reading stops at the first error or END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_on <= 1'b0;
      stopped  <= 1'b0;
    end else if (start && (state == PLAN_IDLE)) begin
      fetch_on <= 1'b1;
      stopped  <= 1'b0;
    end else if ((pop && (head_err || head_end)) || pattern_err) begin
      stopped  <= 1'b1;
      fetch_on <= 1'b0;
    end else if (state == PLAN_REPORT) begin
      fetch_on <= 1'b0;
      stopped  <= 1'b0;
    end
  end

  // Stage A: ops per word and delay length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= pop && !head_err && (head_march || head_delay);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      a_march <= head_march;
      a_delay <= head_delay;
      a_loop_begin <= head_loop_begin;
      a_loop_end <= head_loop_end;
      a_in_loop <= head_in_loop;
      a_opw <= head_opw;
      a_gap <= transparent && head_has_write;
      a_delay_cycles <= head_delay_cycles;
      a_intra <= head_intra;
      a_intra_invert <= head_intra_invert;
      a_has_mask <= head_has_mask;
      a_signature <= head_signature;
      a_paired_write <= head_paired_write;
      a_loop_mode <= head_loop_mode;
      a_loop_count <= head_loop_count;
    end
  end

  // Stage B: cost of the element for each type. An element refused by its pattern verdict, which
  // arrives while it is in stage A, flags no type and adds nothing.
  assign a_take = a_valid && !pattern_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_take;
    end
  end

  always_ff @(posedge clk) begin
    if (a_take) begin
      b_loop_begin <= a_march && a_loop_begin;
      b_loop_end   <= a_march && a_loop_end;
      b_loop_mode  <= a_loop_mode;
      b_loop_count <= a_loop_count;
    end
  end

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
    if (TYPE_PRESENT[t]) begin : g_present
      localparam logic [CYCLE_W-1:0] DEPTH = CYCLE_W'(MEM_TYPES[t].depth);
      localparam logic TWO_PORT = is_two_port(t);
      localparam logic [CYCLE_W-1:0] GAP = CYCLE_W'(write_gap(t));

      logic               takes_part;
      logic               part_seen;
      logic               paired_seen;
      logic [CYCLE_W-1:0] cost;
      logic [CYCLE_W-1:0] cost_total;
      logic [CYCLE_W-1:0] cost_body;
      logic               multiply;
      logic               more_bits;
      logic [CYCLE_W-1:0] total_add;
      logic [CYCLE_W-1:0] total_add_twice;
      logic               twice_over;
      logic [  LOW_W-1:0] total_low;
      logic [ HIGH_W-1:0] total_high;
      logic [        1:0] total_carry;
      logic               total_over;
      logic [  LOW_W-1:0] body_low;
      logic [ HIGH_W-1:0] body_high;
      logic               body_carry;
      logic               body_over;
      logic [  LOW_W+1:0] total_low_sum;
      logic [ HIGH_W+1:0] total_high_sum;
      logic [    LOW_W:0] body_low_sum;
      logic [   HIGH_W:0] body_high_sum;
      logic [ ITER_W-1:0] iter_q;

      assign takes_part = elem_takes_part(
          t, a_intra, a_intra_invert, a_has_mask, a_signature, transparent
      );

      // Take-part flag: any march element, whatever the loop counts
      always_ff @(posedge clk) begin
        if (!rst_n || (start && (state == PLAN_IDLE))) begin
          part_seen <= 1'b0;
        end else if (a_take && a_march && takes_part) begin
          part_seen <= 1'b1;
        end
      end

      assign part[t] = part_seen;

      // Paired flag: a two-port type in a paired element with a write
      always_ff @(posedge clk) begin
        if (!rst_n || (start && (state == PLAN_IDLE))) begin
          paired_seen <= 1'b0;
        end else if (TWO_PORT && a_take && a_march && a_paired_write && takes_part) begin
          paired_seen <= 1'b1;
        end
      end

      assign paired[t] = paired_seen;

      // A transparent element with a write also leaves the gap G at every word
      always_comb begin
        if (a_delay) begin
          cost = a_delay_cycles;
        end else if (takes_part) begin
          cost = DEPTH * (CYCLE_W'(a_opw) + (a_gap ? GAP : '0));
        end else begin
          cost = '0;
        end
      end

      // The cost goes to the loop body or to the total, and is zero otherwise
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cost_total <= '0;
          cost_body  <= '0;
        end else begin
          cost_total <= (a_take && !a_in_loop) ? cost : '0;
          cost_body  <= (a_take && a_in_loop) ? cost : '0;
        end
      end

      // Stage C: accumulate, or multiply a finished loop body two count bits at a time. The
      // sums are split in halves, the low carry going into the high half a cycle later, and
      // saturation is a sticky overflow bit. A value is read only after a cycle without an add
      // has taken its last carry in.
      assign total_add = cost_total | ((multiply && iter_q[0]) ? {body_high, body_low} : '0);
      assign total_add_twice = (multiply && iter_q[1]) ? {body_high[HIGH_W-2:0], body_low, 1'b0} :
          '0;
      assign twice_over = multiply && iter_q[1] && (body_over || body_high[HIGH_W-1]);
      assign total_low_sum = (LOW_W + 2)'(total_low) + (LOW_W + 2)'(total_add[LOW_W-1:0]) +
          (LOW_W + 2)'(total_add_twice[LOW_W-1:0]);
      assign total_high_sum = (HIGH_W + 2)'(total_high) +
          (HIGH_W + 2)'(total_add[CYCLE_W-1:LOW_W]) +
          (HIGH_W + 2)'(total_add_twice[CYCLE_W-1:LOW_W]) + (HIGH_W + 2)'(total_carry);
      assign body_low_sum = {1'b0, body_low} + {1'b0, cost_body[LOW_W-1:0]};
      assign body_high_sum = {1'b0, body_high} + {1'b0, cost_body[CYCLE_W-1:LOW_W]} +
                             (HIGH_W + 1)'(body_carry);

      always_ff @(posedge clk) begin
        if (!rst_n || (start && (state == PLAN_IDLE))) begin
          total_low   <= '0;
          total_high  <= '0;
          total_carry <= '0;
          total_over  <= 1'b0;
        end else begin
          total_low <= total_low_sum[LOW_W-1:0];
          total_high <= total_high_sum[HIGH_W-1:0];
          total_carry <= total_low_sum[LOW_W+1:LOW_W];
          total_over <= total_over || (total_high_sum[HIGH_W+1:HIGH_W] != '0) ||
              (multiply && iter_q[0] && body_over) || twice_over;
        end
      end

      // Each type multiplies for as many cycles as its own count has bit pairs. The
      // body starts at zero, so the loop-begin element is added like the rest,
      // and it is cleared in the last multiply cycle for the next loop.
      assign more_bits = (iter_q > ITER_W'(3));

      always_ff @(posedge clk) begin
        if (!rst_n || (start && (state == PLAN_IDLE))) begin
          multiply <= 1'b0;
          body_low <= '0;
          body_high <= '0;
          body_carry <= 1'b0;
          body_over <= 1'b0;
          iter_q <= '0;
        end else if (multiply) begin
          multiply <= more_bits;
          {body_high, body_low} <= more_bits ? {body_high[HIGH_W-3:0], body_low, 2'b00} : '0;
          body_over <= more_bits && (body_over || (body_high[HIGH_W-1:HIGH_W-2] != '0));
          iter_q <= iter_q >> 2;
        end else begin
          multiply   <= closing;
          body_low   <= body_low_sum[LOW_W-1:0];
          body_high  <= body_high_sum[HIGH_W-1:0];
          body_carry <= body_low_sum[LOW_W];
          body_over  <= body_over || body_high_sum[HIGH_W];
          if (b_valid && b_loop_begin) begin
            iter_q <= loop_iterations(t, b_loop_mode, b_loop_count);
          end
        end
      end

      assign total[t] = total_over ? CYCLES_MAX : {total_high, total_low};
      assign type_multiply[t] = multiply;
    end else begin : g_absent
      assign total[t] = '0;
      assign type_multiply[t] = 1'b0;
      assign part[t] = 1'b0;
      assign paired[t] = 1'b0;
    end
  end

  // The pass waits while any type multiplies
  assign multiplying = (type_multiply != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing  <= 1'b0;
      settling <= 1'b0;
    end else begin
      closing  <= b_valid && b_loop_end;
      settling <= b_valid || multiplying;
    end
  end

  // Budget check, from the enables and budget taken at START. Only the types that
  // take part count, each at its charged weight. The flags settle two cycles
  // before the pipeline drains, so budget_bad is whole when the report reads it.
  // After a program error they hold the march elements ahead of the failing one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q   <= '0;
      budget_q   <= '0;
      type_over  <= '0;
      budget_bad <= 1'b0;
    end else begin
      if (start && (state == PLAN_IDLE)) begin
        enable_q <= mem_enable;
        budget_q <= budget;
      end
      for (int t = 0; t < NUM_TYPES; t++) begin
        type_over[t] <= part[t] && ((enable_q & TYPE_MEMBERS[t]) != '0) &&
            (BUDGET_W'(type_weight(t, paired[t])) > budget_q);
      end
      budget_bad <= (type_over != '0);
    end
  end

  // Rank: position of type t = number of types ahead of it (more cycles, or equal and lower)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        for (int u = 0; u < NUM_TYPES; u++) begin
          ahead[t][u] <= (u != t) &&
              (above(total[u], total[t]) || ((total[u] == total[t]) && (u < t)));
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      rank_pos[t] = '0;
      for (int u = 0; u < NUM_TYPES; u++) begin
        rank_pos[t] = rank_pos[t] + RANK_W'(ahead[t][u]);
      end
    end
  end

  // The matrix reads the totals in the rank cycle, and the ranks are written in the report
  // cycle. The positions form a permutation, so each rank takes exactly one type.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_TYPES; r++) begin
        rank_type[r] <= TYPE_W'(r);
      end
    end else if (state == PLAN_REPORT) begin
      for (int r = 0; r < NUM_TYPES; r++) begin
        rank_type[r] <= '0;
        for (int t = 0; t < NUM_TYPES; t++) begin
          if (rank_pos[t] == RANK_W'(r)) begin
            rank_type[r] <= TYPE_W'(t);
          end
        end
      end
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PLAN_IDLE;
      plan_done <= 1'b0;
      prog_err <= 1'b0;
      budget_err <= 1'b0;
    end else begin
      plan_done  <= 1'b0;
      prog_err   <= 1'b0;
      budget_err <= 1'b0;
      case (state)
        PLAN_IDLE: begin
          if (start) begin
            state <= PLAN_FETCH;
          end
        end

        PLAN_FETCH: begin
          if (stopped || (last_requested && (outstanding == '0) && (queued == '0))) begin
            state <= PLAN_DRAIN;
          end
        end

        PLAN_DRAIN: begin
          if (pipe_empty && !req_q && (outstanding == '0)) begin
            if (error_seen || !end_seen) begin
              state <= PLAN_REPORT;
            end else begin
              state <= PLAN_RANK;
            end
          end
        end

        PLAN_RANK: begin
          state <= PLAN_REPORT;
        end

        PLAN_REPORT: begin
          state <= PLAN_IDLE;
          plan_done <= 1'b1;
          prog_err <= error_seen || !end_seen;
          budget_err <= budget_bad;
        end

        default: state <= PLAN_IDLE;
      endcase
    end
  end

  assign type_cycles = total;
  assign type_part   = part;
  assign type_paired = paired;

endmodule
