// Assertions on the session scheduler: power budget, launches, take-part flags and the program port
module cmb_sched_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start,
    input logic [   BUDGET_W-1:0]                   budget,
    input logic [   NUM_MEMS-1:0]                   mem_enable,
    input logic                                     hold,
    input logic                                     abort,
    input logic [ NUM_GROUPS-1:0]                   launch,
    input logic [      CTX_W-1:0]                   launch_ctx,
    input logic [NUM_COLLARS-1:0]                   launch_collars,
    input logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_busy,
    input logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_done,
    input logic [   NUM_MEMS-1:0]                   retest,
    input logic                                     repair_mode,
    input logic [     PASS_W-1:0]                   max_passes,
    input logic                                     aborted,
    input logic                                     busy,
    input logic                                     done,
    input logic                                     done_pulse,
    input logic                                     prog_err,
    input logic                                     budget_err,
    input logic                                     mode_err,
    input logic                                     transparent,
    input logic                                     infield,
    input logic                                     prog_req,
    input logic                                     prog_gnt,
    input logic [ ELEM_IDX_W-1:0]                   prog_index,
    input logic [      CTX_W-1:0]                   prog_tag,
    input logic                                     prog_rsp_valid,
    input elem_t                                    prog_rsp_elem,
    input logic [ PROG_SEL_W-1:0]                   prog_sel,
    input logic                                     golden,
    input logic [  NUM_TYPES-1:0]                   sched_part,
    input logic [  NUM_TYPES-1:0]                   sched_paired,
    input logic [   NUM_MEMS-1:0]                   sched_run,

    // Launcher state, for the account that makes the budget proof inductive
    input logic [            1:0]                   sched_state,
    input logic                                     launcher_running,
    input logic [            2:0]                   launcher_state,
    input logic [    GROUP_W-1:0]                   sel_group,
    input logic [   NUM_MEMS-1:0]                   pending,
    input logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] mine,
    input logic [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] released,
    input logic [   BUDGET_W-1:0]                   free_budget,
    input logic [ NUM_GROUPS-1:0][    BUDGET_W-1:0] group_release,
    input logic [   BUDGET_W-1:0]                   total_release,
    input logic [   BUDGET_W-1:0]                   launcher_weight [NUM_GROUPS][NUM_CONTEXTS],
    input logic [   BUDGET_W-1:0]                   sched_budget,
    input logic [   NUM_MEMS-1:0]                   sched_enable,
    input logic                                     go,
    input logic [     TYPE_W-1:0]                   sel_type,
    input logic [NUM_COLLARS-1:0]                   batch_pending,
    input logic [NUM_COLLARS-1:0]                   batch_collars,
    input logic [  NUM_COLLARS:0]                   count_fits,
    input logic [   BUDGET_W-1:0]                   batch_weight,
    input logic [   BUDGET_W-1:0]                   budget_next
);

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned FORM_LAG = 5;

  logic        [  BUDGET_W-1:0]                   budget_q;
  logic        [  NUM_MEMS-1:0]                   enable_q;
  logic        [  NUM_MEMS-1:0]                   run_q;
  logic        [  NUM_MEMS-1:0]                   launched;
  logic        [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] running;
  int unsigned                                    ctx_weight      [NUM_GROUPS][NUM_CONTEXTS];
  int unsigned                                    running_weight;
  int unsigned                                    launch_weight;
  logic                                           launch_one_type;
  logic                                           launch_in_order;
  logic        [   GROUP_W-1:0]                   launch_group;

  // Repair passes: re-tests owed, their age, and launches per memory
  logic                                           repair_q;
  int unsigned                                    pass_limit;
  logic        [  NUM_MEMS-1:0]                   owed;
  logic        [  NUM_MEMS-1:0]                   owed_settled;
  int unsigned                                    owed_age        [NUM_MEMS];
  int unsigned                                    passes          [NUM_MEMS];
  logic                                           passes_ok;
  logic        [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0][NC-1:0] ctx_batch;
  logic                                           retest_from_done;

  // Take-part and paired flags from the program as the store sends it, up to the first END
  logic                 [NUM_TYPES-1:0] part;
  logic                 [NUM_TYPES-1:0] paired;
  logic                                 end_seen;
  logic                                 golden_q;
  logic                                 launch_part;

  // Mode settings of the last START, and the SRAMs that cannot run transparently
  logic                                 transparent_q;
  logic                                 mode_bad_q;
  logic                                 launch_opaque;
  logic                 [ NUM_MEMS-1:0] opaque;

  function automatic logic [NUM_TYPES-1:0] types_present();
    logic [NUM_TYPES-1:0] present;
    present = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) present[mem_type(g, c)] = 1'b1;
    end
    return present;
  endfunction

  localparam logic [NUM_TYPES-1:0] TYPE_PRESENT = types_present();

  function automatic logic elem_masked(input elem_t elem);
    for (int k = 0; k < MAX_OPS; k++) begin
      if (k < int'(elem.op_count) && elem.ops[k].mask) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic elem_writes(input elem_t elem);
    for (int k = 0; k < MAX_OPS; k++) begin
      if (k < int'(elem.op_count) && elem.ops[k].write) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Weight charged for a memory of the type under the flags of this test
  function automatic int unsigned charged(input int unsigned type_id,
                                          input logic [NUM_TYPES-1:0] flags);
    return type_weight(type_id, flags[type_id]);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      part <= '0;
      paired <= '0;
      end_seen <= 1'b0;
      golden_q <= start && (prog_sel == PROG_ROM_SIG);
      transparent_q <= start && transparent;
      mode_bad_q <= start && ((repair_mode && (transparent || infield)) || (!transparent &&
          (prog_sel inside {PROG_TRANS_CM, PROG_TRANS_LR, PROG_TRANS_UCF})) ||
          (transparent && ((mem_enable & opaque) != '0)));
    end else if (prog_rsp_valid && !end_seen) begin
      if (prog_rsp_elem.kind == KIND_END) end_seen <= 1'b1;
      if (prog_rsp_elem.kind == KIND_MARCH) begin
        for (int t = 0; t < NUM_TYPES; t++) begin
          if (TYPE_PRESENT[t] && elem_takes_part(t, prog_rsp_elem.intra, prog_rsp_elem.intra_invert,
                              elem_masked(prog_rsp_elem), prog_rsp_elem.signature, transparent_q)) begin
            part[t] <= 1'b1;
            if (is_two_port(t) && prog_rsp_elem.pair != PAIR_OFF && elem_writes(prog_rsp_elem)) begin
              paired[t] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) begin
        run_q[g*NC+c] = enable_q[g*NC+c] && part[mem_type(g, c)];
        opaque[g*NC+c] = !is_rom(mem_type(g, c)) && !is_transparent(mem_type(g, c));
      end
    end
    launch_part = 1'b1;
    launch_opaque = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) begin
        if (launch[g] && launch_collars[c] && !part[mem_type(g, c)]) launch_part = 1'b0;
        if (launch[g] && launch_collars[c] && opaque[g*NC+c]) launch_opaque = 1'b1;
      end
    end
  end

  function automatic int unsigned first_collar(input logic [NC-1:0] collars);
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) begin
        return c;
      end
    end
    return 0;
  endfunction

  // Weight and type check of the batch going out
  always_comb begin
    int unsigned first_type;
    logic        seen;
    launch_weight = 0;
    launch_one_type = 1'b1;
    launch_group = '0;
    first_type = 0;
    seen = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (launch[g]) begin
        launch_group = GROUP_W'(g);
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (launch_collars[c]) begin
        launch_weight += charged(mem_type(int'(launch_group), c), paired);
        if (seen && (mem_type(int'(launch_group), c) != first_type)) begin
          launch_one_type = 1'b0;
        end
        if (!seen) begin
          first_type = mem_type(int'(launch_group), c);
        end
        seen = 1'b1;
      end
    end
  end

  // A batch takes its type's pending memories of the group in memory-number order
  always_comb begin
    int unsigned batch_type;
    logic        waiting;
    logic        skipped;
    batch_type = mem_type(int'(launch_group), first_collar(launch_collars));
    launch_in_order = 1'b1;
    skipped = 1'b0;
    for (int c = 0; c < NC; c++) begin
      waiting = run_q[launch_group*NC+c] &&
          (!launched[launch_group*NC+c] || owed_settled[launch_group*NC+c]) &&
          (mem_type(int'(launch_group), c) == batch_type);
      if (waiting && !launch_collars[c]) begin
        skipped = 1'b1;
      end else if (waiting && skipped) begin
        launch_in_order = 1'b0;
      end
    end
  end

  always_comb begin
    running_weight = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (running[g][c]) begin
          running_weight += ctx_weight[g][c];
        end
      end
    end
  end

  // Running batches as the groups see them: from launch to ctx_done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= '0;
      enable_q <= '0;
      launched <= '0;
      running  <= '0;
    end else begin
      if (start) begin
        budget_q <= budget;
        enable_q <= mem_enable;
        launched <= '0;
      end
      running <= running & ~ctx_done;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (launch[g]) begin
          launched[g*NC+:NC] <= launched[g*NC+:NC] | launch_collars;
          running[g][launch_ctx] <= 1'b1;
          ctx_weight[g][launch_ctx] <= launch_weight;
          ctx_batch[g][launch_ctx] <= launch_collars;
        end
      end
    end
  end

  // A re-test reaches the batch forming FORM_LAG cycles before its launch can show it
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      repair_q <= 1'b0;
      pass_limit <= 1;
      owed <= '0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        owed_age[m] <= 0;
        passes[m] <= 0;
      end
      if (start) begin
        repair_q <= repair_mode;
        pass_limit <= (repair_mode && max_passes > 1) ? int'(max_passes) : 1;
      end
    end else begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (retest[m]) begin
          owed[m] <= 1'b1;
          owed_age[m] <= 0;
        end else if (owed[m] && owed_age[m] < FORM_LAG) begin
          owed_age[m] <= owed_age[m] + 1;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (launch[g]) begin
          for (int c = 0; c < NC; c++) begin
            if (launch_collars[c]) begin
              owed[g*NC+c] <= 1'b0;
              passes[g*NC+c] <= passes[g*NC+c] + 1;
            end
          end
        end
      end
    end
  end

  // A re-test names only memories of a batch whose context is done in that cycle
  always_comb begin
    logic [NC-1:0] ending;
    retest_from_done = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ending = '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_done[g][c]) ending = ending | ctx_batch[g][c];
      end
      if ((retest[g*NC+:NC] & ~ending) != '0) retest_from_done = 1'b0;
    end
  end

  always_comb begin
    passes_ok = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      owed_settled[m] = owed[m] && (owed_age[m] >= FORM_LAG - 1);
    end
    for (int c = 0; c < NC; c++) begin
      if (launch_collars[c] && (passes[launch_group*NC+c] >= pass_limit)) begin
        passes_ok = 1'b0;
      end
    end
  end

  // Power account of the launcher and its agreement with the batches seen at the ports.
  // The bound on held weights takes every memory at its paired weight, the larger one.
  function automatic int unsigned all_weight();
    int unsigned sum;
    sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NC; c++) sum += type_weight(mem_type(g, c), 1'b1);
    end
    return sum;
  endfunction

  function automatic int unsigned collars_weight(input int unsigned group,
                                                 input logic [NC-1:0] collars,
                                                 input logic [NUM_TYPES-1:0] flags);
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) sum += charged(mem_type(group, c), flags);
    end
    return sum;
  endfunction

  localparam int unsigned ALL_WEIGHT = all_weight();
  localparam int unsigned CTX_LIMIT_W = $clog2(ALL_WEIGHT + 1);
  localparam int unsigned GROUP_LIMIT_W = CTX_LIMIT_W + $clog2(NUM_CONTEXTS);
  localparam int unsigned TOTAL_LIMIT_W = GROUP_LIMIT_W + $clog2(NUM_GROUPS);

  logic        [BUDGET_W-1:0]                     power_held;
  logic        [NUM_MEMS-1:0]                     expect_pending;
  logic        [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] expect_mine;
  logic                                           weights_match;
  logic                                           weights_small;
  logic                                           batch_weights;
  logic                                           batches_apart;

  always_comb begin
    power_held = total_release;
    weights_match = 1'b1;
    weights_small = ((total_release >> TOTAL_LIMIT_W) == '0);
    batches_apart = 1'b1;
    expect_pending = (sched_run & ~launched) | owed;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      power_held = power_held + group_release[g];
      if ((group_release[g] >> GROUP_LIMIT_W) != '0) weights_small = 1'b0;
      if (launch[g]) expect_pending[g*NC+:NC] = expect_pending[g*NC+:NC] & ~launch_collars;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (released[g][c] || mine[g][c]) begin
          power_held = power_held + launcher_weight[g][c];
          if ((launcher_weight[g][c] >> CTX_LIMIT_W) != '0) weights_small = 1'b0;
        end
        if (released[g][c] && int'(launcher_weight[g][c]) != ctx_weight[g][c]) begin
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
          if (int'(launcher_weight[g][c]) != launch_weight) weights_match = 1'b0;
        end else if (running[g][c] && int'(launcher_weight[g][c]) != ctx_weight[g][c]) begin
          weights_match = 1'b0;
        end
      end
    end
  end

  // Kept apart so that it is evaluated only when a batch starts or ends
  always_comb begin
    batch_weights = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (running[g][c] && ctx_weight[g][c] != collars_weight(g, ctx_batch[g][c], paired)) begin
          batch_weights = 1'b0;
        end
      end
    end
  end

  a_budget_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_budget == budget_q && sched_enable == enable_q);
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (sched_state != 2'd0));
  a_sel_group :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sel_group) < NUM_GROUPS);
  a_ctx_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_busy & ~running) == '0 && (ctx_done & ~running) == '0);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_state == 2'd0 |-> running == '0 && mine == '0);
  a_plan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_state == 2'd1 |-> !launcher_running && launcher_state == 3'd0 && mine == '0
      && released == '0 && group_release == '0 && total_release == '0 && launched == '0
      && owed == '0);
  a_launcher_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    !launcher_running |-> launcher_state == 3'd0 && pending == '0 && mine == '0);
  a_idle_launcher :
  assert property (@(posedge clk) disable iff (!rst_n) !launcher_running |-> mine == '0);
  a_running_mine :
  assert property (@(posedge clk) disable iff (!rst_n) expect_mine == mine);
  a_weights :
  assert property (@(posedge clk) disable iff (!rst_n) weights_match);
  a_batches_apart :
  assert property (@(posedge clk) disable iff (!rst_n) batches_apart);
  a_owed_launched :
  assert property (@(posedge clk) disable iff (!rst_n)
    (owed & ~launched) == '0 && (launched & ~sched_run) == '0);
  a_run_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_state == 2'd2 |-> sched_run == run_q);
  a_account :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_running |-> free_budget + power_held == budget_q && power_held <= budget_q)
  else $error("launcher holds %0d free and %0d out of budget %0d", free_budget, power_held, budget_q);
  a_weights_small :
  assert property (@(posedge clk) disable iff (!rst_n) weights_small);
  a_batch_weights :
  assert property (@(posedge clk) disable iff (!rst_n) batch_weights);
  a_go_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    go |-> sched_state == 2'd2 && !launcher_running && launcher_state == 3'd0 && mine == '0
      && released == '0 && group_release == '0 && total_release == '0 && launched == '0
      && owed == '0);
  a_launcher_state :
  assert property (@(posedge clk) disable iff (!rst_n) launcher_state <= 3'd5);
  a_launch_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) |-> launcher_state == 3'd0);
  a_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (released & mine) == '0);
  a_busy_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_busy & ctx_done) == '0);

  // Batch forming pipeline: within the pending memories of its pair, and within
  // the free budget seen at LS_FORM, which can only grow until the launch
  logic [NC-1:0] form_mask;
  logic          fits_kept;
  int unsigned   chosen_weight;

  always_comb begin
    form_mask = '0;
    for (int c = 0; c < NC; c++) begin
      form_mask[c] = (mem_type(int'(sel_group), c) == int'(sel_type)) && pending[sel_group*NC+c];
    end
    fits_kept = 1'b1;
    for (int k = 0; k <= NC; k++) begin
      if (count_fits[k] && k * charged(sel_type, paired) > int'(budget_next)) fits_kept = 1'b0;
    end
    chosen_weight = collars_weight(int'(sel_group), batch_collars, paired);
  end

  a_sel_type :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sel_type) < NUM_TYPES);
  a_form_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_state >= 3'd3 |-> (batch_pending & ~form_mask) == '0);
  a_form_fits :
  assert property (@(posedge clk) disable iff (!rst_n) launcher_state >= 3'd3 |-> fits_kept);
  a_select_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_state >= 3'd4 |-> (batch_collars & ~batch_pending) == '0);
  a_select_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_state >= 3'd4 |-> chosen_weight <= int'(budget_next));
  a_weigh :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_state == 3'd5 |-> int'(batch_weight) == chosen_weight);
  a_launch_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> launch[sel_group] && launch_one_type
      && mem_type(int'(sel_group), first_collar(launch_collars)) == int'(sel_type));
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) launcher_running |-> pending == expect_pending);

  // Release stages: each holds what the stage before it held a cycle earlier
  logic [NUM_GROUPS-1:0][BUDGET_W-1:0] release_now;
  logic [  BUDGET_W-1:0]               group_total;

  always_comb begin
    group_total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      release_now[g] = '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (released[g][c]) release_now[g] = release_now[g] + launcher_weight[g][c];
      end
      group_total = group_total + group_release[g];
    end
  end

  a_stage_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    !start |=> group_release == $past(release_now));
  a_share_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    !start |=> total_release == $past(group_total));
  a_launch_small :
  assert property (@(posedge clk) disable iff (!rst_n)
    launcher_state == 3'd5 |-> (batch_weight >> CTX_LIMIT_W) == '0);

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) running_weight <= int'(budget_q))
  else $error("running batches weigh %0d over budget %0d", running_weight, budget_q);

  a_one_launch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(launch));

  a_launch_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> (running_weight + launch_weight <= int'(budget_q)));

  a_launch_free_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> !ctx_busy[launch_group][launch_ctx] && !running[launch_group][launch_ctx]);

  a_launch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> ((launched[launch_group*NC+:NC] & ~owed[launch_group*NC+:NC] &
                         launch_collars) == '0));

  a_max_passes :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) |-> passes_ok);

  a_retest_repair_mode :
  assert property (@(posedge clk) disable iff (!rst_n) (retest != '0) |-> repair_q);

  a_retest_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) retest_from_done);

  a_retest_after_launch :
  assert property (@(posedge clk) disable iff (!rst_n) (retest & ~(launched & ~owed)) == '0);

  a_done_no_retest_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_pulse && !aborted |-> (owed == '0) && ((run_q & ~launched) == '0));

  // A memory whose type takes part in no march element is never launched
  a_launch_takes_part :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) |-> launch_part)
  else $error("launch of a memory whose type takes part in no march element");

  a_part_flags :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> sched_part == part)
  else $error("take-part flags %b, expected %b", sched_part, part);

  a_paired_flags :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> sched_paired == paired)
  else $error("paired flags %b, expected %b", sched_paired, paired);

  // A mode error comes with the check's result and stops the run
  a_mode_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prog_err || budget_err || mode_err) |-> (mode_err == mode_bad_q))
  else $error("mode error %0b, expected %0b", mode_err, mode_bad_q);

  a_mode_no_run :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !mode_bad_q);

  a_transparent_launch :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) && transparent_q |-> !launch_opaque)
  else $error("transparent launch of an SRAM that is not transparent-capable");

  a_golden :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> golden == golden_q);

  a_launch_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> ((~enable_q[launch_group*NC+:NC] & launch_collars) == '0));

  a_launch_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (launch != '0) |-> (launch_collars != '0) && launch_one_type);

  a_launch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) |-> launch_in_order);

  a_no_launch_held :
  assert property (@(posedge clk) disable iff (!rst_n) (launch != '0) |-> !hold && !abort && busy);

  a_done_from_own :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_done & ~running) == '0);

  a_idle_no_batch :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (running == '0));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_pulse == (done && !$past(done)));

  a_done_clears_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_pulse |-> !busy);

  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prog_err || budget_err || mode_err) |-> !busy && !done && $past(
      busy
  ));

  a_prog_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    prog_req && !prog_gnt |=> prog_req && $stable(
      prog_index
  ) && $stable(
      prog_tag
  ));

  a_prog_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) prog_gnt |-> prog_req);

