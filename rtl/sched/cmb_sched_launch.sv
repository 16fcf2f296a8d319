// Batch forming and power accounting. Every few cycles we pick the pending
// (group, type) of highest rank that has a free context and fits the free
// budget, or a shorter one that would end before the earliest running batch,
// and launch as many of its pending memories as fit, in memory-number order.
// Power is taken at launch and given back a few cycles after ctx_done.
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
  localparam int unsigned SETTLE = 6;
  localparam int unsigned SETTLE_W = 3;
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

  function automatic logic [NUM_TYPES-1:0][BUDGET_W-1:0] type_weights();
    logic [NUM_TYPES-1:0][BUDGET_W-1:0] weights;
    for (int t = 0; t < NUM_TYPES; t++) begin
      weights[t] = BUDGET_W'(MEM_TYPES[t].weight);
    end
    return weights;
  endfunction

  localparam logic [NUM_GROUPS-1:0][NUM_TYPES-1:0][NC-1:0] TYPE_MASK = type_masks();
  localparam logic [NUM_TYPES-1:0][BUDGET_W-1:0] WEIGHT = type_weights();

  function automatic logic [CYCLE_W-1:0] min_of(input logic [CYCLE_W-1:0] a,
                                                input logic [CYCLE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  typedef enum logic [2:0] {
    LS_WAIT,
    LS_CHOOSE,
    LS_FORM,
    LS_SELECT,
    LS_WEIGH,
    LS_LAUNCH
  } launch_state_e;

  launch_state_e                                    state;
  logic                                             running;

  // Per-test state
  logic          [  NUM_MEMS-1:0]                   pending;
  logic          [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] mine;
  logic          [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_free;
  logic          [  BUDGET_W-1:0]                   ctx_weight    [NUM_GROUPS][NUM_CONTEXTS];
  logic          [   CYCLE_W-1:0]                   ctx_end       [NUM_GROUPS][NUM_CONTEXTS];
  logic          [  BUDGET_W-1:0]                   free_budget;

  // Release pipeline
  logic          [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] released;
  logic          [NUM_GROUPS-1:0][    BUDGET_W-1:0] group_sum;
  logic          [NUM_GROUPS-1:0][    BUDGET_W-1:0] group_release;
  logic          [  BUDGET_W-1:0]                   total_release;
  logic          [  BUDGET_W-1:0]                   release_sum;

  // Candidates
  logic          [NUM_GROUPS-1:0][   NUM_TYPES-1:0] cand;
  logic          [ NUM_TYPES-1:0]                   fits;
  logic          [ NUM_TYPES-1:0]                   short_enough;
  logic          [  SETTLE_W-1:0]                   settle;
  logic                                             backfill_ok;

  // Earliest end of a running batch
  logic          [NUM_GROUPS-1:0][     CYCLE_W-1:0] group_min_end;
  logic          [    BLOCKS-1:0][     CYCLE_W-1:0] block_min_end;
  logic          [   CYCLE_W-1:0]                   min_end;
  logic          [   CYCLE_W-1:0]                   slack;

  // Choice and batch
  logic                                             pick_valid;
  logic          [   GROUP_W-1:0]                   pick_group;
  logic          [    TYPE_W-1:0]                   pick_type;
  logic          [   GROUP_W-1:0]                   sel_group;
  logic          [    TYPE_W-1:0]                   sel_type;
  logic          [        NC-1:0]                   batch_pending;
  logic          [  BUDGET_W-1:0]                   batch_unit;
  logic          [   CYCLE_W-1:0]                   batch_cycles;
  logic          [        NC-1:0]                   batch_collars;
  logic          [          NC:1]                   count_fits;
  logic          [        NC-1:0][     COUNT_W-1:0] ahead;
  logic          [   COUNT_W-1:0]                   batch_count;
  logic          [  BUDGET_W-1:0]                   batch_weight;
  logic                                             ctx_found;
  logic          [     CTX_W-1:0]                   ctx_pick;

  assign ctx_free = ~ctx_busy & ~mine;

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
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cand <= '0;
      fits <= '0;
      short_enough <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int t = 0; t < NUM_TYPES; t++) begin
          cand[g][t] <= ((pending[g*NC+:NC] & TYPE_MASK[g][t]) != '0) && (ctx_free[g] != '0);
        end
      end
      for (int t = 0; t < NUM_TYPES; t++) begin
        fits[t] <= (WEIGHT[t] <= free_budget);
        short_enough[t] <= (type_cycles[t] <= slack);
      end
    end
  end

  // Earliest expected end, four stages; a context not running counts as never ending
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_min_end <= '1;
      block_min_end <= '1;
      min_end <= '1;
      slack <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_min_end[g] <= min_of(
            min_of(
                mine[g][0] ? ctx_end[g][0] : CYCLES_MAX, mine[g][1] ? ctx_end[g][1] : CYCLES_MAX
            ),
            min_of(
                mine[g][2] ? ctx_end[g][2] : CYCLES_MAX, mine[g][3] ? ctx_end[g][3] : CYCLES_MAX)
        );
      end
      for (int b = 0; b < BLOCKS; b++) begin
        block_min_end[b] <= CYCLES_MAX;
        for (int g = 4 * b; g < 4 * b + 4; g++) begin
          if ((g < NUM_GROUPS) && (group_min_end[g] < block_min_end[b])) begin
            block_min_end[b] <= group_min_end[g];
          end
        end
      end
      min_end <= CYCLES_MAX;
      for (int b = 0; b < BLOCKS; b++) begin
        if (block_min_end[b] < min_end) begin
          min_end <= block_min_end[b];
        end
      end
      slack <= (min_end > now) ? (min_end - now) : '0;
    end
  end

  // Choice: first candidate in (rank, group) order that fits, where any
  // candidate but the top one must also end before the earliest running batch
  always_comb begin
    logic                  top_seen;
    logic [NUM_GROUPS-1:0] row;
    logic [    TYPE_W-1:0] rank_t;
    logic                  eligible;

    pick_valid = 1'b0;
    pick_group = '0;
    pick_type  = '0;
    top_seen   = 1'b0;
    for (int r = 0; r < NUM_TYPES; r++) begin
      rank_t = rank_type[r];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        row[g] = cand[g][rank_t];
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        eligible = row[g] && fits[rank_t] && (!top_seen || (short_enough[rank_t] && backfill_ok));
        if (eligible && !pick_valid) begin
          pick_valid = 1'b1;
          pick_group = GROUP_W'(g);
          pick_type  = rank_t;
        end
      end
      if (row != '0) begin
        top_seen = 1'b1;
      end
    end
  end

  assign backfill_ok = (settle == '0);

  // Batch: pending memories of the pair, first ones first, while they fit
  always_comb begin
    for (int k = 1; k <= NC; k++) begin
      count_fits[k] = (BUDGET_W'(k) * batch_unit <= free_budget);
    end
    batch_count = '0;
    for (int c = 0; c < NC; c++) begin
      batch_count = batch_count + COUNT_W'(batch_collars[c]);
    end
    for (int c = 0; c < NC; c++) begin
      ahead[c] = '0;
      for (int j = 0; j < c; j++) begin
        ahead[c] = ahead[c] + COUNT_W'(batch_pending[j]);
      end
    end
  end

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
      batch_unit <= '0;
      batch_cycles <= '0;
      batch_collars <= '0;
      batch_weight <= '0;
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
      free_budget <= free_budget + total_release;
      pending <= pending | retest;
      if (settle != '0) begin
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
          batch_unit <= WEIGHT[sel_type];
          batch_cycles <= type_cycles[sel_type];
          state <= LS_SELECT;
        end

        LS_SELECT: begin
          for (int c = 0; c < NC; c++) begin
            batch_collars[c] <= batch_pending[c] && count_fits[ahead[c]+COUNT_W'(1)];
          end
          state <= LS_WEIGH;
        end

        LS_WEIGH: begin
          batch_weight <= BUDGET_W'(batch_count) * batch_unit;
          state <= LS_LAUNCH;
        end

        LS_LAUNCH: begin
          state <= LS_WAIT;
          if (!hold && ctx_found && (batch_collars != '0)) begin
            launch[sel_group] <= 1'b1;
            launch_ctx <= ctx_pick;
            launch_collars <= batch_collars;
            launch_session <= sessions;
            sessions <= sessions + SESSION_W'(1);
            mine[sel_group][ctx_pick] <= 1'b1;
            pending[sel_group*NC+:NC] <= (pending[sel_group*NC+:NC] & ~batch_collars) |
                                         retest[sel_group*NC+:NC];
            free_budget <= free_budget + total_release - batch_weight;
            settle <= SETTLE_W'(SETTLE);
          end
        end

        default: state <= LS_WAIT;
      endcase
    end
  end

  // Weight and expected end of each running batch
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if ((state == LS_LAUNCH) && !hold && ctx_found && (batch_collars != '0) &&
            (sel_group == GROUP_W'(g)) && (ctx_pick == CTX_W'(c))) begin
          ctx_weight[g][c] <= batch_weight;
          ctx_end[g][c] <= ((now + batch_cycles) < now) ? CYCLES_MAX : (now + batch_cycles);
        end
      end
    end
  end

  // Every memory launched, every batch back, and the power returned
  assign quiet = (mine == '0) && (released == '0) && (group_release == '0) && (total_release == '0) &&
                 (state != LS_LAUNCH);
  assign finished = running && quiet && (pending == '0) && !go;

endmodule
