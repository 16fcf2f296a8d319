// Proof harness: scheduler with free commands, a free program store and free group contexts
module cmb_sched_formal
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic                                     clk,
    input logic                                     reset_request,
    input logic                                     start,
    input logic                                     abort,
    input logic                                     pause,
    input logic                                     resume,
    input logic                                     cont,
    input logic  [  BUDGET_W-1:0]                   budget,
    input logic  [  NUM_MEMS-1:0]                   mem_enable,
    input logic                                     prog_gnt,
    input elem_t                                    prog_elem,
    input logic  [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_finish,
    input logic  [NUM_GROUPS-1:0]                   held,
    input logic  [NUM_GROUPS-1:0]                   any_fail
);

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned SUM_W = BUDGET_W + 1;

  // Weight of every subset of a group's collars, from the type table
  function automatic logic [SUM_W-1:0] collars_weight(input int unsigned group,
                                                      input logic [NC-1:0] collars);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) sum = sum + SUM_W'(MEM_TYPES[mem_type(group, c)].weight);
    end
    return sum;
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

  always_ff @(posedge clk) begin
    budget_last <= budget;
    enable_last <= mem_enable;
  end

  assign ctrl.start       = start;
  assign ctrl.abort       = abort;
  assign ctrl.pause       = pause;
  assign ctrl.resume      = resume;
  assign ctrl.cont        = cont;
  assign ctrl.budget      = budget;
  assign ctrl.mem_enable  = mem_enable;
  assign ctrl.prog_sel    = PROG_RAM;
  assign ctrl.diag_mode   = DIAG_GONOGO;
  assign ctrl.repair_mode = 1'b0;
  assign ctrl.max_passes  = '0;

  always_comb begin
    if (rst_n && ctrl.busy) assume (budget == budget_last && mem_enable == enable_last);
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
    assign launch_port[g].retest = '0;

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
  logic [  NUM_MEMS-1:0]                   launched;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_q <= '0;
      enable_q <= '0;
      launched <= '0;
      running  <= '0;
    end else begin
      if (start_taken) begin
        budget_q <= budget;
        enable_q <= mem_enable;
        launched <= '0;
      end
      running <= running & ~ctx_done;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (launch[g]) begin
          launched[g*NC+:NC] <= launched[g*NC+:NC] | launch_collars;
          running[g][launch_ctx] <= 1'b1;
          ctx_weight[g][launch_ctx] <= collars_weight(g, launch_collars);
        end
      end
    end
  end

  always_comb begin
    running_weight  = '0;
    launch_weight   = '0;
    launch_ctx_free = 1'b1;
    launch_new      = 1'b1;
    launch_enabled  = 1'b1;
    running_count   = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (running[g][c]) begin
          running_weight = running_weight + (SUM_W + 3)'(ctx_weight[g][c]);
          running_count  = running_count + 4'd1;
        end
      end
      if (launch[g]) begin
        launch_weight = launch_weight + (SUM_W + 3)'(collars_weight(g, launch_collars));
        if (ctx_busy[g][launch_ctx] || running[g][launch_ctx]) launch_ctx_free = 1'b0;
        if ((launched[g*NC+:NC] & launch_collars) != '0) launch_new = 1'b0;
        if ((~enable_q[g*NC+:NC] & launch_collars) != '0) launch_enabled = 1'b0;
      end
    end
  end

  // Power budget, free contexts, one launch per memory and START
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
    end
  end

  // Reachability: two batches running side by side at a full budget, and a whole test
  always_comb begin
    if (rst_n) begin
      c_two_batches_full : cover (running_count >= 2 && running_weight == (SUM_W + 3)'(budget_q));
      c_all_launched : cover (ctrl.done && !ctrl.aborted && enable_q != '0 && launched == enable_q);
    end
  end

endmodule