endmodule

bind cmb_scheduler cmb_sched_checker u_sched_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start_accept),
    .budget        (ctrl.budget),
    .mem_enable    (ctrl.mem_enable),
    .hold          (hold),
    .abort         (state == SCHED_ABORT),
    .launch        (launch_pulse),
    .launch_ctx    (launch_ctx),
    .launch_collars(launch_collars),
    .ctx_busy      (ctx_busy),
    .ctx_done      (ctx_done),
    .retest        (retest),
    .repair_mode   (ctrl.repair_mode),
    .max_passes    (ctrl.max_passes),
    .aborted       (aborted),
    .busy          (busy),
    .done          (done),
    .done_pulse    (done_pulse),
    .prog_err      (prog_err),
    .budget_err    (budget_err),
    .mode_err      (mode_err),
    .transparent   (ctrl.transparent),
    .infield       (ctrl.infield),
    .prog_req      (prog.req),
    .prog_gnt      (prog.gnt),
    .prog_index    (prog.index),
    .prog_tag      (prog.tag),
    .prog_rsp_valid(prog.rsp_valid),
    .prog_rsp_elem (prog.rsp_elem),
    .prog_sel      (ctrl.prog_sel),
    .golden        (golden_q),
    .sched_part    (part_q),
    .sched_paired  (paired_q),
    .sched_run     (run_enable),
    .sched_state     (state),
    .launcher_running(u_launch.running),
    .launcher_state  (u_launch.state),
    .sel_group       (u_launch.sel_group),
    .pending         (u_launch.pending),
    .mine            (u_launch.mine),
    .released        (u_launch.released),
    .free_budget     (u_launch.free_budget),
    .group_release   (u_launch.group_release),
    .total_release   (u_launch.total_release),
    .launcher_weight (u_launch.ctx_weight),
    .sched_budget    (budget_q),
    .sched_enable    (enable_q),
    .go              (go),
    .sel_type        (u_launch.sel_type),
    .batch_pending   (u_launch.batch_pending),
    .batch_collars   (u_launch.batch_collars),
    .count_fits      (u_launch.count_fits),
    .batch_weight    (u_launch.batch_weight),
    .budget_next     (u_launch.budget_next)
);
