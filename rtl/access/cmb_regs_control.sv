// Command and status logic of the register block. Accepted commands leave as
// one-cycle pulses, and an expiry of the period timer joins the START path
// here, so a timed run is started and checked as a host START is. ERROR and
// IRQ_STATUS collect the events of the scheduler, the fuse controller and the
// refused commands, and GRANT_ERRS counts the grant events of the run.
module cmb_regs_control
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_regs_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     repair_ready,
    input  logic                     access_start,
    input  logic [     NUM_CMDS-1:0] command_accept,
    input  logic [     NUM_ERRS-1:0] error_event,
    input  logic                     error_clear,
    input  logic                     irq_clear,
    input  logic [     NUM_ERRS-1:0] clear_bits,
    input  logic [     NUM_IRQS-1:0] irq_enable,
    input  logic                     period_write,
    input  logic [     PERIOD_W-1:0] period_wdata,
    input  logic                     log_empty,
    input  logic                     log_full_event,
    input  logic                     sched_busy,
    input  logic                     done_pulse,
    input  logic                     prog_err,
    input  logic                     budget_err,
    input  logic                     mode_err,
    input  logic [          MEM_W:0] grant_events,
    input  logic                     fuse_busy,
    input  logic                     burn_err,
    input  logic                     image_err,
    output logic [     NUM_CMDS-1:0] command_pulse,
    output logic                     busy_view,
    output logic [     NUM_ERRS-1:0] error_view,
    output logic [     NUM_IRQS-1:0] irq_view,
    output logic                     irq,
    output logic [ GRANT_ERRS_W-1:0] grant_errs,
    output logic                     grant_clean,
    output logic [     PERIOD_W-1:0] period,
    output logic [TIMER_COUNT_W-1:0] timer_runs,
    output logic [TIMER_COUNT_W-1:0] timer_overruns
);

  localparam int unsigned GRANT_SUM_W = GRANT_ERRS_W + MEM_W + 2;
  localparam logic [GRANT_SUM_W-1:0] GRANT_ERRS_MAX = GRANT_SUM_W'({GRANT_ERRS_W{1'b1}});

  logic [NUM_CMDS-1:0] command_take;
  logic start_pending;
  logic timer_idle;
  logic timer_start;
  logic [NUM_ERRS-1:0] error_bits;
  logic [NUM_IRQS-1:0] irq_status;
  logic [NUM_ERRS-1:0] error_set;
  logic [NUM_IRQS-1:0] irq_set;
  logic [GRANT_SUM_W-1:0] grant_sum;

  // Period timer. An expiry in the cycle of any accepted CTRL write starts
  // nothing, not only under START. A BURN there would run beside the test, and
  // a host that writes ABORT or PAUSE at that moment expects no run to follow.
  assign timer_idle = repair_ready && !busy_view && !fuse_busy && !irq_view[IRQ_DONE] &&
      (error_view == '0) && log_empty && !(access_start && command_accept != '0);

  cmb_period_timer u_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .write   (period_write),
      .wdata   (period_wdata),
      .idle    (timer_idle),
      .start   (timer_start),
      .period  (period),
      .runs    (timer_runs),
      .overruns(timer_overruns)
  );

  // Commands
  always_comb begin
    command_take = access_start ? command_accept : '0;
    command_take[CMD_START] = command_take[CMD_START] || timer_start;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_pulse <= '0;
      start_pending <= 1'b0;
    end else begin
      command_pulse <= command_take;
      if (command_take[CMD_START]) begin
        start_pending <= 1'b1;
      end else if (sched_busy || prog_err || budget_err || mode_err || done_pulse) begin
        start_pending <= 1'b0;
      end
    end
  end

  // BUSY covers the gap between an accepted START and the scheduler's own busy
  assign busy_view = sched_busy || start_pending;

  // Grant events of the run
  assign grant_sum = GRANT_SUM_W'(grant_errs) + GRANT_SUM_W'(grant_events);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_errs <= '0;
    end else if (command_take[CMD_START]) begin
      grant_errs <= '0;
    end else if (grant_sum > GRANT_ERRS_MAX) begin
      grant_errs <= '1;
    end else begin
      grant_errs <= GRANT_ERRS_W'(grant_sum);
    end
  end

  assign grant_clean = (grant_errs == '0) && (grant_events == '0);

  // Error and interrupt status
  // A new event wins over a write-one-to-clear in the same cycle, so that no
  // event is lost.
  always_comb begin
    error_set = access_start ? error_event : '0;
    error_set[ERR_PROG] |= prog_err;
    error_set[ERR_BUDGET] |= budget_err;
    error_set[ERR_BURN] |= burn_err;
    error_set[ERR_IMAGE] |= image_err;
    error_set[ERR_MODE] |= mode_err;
    error_set[ERR_GRANT] |= grant_events != '0;
    irq_set = '0;
    irq_set[IRQ_DONE] = done_pulse;
    irq_set[IRQ_LOG_FULL] = log_full_event;
    irq_set[IRQ_ERROR] = error_set != '0;
  end

  // The scheduler clears BUSY in the same cycle as its error or done pulse, so
  // reads include this cycle's events. Otherwise a STATUS read in that cycle
  // would show BUSY low with the ERROR bit not yet set.
  assign error_view = error_bits | error_set;
  assign irq_view   = irq_status | irq_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_bits <= '0;
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      if (error_clear) begin
        error_bits <= (error_bits & ~clear_bits) | error_set;
      end else begin
        error_bits <= error_bits | error_set;
      end

      if (irq_clear) begin
        irq_status <= (irq_status & ~clear_bits[NUM_IRQS-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end

      irq <= (irq_status & irq_enable) != '0;
    end
  end

endmodule
