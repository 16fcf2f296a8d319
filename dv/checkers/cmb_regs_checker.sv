// Assertions on the register block's master ports, arbitration and commands
module cmb_regs_checker
  import cmb_pkg::*;
#(
  parameter int unsigned NUM_CMDS = 6
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic [1:0]                 req,
  input logic [1:0]                 write,
  input logic [1:0][REG_ADDR_W-1:0] addr,
  input logic [1:0][REG_DATA_W-1:0] wdata,
  input logic [1:0][3:0]            strb,
  input logic [1:0]                 ack,
  input logic [REG_DATA_W-1:0]      rdata,
  input logic                       err,
  input logic                       access_start,
  input logic [NUM_CMDS-1:0]        command_pulse,
  input logic                       fetch,
  input logic                       fetched,
  input logic                       busy_view,
  input logic [11:0]                mode,
  input logic                       window_clear,
  input result_t                    result
);

  localparam int unsigned PORT_APB = 0;
  localparam int unsigned PORT_JTAG = 1;

  logic outstanding;
  logic fetch_open;

  // One answer per grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      fetch_open <= 1'b0;
    end else begin
      if (access_start) begin
        outstanding <= 1'b1;
      end else if (ack != '0) begin
        outstanding <= 1'b0;
      end
      if (fetch) begin
        fetch_open <= 1'b1;
      end else if (fetched) begin
        fetch_open <= 1'b0;
      end
    end
  end

  grant_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) access_start |-> !outstanding);

  ack_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ack != '0 |-> outstanding);

  one_ack_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(ack[PORT_APB] && ack[PORT_JTAG]));

  no_ack_in_reset :
  assert property (@(posedge clk) !rst_n |-> ack == '0);

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (ack != '0) && err |-> rdata == '0);

  // Handshake on each master port
  for (genvar p = 0; p < 2; p++) begin : g_port
    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      req[p] && !ack[p] |=> req[p] && $stable(write[p]) && $stable(addr[p]) &&
                            $stable(wdata[p]) && $stable(strb[p]));

    ack_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) ack[p] |-> req[p]);

    ack_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) ack[p] |=> !ack[p]);

    request_drops :
    assert property (@(posedge clk) disable iff (!rst_n) ack[p] |=> !req[p]);
  end

  // A JTAG request that waited through an APB access goes next
  jtag_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack[PORT_APB] && req[PORT_JTAG] |=> !ack[PORT_APB] until ack[PORT_JTAG]);

  // Commands
  command_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(command_pulse));

  command_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) command_pulse != '0 |=> command_pulse == '0);

  // Results fetch
  fetch_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> !fetch_open);

  fetched_without_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetched |-> fetch_open);

  window_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) window_clear |=> result == '0);

  // MODE, ECC_LOG included
  mode_held_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy_view |=> $stable(mode));

endmodule

