// Address generator testbench: the configurations named by +config run side by side
module tb_addr_gen;
  import cmb_pkg::*;

  localparam int unsigned CONFIGS = 17;
  localparam string NAMES[CONFIGS] = '{
      "buf",
      "cache",
      "spad",
      "fifo",
      "rf",
      "ta",
      "tb",
      "td",
      "td_scrambled",
      "n6",
      "odd5",
      "odd7",
      "odd9",
      "one",
      "mux8_small",
      "te",
      "ld"
  };
  localparam int unsigned DEPTHS[CONFIGS] = '{
      1536,
      8192,
      4096,
      2048,
      256,
      64,
      40,
      16,
      16,
      6,
      5,
      7,
      9,
      1,
      32,
      48,
      128
  };
  localparam int unsigned MUXES[CONFIGS] = '{4, 8, 4, 4, 1, 4, 2, 2, 2, 2, 1, 1, 1, 1, 8, 4, 2};
  localparam int unsigned TWISTS[CONFIGS] = '{1, 0, 1, 0, 0, 1, 1, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0};
  localparam int unsigned REVERSES[CONFIGS] = '{1, 1, 0, 0, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0, 1, 1, 0};

  logic        clk = 1'b0;
  int unsigned seed;
  int unsigned rounds;
  logic        pair_cross;
  int unsigned max_cycles;
  int unsigned cycles = 0;
  string       config_list;
  logic        enable      [CONFIGS];
  logic        done        [CONFIGS];
  int unsigned errors      [CONFIGS];
  int unsigned checked     [CONFIGS];

  always #5 clk = !clk;

  // A name is enabled when it is one of the comma-separated words of +config
  function automatic logic listed(input string list, input string name);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == name || list == "all") return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    pair_cross = $test$plusargs("pair_cross");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("config=%s", config_list)) config_list = "all";
    for (int n = 0; n < CONFIGS; n++) enable[n] = listed(config_list, NAMES[n]);
  end

  for (genvar n = 0; n < CONFIGS; n++) begin : g_unit
    tb_addr_gen_unit #(
        .NAME       (NAMES[n]),
        .DEPTH      (DEPTHS[n]),
        .MUX        (MUXES[n]),
        .ROW_TWIST  (TWISTS[n]),
        .COL_REVERSE(REVERSES[n])
    ) u_unit (
        .clk       (clk),
        .enable    (enable[n]),
        .seed      (seed + n),
        .rounds    (rounds),
        .pair_cross(pair_cross),
        .done      (done[n]),
        .errors    (errors[n]),
        .checked   (checked[n])
    );
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $error("watchdog: no end after %0d cycles", max_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Summary
  initial begin
    int unsigned total_errors;
    int unsigned enabled_count;
    logic all_done;
    all_done = 1'b0;
    @(posedge clk);
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int n = 0; n < CONFIGS; n++) all_done &= done[n];
    end
    total_errors  = 0;
    enabled_count = 0;
    for (int n = 0; n < CONFIGS; n++) begin
      if (enable[n]) begin
        enabled_count++;
        total_errors += errors[n];
        $display("%s: depth %0d mux %0d twist %0d reverse %0d: %0d ops checked, %0d errors",
                 NAMES[n], DEPTHS[n], MUXES[n], TWISTS[n], REVERSES[n], checked[n], errors[n]);
        if (checked[n] == 0) begin
          $error("%s checked no op", NAMES[n]);
          total_errors++;
        end
      end
    end
    if (enabled_count == 0) begin
      $error("no configuration matches +config=%s", config_list);
      total_errors++;
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
