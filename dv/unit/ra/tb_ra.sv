// Redundancy analysis unit testbench: one lane per spare configuration
module tb_ra;
  import cmb_pkg::*;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int LANES = 7;
  localparam int unsigned LANE_TYPE [LANES] = '{TYPE_SPAD, TYPE_CACHE, TYPE_BUF, TYPE_FIFO, TYPE_TA, TYPE_TB,
                                                 TYPE_TC};
  localparam string LANE_NAME [LANES] = '{"spad", "cache", "buf", "fifo", "ta", "tb", "tc"};

  logic clk = 1'b0;
  always #1.176 clk = ~clk;

  bit run      [LANES];
  bit finished [LANES];
  int errors   [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tb_ra_lane #(
      .TYPE(LANE_TYPE[lane]),
      .SLOT(lane)
    ) u_lane (
      .clk     (clk),
      .run     (run[lane]),
      .finished(finished[lane]),
      .errors  (errors[lane])
    );
  end

  initial begin
    string types;
    int total = 0;
    int running = 0;

    if (!$value$plusargs("type=%s", types)) types = "all";
    for (int lane = 0; lane < LANES; lane++)
      if (types == "all" || types == LANE_NAME[lane]) begin
        run[lane] = 1'b1;
        running++;
      end
    if (running == 0) begin
      $display("no lane for type %s", types);
      $display("TEST FAILED");
      $finish;
    end
    for (int lane = 0; lane < LANES; lane++) if (run[lane]) wait (finished[lane]);
    for (int lane = 0; lane < LANES; lane++) total += errors[lane];
    $display("%0d errors", total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400_000_000;
    repeat (limit) @(posedge clk);
    $display("watchdog: %0d cycles", limit);
    $display("TEST FAILED");
    $finish;
  end

endmodule