bind cmb_regs cmb_regs_checker u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .req          (req),
  .write        (write),
  .addr         (addr),
  .wdata        (wdata),
  .strb         (strb),
  .ack          (ack),
  .rdata        (access_rdata),
  .err          (access_err),
  .access_start (access_start),
  .command_pulse(command_pulse),
  .fetch        (fetch),
  .fetched      (fetched),
  .busy_view    (busy_view),
  .mode         ({max_passes, ecc_log, infield, transparent, repair_mode, 2'b00, diag_mode}),
  .window_clear (window_clear),
  .result       (result)
);

// Log snapshots: a pop goes to the log only on the popping master's live
// snapshot, every pop or START ends both, and a live snapshot is never of an
// empty log
module cmb_regs_snapshot_checker #(
  parameter int unsigned WIDTH = 64
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  clearing,
  input logic                  take,
  input logic                  pop,
  input logic                  master,
  input logic                  head_valid,
  input logic                  live,
  input logic [1:0]            live_q,
  input logic [1:0][WIDTH-1:0] snapshot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_pop_live :
  assert property (pop |-> live && head_valid)
  else $error("snapshot: pop without a live snapshot of a full head");

  a_pop_ends :
  assert property (pop || clearing |=> live_q == '0)
  else $error("snapshot: a snapshot outlived a pop or START");

  a_take_live :
  assert property (take && !clearing |=> live_q[$past(master)] == $past(head_valid))
  else $error("snapshot: LOG_DATA0 read did not renew the snapshot");

  a_live_not_empty :
  assert property (live_q != '0 && !clearing |-> head_valid)
  else $error("snapshot: live snapshot of an empty log");

  a_snapshot_stable :
  assert property (!take |=> $stable(snapshot))
  else $error("snapshot: changed without a LOG_DATA0 read");

endmodule

bind cmb_regs_snapshot cmb_regs_snapshot_checker #(
  .WIDTH(WIDTH)
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .clearing  (clearing),
  .take      (take),
  .pop       (pop),
  .master    (master),
  .head_valid(head_valid),
  .live      (live),
  .live_q    (live_q),
  .snapshot  (snapshot)
);

// Period timer and grant count: a timed START only in an idle cycle, and
// GRANT_ERRS only growing between STARTs
module cmb_regs_control_checker
  import cmb_pkg::*;
  import cmb_regs_pkg::*;
#(
  parameter int unsigned GRANT_EVENTS_W = 2
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      repair_ready,
  input logic                      access_start,
  input logic [NUM_CMDS-1:0]       command_accept,
  input logic [NUM_CMDS-1:0]       command_take,
  input logic [NUM_CMDS-1:0]       command_pulse,
  input logic                      busy_view,
  input logic                      fuse_busy,
  input logic [NUM_IRQS-1:0]       irq_view,
  input logic [NUM_ERRS-1:0]       error_view,
  input logic                      log_empty,
  input logic                      timer_start,
  input logic [GRANT_EVENTS_W-1:0] grant_events,
  input logic [GRANT_ERRS_W-1:0]   grant_errs
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_timer_start_idle :
  assert property (timer_start |-> repair_ready && !busy_view && !fuse_busy &&
                                   !irq_view[IRQ_DONE] && (error_view == '0) && log_empty &&
                                   !(access_start && (command_accept != '0)))
  else $error("control: timer started a run outside an idle cycle");

  a_timer_start_pulse :
  assert property (timer_start |=> command_pulse[CMD_START])
  else $error("control: timer start gave no START pulse");

  a_start_pulse_source :
  assert property (command_pulse[CMD_START] |-> $past(timer_start) ||
                                                ($past(access_start) &&
                                                 $past(command_accept[CMD_START])))
  else $error("control: START pulse without a START write or an expiry");

  a_grant_errs_cleared :
  assert property (command_take[CMD_START] |=> grant_errs == '0)
  else $error("control: GRANT_ERRS not cleared at START");

  a_grant_errs_grow :
  assert property (!command_take[CMD_START] |=> grant_errs >= $past(grant_errs))
  else $error("control: GRANT_ERRS decreased within a run");

  a_grant_errs_count :
  assert property (!command_take[CMD_START] && (grant_events != '0) && (grant_errs != '1) |=>
                   grant_errs > $past(grant_errs))
  else $error("control: a grant event was not counted");

endmodule

bind cmb_regs_control cmb_regs_control_checker #(
  .GRANT_EVENTS_W($bits(grant_events))
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .repair_ready  (repair_ready),
  .access_start  (access_start),
  .command_accept(command_accept),
  .command_take  (command_take),
  .command_pulse (command_pulse),
  .busy_view     (busy_view),
  .fuse_busy     (fuse_busy),
  .irq_view      (irq_view),
  .error_view    (error_view),
  .log_empty     (log_empty),
  .timer_start   (timer_start),
  .grant_events  (grant_events),
  .grant_errs    (grant_errs)
);

// Period timer: a start only on an expiry, and every expiry counted once as a
// run or an overrun
module cmb_period_timer_checker
  import cmb_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     write,
  input logic                     idle,
  input logic                     start,
  input logic                     expiry,
  input logic [PERIOD_W-1:0]      period,
  input logic [TIMER_COUNT_W-1:0] runs,
  input logic [TIMER_COUNT_W-1:0] overruns
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_start_on_expiry :
  assert property (start |-> expiry && idle)
  else $error("timer: start without an idle expiry");

  a_run_counted :
  assert property (expiry && idle && (runs != '1) |=> runs == $past(runs) + 1'b1)
  else $error("timer: run not counted");

  a_overrun_counted :
  assert property (expiry && !idle && (overruns != '1) |=> overruns == $past(overruns) + 1'b1)
  else $error("timer: overrun not counted");

  a_counts_stable :
  assert property (!expiry |=> $stable(runs) && $stable(overruns))
  else $error("timer: count changed without an expiry");

  a_off_silent :
  assert property ((period == '0) && !write |=> !expiry)
  else $error("timer: expiry with the period at 0");

endmodule

bind cmb_period_timer cmb_period_timer_checker u_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .write   (write),
  .idle    (idle),
  .start   (start),
  .expiry  (expiry),
  .period  (period),
  .runs    (runs),
  .overruns(overruns)
);
