// Period timer. A PERIOD write sets the period in units of 65,536 cycles and
// restarts the count, so the timer expires every PERIOD units after the cycle
// of the write, and a period of 0 stops it. An expiry starts a run when the
// register block reports itself idle in that cycle, and counts as an overrun
// otherwise.
module cmb_period_timer
  import cmb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write,
    input  logic [     PERIOD_W-1:0] wdata,
    input  logic                     idle,
    output logic                     start,
    output logic [     PERIOD_W-1:0] period,
    output logic [TIMER_COUNT_W-1:0] runs,
    output logic [TIMER_COUNT_W-1:0] overruns
);

  logic [PERIOD_UNIT_W-1:0] cycle_count;
  logic [     PERIOD_W-1:0] unit_count;
  logic [     PERIOD_W-1:0] last_unit;
  logic                     expiry;

  // Cycles and units since the write. The expiry flag is set one cycle ahead,
  // so the compares end at a register and the decision below starts from one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period      <= '0;
      last_unit   <= '0;
      cycle_count <= '0;
      unit_count  <= '0;
      expiry      <= 1'b0;
    end else if (write) begin
      period      <= wdata;
      last_unit   <= wdata - PERIOD_W'(1);
      cycle_count <= PERIOD_UNIT_W'(1);
      unit_count  <= '0;
      expiry      <= 1'b0;
    end else if (period != '0) begin
      cycle_count <= cycle_count + PERIOD_UNIT_W'(1);
      expiry      <= 1'b0;
      if (cycle_count == '1) begin
        if (unit_count == last_unit) begin
          unit_count <= '0;
          expiry     <= 1'b1;
        end else begin
          unit_count <= unit_count + PERIOD_W'(1);
        end
      end
    end
  end

  assign start = expiry && idle;

  // Runs and overruns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runs     <= '0;
      overruns <= '0;
    end else if (expiry) begin
      if (idle && runs != '1) begin
        runs <= runs + TIMER_COUNT_W'(1);
      end
      if (!idle && overruns != '1) begin
        overruns <= overruns + TIMER_COUNT_W'(1);
      end
    end
  end

endmodule
