// Session scheduler. At START we check the program and work out each memory
// type's test cycles and whether it takes part at all (cmb_sched_plan), then
// launch batches of one group and one type on free group contexts under the
// power budget (cmb_sched_launch) until every enabled memory of a taking-part
// type has run once. A START whose mode settings conflict is refused with the
// check's result. PAUSE holds the groups, ABORT holds them and waits for
// every context to come back, and the status follows both.
module cmb_scheduler
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          cmb_ctrl_if.sched     ctrl,
          cmb_prog_if.requester prog,
          cmb_launch_if.sched   launch[NUM_GROUPS]
);

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_PLAN,
    SCHED_RUN,
    SCHED_ABORT
  } sched_state_e;

  sched_state_e                                     state;

  logic                                             start_accept;
  logic                                             abort_req;
  logic                                             pausing;
  logic                                             busy;
  logic                                             done;
  logic                                             done_pulse;
  logic                                             aborted;
  logic                                             paused;
  logic                                             prog_err;
  logic                                             budget_err;
  logic                                             mode_bad;
  logic                                             mode_err;
  logic         [        MEM_W:0]                   grant_sum;
  logic         [        MEM_W:0]                   grant_events;
  logic         [ NUM_GROUPS-1:0][      COLLAR_W:0] group_grant_events;
  logic                                             test_start;
  logic                                             fail_armed;
  logic         [ NUM_GROUPS-1:0]                   group_fail;
  logic         [    CYCLE_W-1:0]                   cycles;
  logic         [   NUM_MEMS-1:0]                   enable_q;
  logic         [   BUDGET_W-1:0]                   budget_q;
  logic         [  NUM_TYPES-1:0]                   part_q;
  logic         [  NUM_TYPES-1:0]                   paired_q;
  logic         [   NUM_MEMS-1:0]                   run_enable;
  logic                                             golden_q;

  logic                                             plan_done;
  logic                                             plan_prog_err;
  logic                                             plan_budget_err;
  logic         [  NUM_TYPES-1:0][     CYCLE_W-1:0] type_cycles;
  logic         [  NUM_TYPES-1:0]                   type_part;
  logic         [  NUM_TYPES-1:0]                   type_paired;
  logic         [  NUM_TYPES-1:0][      TYPE_W-1:0] rank_type;

  logic                                             go;
  logic                                             hold;
  logic                                             launch_block;
  logic                                             finished;
  logic                                             quiet;
  logic         [   NUM_MEMS-1:0]                   retest;
  logic         [ NUM_GROUPS-1:0]                   launch_pulse;
  logic         [      CTX_W-1:0]                   launch_ctx;
  logic         [NUM_COLLARS-1:0]                   launch_collars;
  logic         [  SESSION_W-1:0]                   launch_session;
  logic         [  SESSION_W-1:0]                   sessions;

  logic         [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_busy;
  logic         [ NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] ctx_done;
  logic         [ NUM_GROUPS-1:0]                   group_held;
  logic         [ NUM_GROUPS-1:0]                   group_any_fail;
  logic         [ NUM_GROUPS-1:0][ NUM_COLLARS-1:0] group_retest;

  // SRAMs that cannot run transparently
  function automatic logic [NUM_MEMS-1:0] opaque_srams();
    logic [NUM_MEMS-1:0] opaque;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        opaque[g*NUM_COLLARS+c] = !is_rom(mem_type(g, c)) && !is_transparent(mem_type(g, c));
      end
    end
    return opaque;
  endfunction

  localparam logic [NUM_MEMS-1:0] OPAQUE_SRAMS = opaque_srams();

  // Group ports
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_port
    assign launch[g].test_start = test_start;
    assign launch[g].launch = launch_pulse[g];
    assign launch[g].launch_ctx = launch_ctx;
    assign launch[g].launch_collars = launch_collars;
    assign launch[g].launch_session = launch_session;
    assign launch[g].hold = hold;
    assign launch[g].abort = (state == SCHED_ABORT);
    assign launch[g].repair_mode = ctrl.repair_mode;
    assign launch[g].max_passes = ctrl.max_passes;
    assign launch[g].golden = golden_q;
    assign launch[g].transparent = ctrl.transparent;
    assign launch[g].infield = ctrl.infield;
    assign launch[g].grant_timeout = ctrl.grant_timeout;
    assign ctx_busy[g] = launch[g].ctx_busy;
    assign ctx_done[g] = launch[g].ctx_done;
    assign group_held[g] = launch[g].held;
    assign group_any_fail[g] = launch[g].any_fail;
    assign group_retest[g] = launch[g].retest;
    assign group_grant_events[g] = launch[g].grant_events;
  end

  assign start_accept = ctrl.start && (state == SCHED_IDLE);
  assign hold = pausing || (state == SCHED_ABORT);

  // A PAUSE or ABORT seen this cycle already stops the launch that would go out with it.
  // Outside a test nothing launches, so memories left pending by an ABORT stay put.
  assign launch_block = !busy || hold || ctrl.pause || ctrl.abort;

  // Enabled memories of the types that take part
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
        run_enable[g*NUM_COLLARS+c] = enable_q[g*NUM_COLLARS+c] && part_q[mem_type(g, c)];
      end
    end
  end

  // Memories back from a soft repair, in memory-number order
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      retest[g*NUM_COLLARS+:NUM_COLLARS] = group_retest[g];
    end
  end

  // Program check and cycle pass
  cmb_sched_plan u_plan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_accept),
      .transparent(ctrl.transparent),
      .budget     (ctrl.budget),
      .mem_enable (ctrl.mem_enable),
      .prog       (prog),
      .plan_done  (plan_done),
      .prog_err   (plan_prog_err),
      .budget_err (plan_budget_err),
      .type_cycles(type_cycles),
      .type_part  (type_part),
      .type_paired(type_paired),
      .rank_type  (rank_type)
  );

  // Batches and power
  cmb_sched_launch u_launch (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (start_accept),
      .go            (go),
      .hold          (launch_block),
      .mem_enable    (run_enable),
      .retest        (retest),
      .budget        (budget_q),
      .type_cycles   (type_cycles),
      .type_paired   (paired_q),
      .rank_type     (rank_type),
      .now           (cycles),
      .ctx_busy      (ctx_busy),
      .ctx_done      (ctx_done),
      .launch        (launch_pulse),
      .launch_ctx    (launch_ctx),
      .launch_collars(launch_collars),
      .launch_session(launch_session),
      .sessions      (sessions),
      .finished      (finished),
      .quiet         (quiet)
  );

  // Test sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SCHED_IDLE;
      abort_req <= 1'b0;
      pausing <= 1'b0;
      busy <= 1'b0;
      done <= 1'b0;
      done_pulse <= 1'b0;
      aborted <= 1'b0;
      prog_err <= 1'b0;
      budget_err <= 1'b0;
      mode_bad <= 1'b0;
      mode_err <= 1'b0;
      test_start <= 1'b0;
      go <= 1'b0;
      fail_armed <= 1'b0;
      enable_q <= '0;
      budget_q <= '0;
      part_q <= '0;
      paired_q <= '0;
      golden_q <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      prog_err <= 1'b0;
      budget_err <= 1'b0;
      mode_err <= 1'b0;
      test_start <= 1'b0;
      go <= 1'b0;

      if (busy && ctrl.pause && (state != SCHED_ABORT)) begin
        pausing <= 1'b1;
      end else if (ctrl.resume) begin
        pausing <= 1'b0;
      end

      case (state)
        SCHED_IDLE: begin
          if (ctrl.start) begin
            state <= SCHED_PLAN;
            busy <= 1'b1;
            done <= 1'b0;
            aborted <= 1'b0;
            abort_req <= 1'b0;
            pausing <= 1'b0;
            test_start <= 1'b1;
            fail_armed <= 1'b0;
            enable_q <= ctrl.mem_enable;
            budget_q <= ctrl.budget;
            golden_q <= (ctrl.prog_sel == PROG_ROM_SIG);
            mode_bad <= (ctrl.repair_mode && (ctrl.transparent || ctrl.infield)) ||
                ((ctrl.prog_sel inside {PROG_TRANS_CM, PROG_TRANS_LR, PROG_TRANS_UCF}) &&
                 !ctrl.transparent) ||
                (ctrl.transparent && ((ctrl.mem_enable & OPAQUE_SRAMS) != '0));
          end
        end

        // An ABORT here waits for the check to finish, so the store read port is left idle.
        // At the check's end and the run's end an ABORT accepted that same cycle is taken from
        // abort_early, because BUSY still read 1 when the register block accepted it.
        SCHED_PLAN: begin
          abort_req <= abort_req || ctrl.abort;
          if (plan_done) begin
            part_q   <= type_part;
            paired_q <= type_paired;
            if (abort_req || ctrl.abort || ctrl.abort_early) begin
              state   <= SCHED_ABORT;
              pausing <= 1'b0;
            end else if (plan_prog_err || plan_budget_err || mode_bad) begin
              state <= SCHED_IDLE;
              busy <= 1'b0;
              prog_err <= plan_prog_err;
              budget_err <= plan_budget_err;
              mode_err <= mode_bad;
            end else begin
              state <= SCHED_RUN;
              go <= 1'b1;
              fail_armed <= 1'b1;
            end
          end
        end

        SCHED_RUN: begin
          if (ctrl.abort || (finished && ctrl.abort_early)) begin
            state   <= SCHED_ABORT;
            pausing <= 1'b0;
          end else if (finished) begin
            state <= SCHED_IDLE;
            busy <= 1'b0;
            done <= 1'b1;
            done_pulse <= 1'b1;
            pausing <= 1'b0;
          end
        end

        SCHED_ABORT: begin
          if (quiet && (ctx_busy == '0)) begin
            state <= SCHED_IDLE;
            busy <= 1'b0;
            done <= 1'b1;
            done_pulse <= 1'b1;
            aborted <= 1'b1;
            pausing <= 1'b0;
          end
        end

        default: state <= SCHED_IDLE;
      endcase
    end
  end

  // Busy cycles of the last START
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (start_accept) begin
      cycles <= '0;
    end else if (busy && (cycles != '1)) begin
      cycles <= cycles + CYCLE_W'(1);
    end
  end

  // Paused once every group is held; group fails count from the first launch on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused <= 1'b0;
      group_fail <= '0;
    end else begin
      paused <= pausing && busy && (group_held == '1) && !start_accept;
      if (start_accept) begin
        group_fail <= '0;
      end else if (fail_armed) begin
        group_fail <= group_any_fail;
      end
    end
  end

  // Grant events of the groups in one cycle
  always_comb begin
    grant_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grant_sum = grant_sum + (MEM_W + 1)'(group_grant_events[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_events <= '0;
    end else begin
      grant_events <= grant_sum;
    end
  end

  // Status
  assign ctrl.busy = busy;
  assign ctrl.paused = paused;
  assign ctrl.done = done;
  assign ctrl.aborted = aborted;
  assign ctrl.done_pulse = done_pulse;
  assign ctrl.prog_err = prog_err;
  assign ctrl.budget_err = budget_err;
  assign ctrl.mode_err = mode_err;
  assign ctrl.grant_events = grant_events;
  assign ctrl.any_fail = (group_fail != '0);
  assign ctrl.group_fail = group_fail;
  assign ctrl.cycles = cycles;
  assign ctrl.sessions = sessions;

endmodule
