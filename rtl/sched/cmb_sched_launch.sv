// Batch forming and power accounting. Every few cycles we pick the pending
// (group, type) of highest rank that has a free context and fits the free
// budget, or a shorter one that would end within a quarter of the top type's
// cycles after the earliest running batch, and launch as many of its pending
// memories as fit, in memory-number order. Power is taken at launch and given
// back a few cycles after ctx_done. A type flagged by the program check as
// paired is charged its paired weight everywhere.
module cmb_sched_launch
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     go,
    input  logic                                     hold,
    input  logic [   NUM_MEMS-1:0]                   mem_enable,
    input  logic [   NUM_MEMS-1:0]                   retest,
    input  logic [   BUDGET_W-1:0]                   budget,
    input  logic [  NUM_TYPES-1:0][     CYCLE_W-1:0] type_cycles,
    input  logic [  NUM_TYPES-1:0]                   type_paired,
    input  logic [  NUM_TYPES-1:0][      TYPE_W-1:0] rank_type,
    input  logic [    CYCLE_W-1:0]                   now,
    input  logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_busy,
    input  logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_done,
    output logic [ NUM_GROUPS-1:0]                   launch,
    output logic [      CTX_W-1:0]                   launch_ctx,
    output logic [NUM_COLLARS-1:0]                   launch_collars,
    output logic [  SESSION_W-1:0]                   launch_session,
    output logic [  SESSION_W-1:0]                   sessions,
    output logic                                     finished,
    output logic                                     quiet
);

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned BLOCKS = (NUM_GROUPS + 3) / 4;
  localparam int unsigned COUNT_W = $clog2(NUM_COLLARS + 1);
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = 4;
  localparam int unsigned SHARE_SHIFT = 2;
  localparam int unsigned PREFIX_LEVELS = $clog2(NUM_COLLARS);
  localparam int unsigned LOW_W = CYCLE_W / 2;
  localparam int unsigned HIGH_W = CYCLE_W - LOW_W;
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = CYCLE_W / CHUNK_W;
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = '1;

  // Build constants
  function automatic logic [NUM_GROUPS-1:0][NUM_TYPES-1:0][NC-1:0] type_masks();
    logic [NUM_GROUPS-1:0][NUM_TYPES-1:0][NC-1:0] masks;
    masks = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) begin
        masks[g][mem_type(g, c)][c] = 1'b1;
      end
    end
    return masks;
  endfunction

  function automatic logic [NUM_TYPES-1:0][BUDGET_W-1:0] type_weights(input logic paired);
    logic [NUM_TYPES-1:0][BUDGET_W-1:0] weights;
    for (int t = 0; t < NUM_TYPES; t++) begin
      weights[t] = BUDGET_W'(type_weight(t, paired));
    end
    return weights;
  endfunction

  localparam logic [NUM_GROUPS-1:0][NUM_TYPES-1:0][NC-1:0] TYPE_MASK = type_masks();
  // Weight of k memories of each type, for k up to a whole group
  function automatic logic [NUM_TYPES-1:0][NC:0][BUDGET_W-1:0] type_multiples(input logic paired);
    logic [NUM_TYPES-1:0][NC:0][BUDGET_W-1:0] multiples;
    for (int t = 0; t < NUM_TYPES; t++) begin
      for (int k = 0; k <= NC; k++) begin
        multiples[t][k] = BUDGET_W'(k * type_weight(t, paired));
      end
    end
    return multiples;
  endfunction

  // Plain and paired copies, so the flag only steers a mux of constants
  localparam logic [NUM_TYPES-1:0][BUDGET_W-1:0] WEIGHT = type_weights(1'b0);
  localparam logic [NUM_TYPES-1:0][BUDGET_W-1:0] PAIR_WEIGHT = type_weights(1'b1);
  localparam logic [NUM_TYPES-1:0][NC:0][BUDGET_W-1:0] MULTIPLE = type_multiples(1'b0);
  localparam logic [NUM_TYPES-1:0][NC:0][BUDGET_W-1:0] PAIR_MULTIPLE = type_multiples(1'b1);

  // a < b, compared in byte chunks side by side rather than along one 40-bit chain
  function automatic logic below(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic less;
    logic equal;
    less  = 1'b0;
    equal = 1'b1;
    for (int k = CHUNKS - 1; k >= 0; k--) begin
      less  = less | (equal & (a[k*CHUNK_W+:CHUNK_W] < b[k*CHUNK_W+:CHUNK_W]));
      equal = equal & (a[k*CHUNK_W+:CHUNK_W] == b[k*CHUNK_W+:CHUNK_W]);
    end
    return less;
  endfunction

  function automatic logic [CYCLE_W-1:0] min_of(input logic [CYCLE_W-1:0] a,
                                                input logic [CYCLE_W-1:0] b);
    return below(a, b) ? a : b;
  endfunction

  function automatic logic [GROUP_W-1:0] lowest_group(input logic [NUM_GROUPS-1:0] groups);
    logic [GROUP_W-1:0] index;
    index = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (groups[g]) begin
        index = GROUP_W'(g);
      end
    end
    return index;
  endfunction

  function automatic logic [CYCLE_W-1:0] min_of_four(input logic [3:0][CYCLE_W-1:0] four);
    return min_of(min_of(four[0], four[1]), min_of(four[2], four[3]));
  endfunction

  // Number of set bits at or below each position, in log2(NC) adder levels
  function automatic logic [NC-1:0][COUNT_W-1:0] prefix_count(input logic [NC-1:0] bits);
    logic [NC-1:0][COUNT_W-1:0] count;
    logic [NC-1:0][COUNT_W-1:0] next;
    for (int c = 0; c < NC; c++) begin
      count[c] = COUNT_W'(bits[c]);
    end
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int c = 0; c < NC; c++) begin
        next[c] = (c >= (1 << level)) ? count[c] + count[c-(1<<level)] : count[c];
      end
      count = next;
    end
    return count;
  endfunction

  typedef enum logic [2:0] {
    LS_WAIT,
    LS_CHOOSE,
    LS_FORM,
    LS_SELECT,
    LS_WEIGH,
    LS_LAUNCH
  } launch_state_e;

  launch_state_e state;
  logic running;

  // Per-test state
  logic [NUM_MEMS-1:0] pending;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] mine;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_free;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] busy_seen;
  logic [BUDGET_W-1:0] ctx_weight[NUM_GROUPS][NUM_CONTEXTS];
  logic [CYCLE_W-1:0] run_end[NUM_GROUPS][NUM_CONTEXTS];
  logic [BUDGET_W-1:0] free_budget;
  logic [BUDGET_W-1:0] budget_next;

  // Release pipeline
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] released;
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0] group_sum;
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0] group_release;
  logic [BUDGET_W-1:0] total_release;
  logic [BUDGET_W-1:0] release_sum;

  // Candidates
  logic [NUM_TYPES-1:0][NUM_GROUPS-1:0] cand_now;
  logic [NUM_TYPES-1:0] fits_now;
  logic [NUM_TYPES-1:0] short_now;
  logic [NUM_TYPES-1:0][NUM_GROUPS-1:0] cand;
  logic [NUM_TYPES-1:0] fits;
  logic [NUM_TYPES-1:0] short_enough;
  logic [SETTLE_W-1:0] settle;
  logic backfill_ok;

  // Earliest end of a running batch
  logic [NUM_GROUPS-1:0][1:0][CYCLE_W-1:0] pair_min_end;
  logic [NUM_GROUPS-1:0][CYCLE_W-1:0] group_min_end;
  logic [4*BLOCKS-1:0][CYCLE_W-1:0] group_min_pad;
  logic [BLOCKS-1:0][CYCLE_W-1:0] block_min_end;
  logic [CYCLE_W-1:0] earliest_block;
  logic [CYCLE_W-1:0] min_end_late;

  // Backfill limit: earliest end plus a share of the top type's cycles
  logic [CYCLE_W-1:0] top_cycles;
  logic [CYCLE_W-1:0] top_share;
  logic [LOW_W:0] limit_low;
  logic [HIGH_W-1:0] limit_base;
  logic [HIGH_W-1:0] share_high;
  logic [HIGH_W:0] limit_high;
  logic [CYCLE_W-1:0] limit;

  // now + T of each type, low half a cycle ahead of the high half
  logic [NUM_TYPES-1:0][LOW_W:0] reach_low;
  logic [HIGH_W-1:0] now_high;
  logic [NUM_TYPES-1:0][HIGH_W:0] reach_high;
  logic [NUM_TYPES-1:0][CYCLE_W:0] reach;

  // Choice and batch
  logic pick_valid;
  logic [GROUP_W-1:0] pick_group;
  logic [TYPE_W-1:0] pick_type;
  logic [GROUP_W-1:0] sel_group;
  logic [TYPE_W-1:0] sel_type;
  logic sel_paired;
  logic [NC-1:0] batch_pending;
  logic [CYCLE_W-1:0] batch_cycles;
  logic [NC-1:0] batch_collars;
  logic [NC:0] count_fits;
  logic [NC-1:0][COUNT_W-1:0] upto;
  logic [NC-1:0][COUNT_W-1:0] chosen_upto;
  logic [BUDGET_W-1:0] batch_weight;
  logic [LOW_W:0] end_low;
  logic [HIGH_W-1:0] end_base;
  logic [HIGH_W:0] end_high;
  logic [CYCLE_W-1:0] batch_end;
  logic ctx_found;
  logic [CTX_W-1:0] ctx_pick;
  logic launching;

  // ctx_busy comes from the groups across the floorplan, so it is registered before the
  // context pick. The lag costs no launch: mine is set from the cycle after a launch through
  // the cycle of its ctx_done, and a group raises busy after that start and drops it by ctx_done.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_seen <= '0;
    end else begin
      busy_seen <= ctx_busy;
    end
  end

  assign ctx_free = ~busy_seen & ~mine;
  assign budget_next = free_budget + total_release;

  // Release: ctx_done, then per group, then the total
  always_comb begin
    release_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_sum[g] = '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (released[g][c]) begin
          group_sum[g] = group_sum[g] + ctx_weight[g][c];
        end
      end
      release_sum = release_sum + group_release[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      released <= '0;
      group_release <= '0;
      total_release <= '0;
    end else begin
      released <= ctx_done & mine;
      group_release <= group_sum;
      total_release <= release_sum;
    end
  end

  // Candidates: pending (group, type) pairs of groups with a free context
  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        cand_now[t][g] = ((pending[g*NC+:NC] & TYPE_MASK[g][t]) != '0) && (ctx_free[g] != '0);
      end
      fits_now[t] = ((type_paired[t] ? PAIR_WEIGHT[t] : WEIGHT[t]) <= free_budget);
      short_now[t] = (type_cycles[t] == '0) ||
          (!reach[t][CYCLE_W] && !below(limit, reach[t][CYCLE_W-1:0]));
    end
  end

  // Registered in rank order; the ranking is fixed before the first launch
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cand <= '0;
      fits <= '0;
      short_enough <= '0;
    end else begin
      for (int r = 0; r < NUM_TYPES; r++) begin
        cand[r] <= cand_now[rank_type[r]];
        fits[r] <= fits_now[rank_type[r]];
        short_enough[r] <= short_now[rank_type[r]];
      end
    end
  end

  // Expected end of each running batch; a context not running never ends
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (!rst_n || clear) begin
          run_end[g][c] <= CYCLES_MAX;
        end else if (launching && (sel_group == GROUP_W'(g)) && (ctx_pick == CTX_W'(c))) begin
          run_end[g][c] <= batch_end;
        end else if (ctx_done[g][c]) begin
          run_end[g][c] <= CYCLES_MAX;
        end
      end
    end
  end

  always_comb begin
    group_min_pad = '1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_min_pad[g] = group_min_end[g];
    end
    earliest_block = block_min_end[0];
    for (int b = 1; b < BLOCKS; b++) begin
      earliest_block = min_of(earliest_block, block_min_end[b]);
    end
  end

  // Earliest expected end, four stages. The contexts of a group take one
  // compare per stage, because each 40-bit select drives the next compare.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_min_end  <= '1;
      group_min_end <= '1;
      block_min_end <= '1;
      min_end_late  <= '1;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pair_min_end[g][0] <= min_of(run_end[g][0], run_end[g][1]);
        pair_min_end[g][1] <= min_of(run_end[g][2], run_end[g][3]);
        group_min_end[g]   <= min_of(pair_min_end[g][0], pair_min_end[g][1]);
      end
      for (int b = 0; b < BLOCKS; b++) begin
        block_min_end[b] <= min_of_four(group_min_pad[4*b+:4]);
      end
      min_end_late <= earliest_block;
    end
  end

  assign limit_high = {1'b0, limit_base} + {1'b0, share_high} + (HIGH_W + 1)'(limit_low[LOW_W]);

  // A quarter of the top's cycles lets shorter batches fill budget that would
  // stay idle near the end of long batches, while the top waits at most that
  // long for them. The limit lags the earliest end by two cycles, which the
  // settle count covers. With no batch running it saturates, so any fit goes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_share <= '0;
      limit_low <= '0;
      limit_base <= '0;
      share_high <= '0;
      limit <= '1;
    end else begin
      top_share <= top_cycles >> SHARE_SHIFT;
      limit_low <= {1'b0, min_end_late[LOW_W-1:0]} + {1'b0, top_share[LOW_W-1:0]};
      limit_base <= min_end_late[CYCLE_W-1:LOW_W];
      share_high <= top_share[CYCLE_W-1:LOW_W];
      limit <= limit_high[HIGH_W] ? CYCLES_MAX : {limit_high[HIGH_W-1:0], limit_low[LOW_W-1:0]};
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      reach_high[t] = {1'b0, now_high} + {1'b0, type_cycles[t][CYCLE_W-1:LOW_W]} +
          (HIGH_W + 1)'(reach_low[t][LOW_W]);
    end
  end

  // now + T for the backfill limit. The low half uses now one cycle early, so
  // it adds one, and reach then holds the now of the cycle in which
  // min_end_late is loaded. T <= limit - now becomes now + T <= limit.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reach_low <= '0;
      now_high  <= '0;
      reach     <= '0;
    end else begin
      now_high <= now[CYCLE_W-1:LOW_W];
      for (int t = 0; t < NUM_TYPES; t++) begin
        reach_low[t] <= {1'b0, now[LOW_W-1:0]} + {1'b0, type_cycles[t][LOW_W-1:0]} +
            (LOW_W + 1)'(1);
        reach[t] <= {reach_high[t], reach_low[t][LOW_W-1:0]};
      end
    end
  end

  // Choice: first candidate in (rank, group) order that fits, where any
  // candidate but the top one must also end by the backfill limit
  always_comb begin
    logic [NUM_TYPES-1:0] row_any;
    logic [NUM_TYPES-1:0] row_open;
    logic [NUM_TYPES-1:0] row_first;
    logic [NUM_TYPES-1:0] row_top;
    logic [   TYPE_W-1:0] top_type;
    logic                 above_any;
    logic                 above_open;

    // Rows in parallel, then the first open row, then its lowest group
    for (int r = 0; r < NUM_TYPES; r++) begin
      row_any[r] = (cand[r] != '0);
    end
    above_any  = 1'b0;
    above_open = 1'b0;
    for (int r = 0; r < NUM_TYPES; r++) begin
      row_open[r] = row_any[r] && fits[r] && (!above_any || (short_enough[r] && backfill_ok));
      row_first[r] = row_open[r] && !above_open;
      row_top[r] = row_any[r] && !above_any;
      above_any = above_any || row_any[r];
      above_open = above_open || row_open[r];
    end

    pick_valid = (row_open != '0);
    pick_group = '0;
    pick_type  = '0;
    top_type   = '0;
    for (int r = 0; r < NUM_TYPES; r++) begin
      if (row_first[r]) begin
        pick_type  = pick_type | rank_type[r];
        pick_group = pick_group | lowest_group(cand[r]);
      end
      if (row_top[r]) begin
        top_type = top_type | rank_type[r];
      end
    end
    top_cycles = type_cycles[top_type];
  end

  assign backfill_ok = (settle == '0);

  // Batch: pending memories of the pair, first ones first, while they fit
  assign upto = prefix_count(batch_pending);
  assign chosen_upto = prefix_count(batch_collars);

  // First free context of the chosen group
  always_comb begin
    ctx_found = 1'b0;
    ctx_pick  = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[sel_group][c]) begin
        ctx_found = 1'b1;
        ctx_pick  = CTX_W'(c);
      end
    end
  end

  // The flags stay fixed through a run, so the chosen type's flag is read directly
  assign sel_paired = type_paired[sel_type];

  assign launching  = (state == LS_LAUNCH) && !hold && ctx_found && (batch_collars != '0);

  // The free budget can only grow before LS_SELECT, by this cycle's release, so the fit of k
  // memories is settled in LS_FORM from budget_next. The fit is read only in LS_SELECT, straight
  // after it is loaded, so it takes no reset or clear. That keeps rst_n off its wide enable.
  always_ff @(posedge clk) begin
    if (state == LS_FORM) begin
      for (int k = 0; k <= NC; k++) begin
        count_fits[k] <= ((sel_paired ? PAIR_MULTIPLE[sel_type][k] : MULTIPLE[sel_type][k]) <=
                          budget_next);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LS_WAIT;
      running <= 1'b0;
      pending <= '0;
      mine <= '0;
      free_budget <= '0;
      settle <= '0;
      sel_group <= '0;
      sel_type <= '0;
      batch_pending <= '0;
      batch_cycles <= '0;
      batch_collars <= '0;
      batch_weight <= '0;
      end_low <= '0;
      end_base <= '0;
      batch_end <= '0;
      launch <= '0;
      launch_ctx <= '0;
      launch_collars <= '0;
      launch_session <= '0;
      sessions <= '0;
    end else if (clear) begin
      state <= LS_WAIT;
      running <= 1'b0;
      pending <= '0;
      mine <= '0;
      settle <= '0;
      launch <= '0;
      sessions <= '0;
    end else begin
      launch <= '0;
      mine <= mine & ~ctx_done;
      free_budget <= budget_next;
      pending <= pending | retest;

      // A batch's power comes back before its end leaves the backfill limit,
      // so backfill also waits out the settle count after every ctx_done.
      if ((ctx_done & mine) != '0) begin
        settle <= SETTLE_W'(SETTLE);
      end else if (settle != '0) begin
        settle <= settle - SETTLE_W'(1);
      end

      if (go) begin
        running <= 1'b1;
        pending <= mem_enable;
        free_budget <= budget;
      end

      case (state)
        LS_WAIT: begin
          if (running && !hold) begin
            state <= LS_CHOOSE;
          end
        end

        LS_CHOOSE: begin
          sel_group <= pick_group;
          sel_type <= pick_type;
          state <= (pick_valid && !hold) ? LS_FORM : LS_WAIT;
        end

        LS_FORM: begin
          batch_pending <= pending[sel_group*NC+:NC] & TYPE_MASK[sel_group][sel_type];
          batch_cycles <= type_cycles[sel_type];
          state <= LS_SELECT;
        end

        // The expected end is taken as now + 2 + T, since now moves on by
        // two before the launch; the add is split over this cycle and the next.
        LS_SELECT: begin
          for (int c = 0; c < NC; c++) begin
            batch_collars[c] <= batch_pending[c] && count_fits[upto[c]];
          end
          end_low <= {1'b0, now[LOW_W-1:0]} + {1'b0, batch_cycles[LOW_W-1:0]} + (LOW_W + 1)'(2);
          end_base <= now[CYCLE_W-1:LOW_W];
          state <= LS_WEIGH;
        end

        LS_WEIGH: begin
          batch_weight <= sel_paired ? PAIR_MULTIPLE[sel_type][chosen_upto[NC-1]] :
              MULTIPLE[sel_type][chosen_upto[NC-1]];
          batch_end <= end_high[HIGH_W] ? CYCLES_MAX : {end_high[HIGH_W-1:0], end_low[LOW_W-1:0]};
          state <= LS_LAUNCH;
        end

        LS_LAUNCH: begin
          state <= LS_WAIT;
          if (launching) begin
            launch[sel_group] <= 1'b1;
            launch_ctx <= ctx_pick;
            launch_collars <= batch_collars;
            launch_session <= sessions;
            sessions <= sessions + SESSION_W'(1);
            mine[sel_group][ctx_pick] <= 1'b1;
            pending[sel_group*NC+:NC] <= (pending[sel_group*NC+:NC] & ~batch_collars) |
                                         retest[sel_group*NC+:NC];
            free_budget <= budget_next - batch_weight;
            settle <= SETTLE_W'(SETTLE);
          end
        end

        default: state <= LS_WAIT;
      endcase
    end
  end

  assign end_high = {1'b0, end_base} + {1'b0, batch_cycles[CYCLE_W-1:LOW_W]} +
      (HIGH_W + 1)'(end_low[LOW_W]);

  // Weight of each running batch
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (launching && (sel_group == GROUP_W'(g)) && (ctx_pick == CTX_W'(c))) begin
          ctx_weight[g][c] <= batch_weight;
        end
      end
    end
  end

  // Every memory launched, every batch back, and the power returned
  assign quiet = (mine == '0) && (released == '0) && (group_release == '0) && (total_release == '0) &&
                 (state != LS_LAUNCH);
  assign finished = running && quiet && (pending == '0) && !go;

endmodule
