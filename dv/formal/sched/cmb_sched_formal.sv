// Proof harness: scheduler with free commands, free check results, take-part and paired flags, free group contexts and free re-tests
module cmb_sched_formal
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter bit ACCOUNT = 1'b1
) (
    input logic                                     clk,
    input logic                                     reset_request,
    input logic                                     start,
    input logic                                     abort,
    input logic                                     abort_early,
    input logic                                     pause,
    input logic                                     resume,
    input logic                                     cont,
    input logic  [  BUDGET_W-1:0]                   budget,
    input logic  [  NUM_MEMS-1:0]                   mem_enable,
    input logic                                     repair_mode,
    input logic                                     transparent,
    input logic                                     infield,
    input logic  [    PASS_W-1:0]                   max_passes,
    input logic                                     prog_gnt,
    input elem_t                                    prog_elem,
    input logic  [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_finish,
    input logic  [NUM_GROUPS-1:0]                   held,
    input logic  [NUM_GROUPS-1:0]                   any_fail,
    input logic  [NUM_GROUPS-1:0][NUM_COLLARS-1:0]  retest
);

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned SUM_W = BUDGET_W + 1;

  // Weight of every subset of a group's collars, from the type table, each type
  // at its paired weight where the check flagged it
  function automatic logic [SUM_W-1:0] collars_weight(input int unsigned group,
                                                      input logic [NC-1:0] collars,
                                                      input logic [NUM_TYPES-1:0] flags);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) sum = sum + SUM_W'(type_weight(mem_type(group, c), flags[mem_type(group, c)]));
    end
    return sum;
  endfunction

  // Collars of one type in a group
  function automatic logic [NC-1:0] type_mask(input int unsigned group, input int unsigned mem_kind);
    logic [NC-1:0] mask;
    for (int c = 0; c < NC; c++) mask[c] = (mem_type(group, c) == mem_kind);
    return mask;
  endfunction

  // Reset in the first cycle, and wherever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  cmb_ctrl_if ctrl ();
  cmb_prog_if prog ();
  cmb_launch_if launch_port[NUM_GROUPS] ();

  cmb_scheduler u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (ctrl.sched),
      .prog  (prog.requester),
      .launch(launch_port)
  );

  // Register block side: BUDGET and MEM_ENABLE do not change while busy
  logic [BUDGET_W-1:0] budget_last;
  logic [NUM_MEMS-1:0] enable_last;
  logic                repair_last;
  logic                transparent_last;
  logic                infield_last;
  logic [  PASS_W-1:0] passes_last;

  always_ff @(posedge clk) begin
    budget_last <= budget;
    enable_last <= mem_enable;
    repair_last <= repair_mode;
    transparent_last <= transparent;
    infield_last <= infield;
    passes_last <= max_passes;
  end

  assign ctrl.start       = start;
  assign ctrl.abort       = abort;
  assign ctrl.abort_early = abort_early;
  assign ctrl.pause       = pause;
  assign ctrl.resume      = resume;
  assign ctrl.cont        = cont;
  assign ctrl.budget      = budget;
  assign ctrl.mem_enable  = mem_enable;
  assign ctrl.prog_sel    = PROG_RAM;
  assign ctrl.diag_mode   = DIAG_GONOGO;
  assign ctrl.repair_mode = repair_mode;
  assign ctrl.max_passes  = max_passes;
  assign ctrl.transparent = transparent;
  assign ctrl.infield     = infield;
  assign ctrl.grant_timeout = '0;

  always_comb begin
    if (rst_n && ctrl.busy) begin
      assume (budget == budget_last && mem_enable == enable_last);
      assume (repair_mode == repair_last && max_passes == passes_last);
      assume (transparent == transparent_last && infield == infield_last);
    end
  end

  // Program store: gnt on a request held since the cycle before, never two in a row,
  // and any element one cycle later with the tag of the granted request
  logic             req_last;
  logic             gnt_last;
  logic [CTX_W-1:0] tag_granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_last <= 1'b0;
      gnt_last <= 1'b0;
    end else begin
      req_last <= prog.req;
      gnt_last <= prog_gnt;
    end
    if (prog_gnt) tag_granted <= prog.tag;
  end

  always_comb begin
    if (prog_gnt) assume (rst_n && prog.req && req_last && !gnt_last);
  end

  assign prog.gnt       = prog_gnt;
  assign prog.rsp_valid = gnt_last;
  assign prog.rsp_tag   = tag_granted;
  assign prog.rsp_elem  = prog_elem;

  // Group contexts: busy from the cycle after launch, ctx_done whenever the
  // environment ends the batch, in the cycle in which ctx_busy is low again
  logic [NUM_GROUPS-1:0]                   launch;
  logic [     CTX_W-1:0]                   launch_ctx;
  logic [        NC-1:0]                   launch_collars;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_busy;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_done;
  logic                                    hold;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign launch[g] = launch_port[g].launch;
    assign launch_port[g].ctx_busy = ctx_busy[g];
    assign launch_port[g].ctx_done = ctx_done[g];
    assign launch_port[g].held = held[g];
    assign launch_port[g].any_fail = any_fail[g];
    assign launch_port[g].retest = retest[g];
    assign launch_port[g].grant_events = '0;

    for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ctx_busy[g][c] <= 1'b0;
          ctx_done[g][c] <= 1'b0;
        end else begin
          ctx_done[g][c] <= ctx_busy[g][c] && ctx_finish[g][c];
          if (launch[g] && (launch_ctx == CTX_W'(c))) begin
            ctx_busy[g][c] <= 1'b1;
          end else if (ctx_finish[g][c]) begin
            ctx_busy[g][c] <= 1'b0;
          end
        end
      end
    end
  end

  assign launch_ctx     = launch_port[0].launch_ctx;
  assign launch_collars = launch_port[0].launch_collars;
  assign hold           = launch_port[0].hold;

  // Our own account of the running batches, from the launches and ctx_done only
  logic [  BUDGET_W-1:0]                   budget_q;
  logic [  NUM_MEMS-1:0]                   enable_q;
  logic [ NUM_TYPES-1:0]                   part_q;
  logic [ NUM_TYPES-1:0]                   paired_q;
  logic [  NUM_MEMS-1:0]                   run_q;
  logic [  NUM_MEMS-1:0]                   launched;
  logic [  NUM_MEMS-1:0]                   owed;
  logic                                    repair_q;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0][NC-1:0] ctx_batch;
  logic [NUM_GROUPS-1:0][NC-1:0]           ending;
  logic                                    launch_batch;
  logic                                    launch_retest;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] running;
  logic [     SUM_W-1:0]                   ctx_weight      [NUM_GROUPS][NUM_CONTEXTS];
  logic [     SUM_W+2:0]                   running_weight;
  logic [     SUM_W+2:0]                   launch_weight;
  logic                                    start_taken;
  logic                                    launch_any;
  logic                                    launch_ctx_free;
  logic                                    launch_new;
  logic                                    launch_enabled;
  logic [           3:0]                   running_count;

  assign start_taken = start && !ctrl.busy;
  assign launch_any  = (launch != '0);

  // Take-part and paired flags: whatever the free check reports when it ends, kept for the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q   <= '0;
      paired_q <= '0;
    end else if (u_dut.state == 2'd1 && u_dut.plan_done) begin
      part_q   <= u_dut.type_part;
      paired_q <= u_dut.type_paired;
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) run_q[g*NC+c] = enable_q[g*NC+c] && part_q[mem_type(g, c)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= '0;
      enable_q <= '0;
      launched <= '0;
      owed     <= '0;
      repair_q <= 1'b0;
      running  <= '0;
    end else begin
      if (start_taken) begin
        budget_q <= budget;
        enable_q <= mem_enable;
        launched <= '0;
        owed     <= '0;
        repair_q <= repair_mode;
      end
      running <= running & ~ctx_done;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!start_taken) owed[g*NC+:NC] <= owed[g*NC+:NC] | retest[g];
        if (launch[g]) begin
          launched[g*NC+:NC] <= launched[g*NC+:NC] | launch_collars;
          owed[g*NC+:NC] <= (owed[g*NC+:NC] | retest[g]) & ~launch_collars;
          running[g][launch_ctx] <= 1'b1;
          ctx_weight[g][launch_ctx] <= collars_weight(g, launch_collars, paired_q);
          ctx_batch[g][launch_ctx] <= launch_collars;
        end
      end
    end
  end

  // Collars: a re-test in repair mode only, for a memory of a batch whose context
  // is done in that cycle (the collar's pass limit is left free)
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ending[g] = '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_done[g][c] && running[g][c]) ending[g] = ending[g] | ctx_batch[g][c];
      end
      if (rst_n) assume ((retest[g] & ~ending[g]) == '0 && (retest[g] == '0 || repair_q));
      else assume (retest[g] == '0);
    end
  end

  always_comb begin
    running_weight  = '0;
    launch_weight   = '0;
    launch_ctx_free = 1'b1;
    launch_new      = 1'b1;
    launch_enabled  = 1'b1;
    launch_batch    = 1'b1;
    launch_retest   = 1'b0;
    running_count   = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (running[g][c]) begin
          running_weight = running_weight + (SUM_W + 3)'(ctx_weight[g][c]);
          running_count  = running_count + 4'd1;
        end
      end
      if (launch[g]) begin
        launch_weight = launch_weight + (SUM_W + 3)'(collars_weight(g, launch_collars, paired_q));
        if (ctx_busy[g][launch_ctx] || running[g][launch_ctx]) launch_ctx_free = 1'b0;
        if ((launched[g*NC+:NC] & ~owed[g*NC+:NC] & launch_collars) != '0) launch_new = 1'b0;
        if (launch_collars == '0) launch_batch = 1'b0;
        if ((launched[g*NC+:NC] & owed[g*NC+:NC] & launch_collars) != '0) launch_retest = 1'b1;
        for (int c = 0; c < NC; c++) begin
          for (int k = 0; k < NC; k++) begin
            if (launch_collars[c] && launch_collars[k] && mem_type(g, c) != mem_type(g, k)) begin
              launch_batch = 1'b0;
            end
          end
        end
        if ((~run_q[g*NC+:NC] & launch_collars) != '0) launch_enabled = 1'b0;
      end
    end
  end

  // Power budget, free contexts, one launch per memory and START besides re-tests
  always_comb begin
    if (rst_n) begin
      a_budget : assert (running_weight <= (SUM_W + 3)'(budget_q));
      a_launch_fits :
      assert (!launch_any || (running_weight + launch_weight <= (SUM_W + 3)'(budget_q)));
      a_idle_no_batch : assert (ctrl.busy || running == '0);
      a_one_launch : assert ((launch & (launch - 1'b1)) == '0);
      a_launch_free_ctx : assert (!launch_any || launch_ctx_free);
      a_launch_once : assert (!launch_any || launch_new);
      a_launch_enabled : assert (!launch_any || launch_enabled);
      a_no_launch_held : assert (!launch_any || (!hold && ctrl.busy));
      a_launch_batch : assert (!launch_any || launch_batch);
      a_done_no_retest_owed :
      assert (!(ctrl.done_pulse && !ctrl.aborted) || (owed == '0 && (run_q & ~launched) == '0));
      a_golden : assert (launch_port[0].golden == 1'b0);
    end
  end

  // Launcher state against our account, the facts an unbounded proof needs
  // beside the properties above. They are proved like the others.
  logic [NUM_MEMS-1:0] expect_pending;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] expect_mine;
  logic             weights_match;
  logic             batches_apart;
  logic             weights_small;
  logic             batch_weights;

  // Every memory at its paired weight, the larger one, bounds what the launcher can hold
  function automatic int unsigned all_weight();
    int unsigned sum;
    sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) sum = sum + type_weight(mem_type(g, c), 1'b1);
    end
    return sum;
  endfunction

  localparam int unsigned ALL_WEIGHT = all_weight();
  localparam int unsigned CTX_LIMIT_W = $clog2(ALL_WEIGHT + 1);
  localparam int unsigned GROUP_LIMIT_W = CTX_LIMIT_W + $clog2(NUM_CONTEXTS);
  localparam int unsigned TOTAL_LIMIT_W = GROUP_LIMIT_W + $clog2(NUM_GROUPS);

  always_comb begin
    weights_match = 1'b1;
    batches_apart = 1'b1;
    weights_small = ((u_dut.u_launch.total_release >> TOTAL_LIMIT_W) == '0);
    batch_weights = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((u_dut.u_launch.group_release[g] >> GROUP_LIMIT_W) != '0) weights_small = 1'b0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if ((u_dut.u_launch.released[g][c] || u_dut.u_launch.mine[g][c])
            && (u_dut.u_launch.ctx_weight[g][c] >> CTX_LIMIT_W) != '0) begin
          weights_small = 1'b0;
        end
        if (running[g][c] && ctx_weight[g][c] != collars_weight(g, ctx_batch[g][c], paired_q)) begin
          batch_weights = 1'b0;
        end
        if (u_dut.u_launch.released[g][c] && (SUM_W)'(u_dut.u_launch.ctx_weight[g][c]) != ctx_weight[g][c]) begin
          weights_match = 1'b0;
        end
        if (running[g][c] && (ctx_batch[g][c] & ~(launched[g*NC+:NC] & ~owed[g*NC+:NC])) != '0) begin
          batches_apart = 1'b0;
        end
        for (int k = 0; k < NUM_CONTEXTS; k++) begin
          if (k != c && running[g][c] && running[g][k] && (ctx_batch[g][c] & ctx_batch[g][k]) != '0) begin
            batches_apart = 1'b0;
          end
        end
        expect_mine[g][c] = running[g][c] || (launch[g] && launch_ctx == CTX_W'(c));
        if (launch[g] && launch_ctx == CTX_W'(c)) begin
          if ((SUM_W)'(u_dut.u_launch.ctx_weight[g][c]) != collars_weight(g, launch_collars, paired_q)) begin
            weights_match = 1'b0;
          end
        end else if (running[g][c] && (SUM_W)'(u_dut.u_launch.ctx_weight[g][c]) != ctx_weight[g][c]) begin
          weights_match = 1'b0;
        end
      end
    end
    expect_pending = (run_q & ~launched) | owed;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (launch[g]) expect_pending[g*NC+:NC] = expect_pending[g*NC+:NC] & ~launch_collars;
    end
  end

  // The same power split by stage, for the induction. A batch end moves a
  // weight from its context through released, group_release and
  // total_release back to the free budget, and the stages after released
  // hold sums over a group. We keep each context's part of those two stages
  // in registers of our own (two_weight, three_weight), so that each stage
  // is a sum over one group in the launcher's own form. The weights on the
  // contexts (own: launched and not yet released, or released) are added up
  // one context at a time in own_prefix, whose entry j is the sum over the
  // group's first j contexts. Every step of the proof then adds only a few
  // terms, and each stage is a sum of small weights that cannot wrap.
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0]                two_valid;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0]                three_valid;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0][BUDGET_W-1:0]  two_weight;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0][BUDGET_W-1:0]  three_weight;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0][BUDGET_W-1:0]  own_weight;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS:0][BUDGET_W-1:0]   own_prefix;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS:0][BUDGET_W-1:0]   release_prefix;
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS:0][BUDGET_W-1:0]   launch_prefix;
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0]                    total_share;
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0]                    two_sum;
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0]                    three_sum;
  logic [BUDGET_W-1:0]                                    share_sum;
  logic [BUDGET_W-1:0]                                    held_sum;
  logic                                                   own_match;
  logic                                                   stages_small;

  always_comb begin
    share_sum = '0;
    held_sum = '0;
    stages_small = 1'b1;
    own_match = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      // The same order and form as the launcher's group_sum
      two_sum[g] = '0;
      three_sum[g] = '0;
      release_prefix[g][0] = '0;
      launch_prefix[g][0] = '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (two_valid[g][c]) two_sum[g] = two_sum[g] + two_weight[g][c];
        if (three_valid[g][c]) three_sum[g] = three_sum[g] + three_weight[g][c];
        release_prefix[g][c+1] = release_prefix[g][c];
        if (u_dut.u_launch.released[g][c]) begin
          release_prefix[g][c+1] = release_prefix[g][c] + u_dut.u_launch.ctx_weight[g][c];
        end
        launch_prefix[g][c+1] = launch_prefix[g][c];
        if (u_dut.u_launch.launching && u_dut.u_launch.sel_group == GROUP_W'(g)
            && u_dut.u_launch.ctx_pick == CTX_W'(c)) begin
          launch_prefix[g][c+1] = launch_prefix[g][c] + u_dut.u_launch.batch_weight;
        end
        own_weight[g][c] = '0;
        if (u_dut.u_launch.mine[g][c] || u_dut.u_launch.released[g][c]) begin
          own_weight[g][c] = u_dut.u_launch.ctx_weight[g][c];
        end
        if (own_prefix[g][c+1] != (c == 0 ? '0 : own_prefix[g][c]) + own_weight[g][c]) begin
          own_match = 1'b0;
        end
        if ((two_valid[g][c] && (two_weight[g][c] >> CTX_LIMIT_W) != '0)
            || (three_valid[g][c] && (three_weight[g][c] >> CTX_LIMIT_W) != '0)) begin
          stages_small = 1'b0;
        end
      end
      share_sum = share_sum + total_share[g];
      held_sum = held_sum + three_sum[g] + two_sum[g] + own_prefix[g][NUM_CONTEXTS];
      if ((total_share[g] >> GROUP_LIMIT_W) != '0) stages_small = 1'b0;
      if ((own_prefix[g][NUM_CONTEXTS] >> GROUP_LIMIT_W) != '0) stages_small = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.u_launch.clear) begin
      two_valid   <= '0;
      three_valid <= '0;
      total_share <= '0;
      own_prefix  <= '0;
    end else begin
      two_valid   <= u_dut.u_launch.released;
      three_valid <= two_valid;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        total_share[g] <= u_dut.u_launch.group_release[g];
        for (int c = 1; c <= NUM_CONTEXTS; c++) begin
          own_prefix[g][c] <= own_prefix[g][c] - release_prefix[g][c] + launch_prefix[g][c];
        end
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        two_weight[g][c]   <= u_dut.u_launch.ctx_weight[g][c];
        three_weight[g][c] <= two_weight[g][c];
      end
    end
  end

  always_comb begin
    if (ACCOUNT && rst_n) begin
      a_busy_state : assert (u_dut.busy == (u_dut.state != 2'd0));
      a_sel_group : assert (u_dut.u_launch.sel_group <= GROUP_W'(NUM_GROUPS - 1));
      a_ctx_running : assert ((ctx_busy & ~running) == '0 && (ctx_done & ~running) == '0);
      a_idle_quiet : assert (u_dut.state != 2'd0 || (running == '0 && u_dut.u_launch.mine == '0));
      a_plan_quiet :
      assert (u_dut.state != 2'd1 || (!u_dut.u_launch.running && u_dut.u_launch.state == 3'd0
              && u_dut.u_launch.mine == '0 && u_dut.u_launch.released == '0
              && u_dut.u_launch.group_release == '0 && u_dut.u_launch.total_release == '0
              && launched == '0 && owed == '0));
      a_go_quiet :
      assert (!u_dut.go || (u_dut.state == 2'd2 && !u_dut.u_launch.running
              && u_dut.u_launch.state == 3'd0 && u_dut.u_launch.mine == '0
              && u_dut.u_launch.released == '0 && u_dut.u_launch.group_release == '0
              && u_dut.u_launch.total_release == '0 && launched == '0 && owed == '0));
      a_launcher_state : assert (u_dut.u_launch.state <= 3'd5);
      a_launch_wait : assert (!launch_any || u_dut.u_launch.state == 3'd0);
      a_release_apart : assert ((u_dut.u_launch.released & u_dut.u_launch.mine) == '0);
      a_busy_done_apart : assert ((ctx_busy & ctx_done) == '0);
      a_launcher_off :
      assert (u_dut.u_launch.running || (u_dut.u_launch.state == 3'd0
              && u_dut.u_launch.pending == '0));
      a_budget_copy : assert (u_dut.budget_q == budget_q && u_dut.enable_q == enable_q);
      a_run_copy : assert (u_dut.run_enable == run_q);
      a_paired_copy : assert (u_dut.paired_q == paired_q);
      a_running_mine : assert (expect_mine == u_dut.u_launch.mine);
      a_weights : assert (weights_match);
      a_weights_small : assert (weights_small);
      a_batch_weights : assert (batch_weights);
      a_batches_apart : assert (batches_apart);
      a_owed_launched : assert ((owed & ~launched) == '0 && (launched & ~run_q) == '0);
      a_idle_launcher : assert (u_dut.u_launch.running || u_dut.u_launch.mine == '0);
      a_pending : assert (!u_dut.u_launch.running || u_dut.u_launch.pending == expect_pending);
    end
  end

  // Batch forming pipeline: the batch stays within the pending memories of its
  // pair and its count stays within what the free budget allowed at LS_FORM
  logic [     NC-1:0] form_mask;
  logic [SUM_W+2:0]   budget_next;
  logic               fits_kept;
  logic [SUM_W+2:0]   chosen_weight;

  always_comb begin
    form_mask = type_mask(u_dut.u_launch.sel_group, u_dut.u_launch.sel_type)
        & u_dut.u_launch.pending[u_dut.u_launch.sel_group*NC+:NC];
    budget_next = (SUM_W + 3)'(u_dut.u_launch.budget_next);
    fits_kept = 1'b1;
    for (int k = 0; k <= NC; k++) begin
      if (u_dut.u_launch.count_fits[k]
          && (SUM_W + 3)'(k * type_weight(u_dut.u_launch.sel_type, paired_q[u_dut.u_launch.sel_type]))
             > budget_next) begin
        fits_kept = 1'b0;
      end
    end
    chosen_weight = (SUM_W + 3)'(collars_weight(u_dut.u_launch.sel_group, u_dut.u_launch.batch_collars,
                                                paired_q));
  end

  always_comb begin
    if (ACCOUNT && rst_n) begin
      a_sel_type : assert (u_dut.u_launch.sel_type < TYPE_W'(NUM_TYPES));
      if (u_dut.u_launch.state >= 3'd3) begin
        a_form_pending : assert ((u_dut.u_launch.batch_pending & ~form_mask) == '0);
      end
      if (u_dut.u_launch.state >= 3'd4) begin
        a_select_pending : assert ((u_dut.u_launch.batch_collars & ~u_dut.u_launch.batch_pending) == '0);
      end
      if (u_dut.u_launch.state == 3'd5) begin
        a_weigh : assert ((SUM_W + 3)'(u_dut.u_launch.batch_weight) == chosen_weight);
      end
      if (launch_any) begin
        a_launch_pair :
        assert (launch[u_dut.u_launch.sel_group]
                && (launch_collars & ~type_mask(u_dut.u_launch.sel_group, u_dut.u_launch.sel_type)) == '0);
      end
    end
  end

  // The power account. Its tasks take the launch rules and the bookkeeping
  // as proved.
  always_comb begin
    if (ACCOUNT && rst_n) begin
      a_share_total : assert (u_dut.u_launch.total_release == share_sum);
      a_stage_two : assert (u_dut.u_launch.group_release == two_sum);
      a_stage_three : assert (total_share == three_sum);
      a_stages_small : assert (stages_small);
      a_launch_small :
      assert (u_dut.u_launch.state != 3'd5
              || (u_dut.u_launch.batch_weight >> CTX_LIMIT_W) == '0);
      a_own_held : assert (own_match);
      a_free_held :
      assert (!u_dut.u_launch.running || u_dut.u_launch.free_budget + held_sum == budget_q);
      a_held_bound : assert (!u_dut.u_launch.running || held_sum <= budget_q);
      if (u_dut.u_launch.state >= 3'd3) a_form_fits : assert (fits_kept);
      if (u_dut.u_launch.state >= 3'd4) a_select_fits : assert (chosen_weight <= budget_next);
    end
  end

  // A memory held back for power: it does not fit beside the running batches,
  // and is launched after one of them has ended
  logic [NUM_MEMS-1:0] power_wait;
  logic [         1:0] launches_seen;
  logic [         1:0] ends_seen;
  logic                launch_waited;

  always_ff @(posedge clk) begin
    if (!rst_n || start_taken) begin
      power_wait    <= '0;
      launches_seen <= '0;
      ends_seen     <= '0;
    end else begin
      if (launch_any && launches_seen != 2'd3) launches_seen <= launches_seen + 2'd1;
      if ((ctx_done & running) != '0 && ends_seen != 2'd3) ends_seen <= ends_seen + 2'd1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NC; c++) begin
          if (ctrl.busy && run_q[g*NC+c] && !launched[g*NC+c] && running != '0
              && running_weight + (SUM_W + 3)'(type_weight(mem_type(g, c), paired_q[mem_type(g, c)]))
                 > (SUM_W + 3)'(budget_q)) begin
            power_wait[g*NC+c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    launch_waited = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (launch[g] && (launch_collars & power_wait[g*NC+:NC]) != '0) launch_waited = 1'b1;
    end
  end

  // Reachability: two batches side by side at a full budget, a re-test, a whole
  // test, and a second launch that had to wait for power
  always_comb begin
    if (rst_n) begin
      c_power_wait : cover (launch_waited && launches_seen != '0 && ends_seen != '0);
      c_two_batches_full : cover (running_count >= 2 && running_weight == (SUM_W + 3)'(budget_q));
      c_retest_launch : cover (launch_retest);
      c_all_launched : cover (ctrl.done && !ctrl.aborted && run_q != '0 && launched == run_q);
      c_part_left_out : cover (ctrl.done && !ctrl.aborted && launched != '0 && run_q != enable_q);
    end
  end

endmodule
