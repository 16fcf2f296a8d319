// Background generator testbench: every width, column mux and odd mirror at once
module tb_bg_gen;
  import cmb_pkg::*;

  localparam int unsigned NUM_WIDTHS = 7;
  localparam int unsigned NUM_MUXES = 4;
  localparam int unsigned WIDTHS[NUM_WIDTHS] = '{4, 8, 12, 16, 72, 144, 256};
  localparam int unsigned MUXES[NUM_MUXES] = '{1, 2, 4, 8};
  localparam int unsigned UNITS = NUM_WIDTHS * NUM_MUXES * 2;
  localparam int unsigned RANDOM_CYCLES = 4000;

  logic                         clk = 1'b0;
  int unsigned                  seed;
  int unsigned                  cycles = 0;
  bg_set_e                      set;
  logic        [BG_INDEX_W-1:0] index;
  src_e                         src;
  logic        [     ROW_W-1:0] row;
  logic        [     COL_W-1:0] col;
  int unsigned                  errors     [UNITS];
  int unsigned                  checked    [UNITS];

  always #5 clk = !clk;

  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    for (genvar m = 0; m < NUM_MUXES; m++) begin : g_mux
      for (genvar mirror = 0; mirror < 2; mirror++) begin : g_mirror
        tb_bg_gen_unit #(
            .WIDTH     (WIDTHS[w]),
            .MUX       (MUXES[m]),
            .ODD_MIRROR(mirror)
        ) u_unit (
            .clk    (clk),
            .set    (set),
            .index  (index),
            .src    (src),
            .row    (row),
            .col    (col),
            .errors (errors[(w*NUM_MUXES+m)*2+mirror]),
            .checked(checked[(w*NUM_MUXES+m)*2+mirror])
        );
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200_000) begin
      $display("TEST FAILED");
      $error("watchdog: no end after 200000 cycles");
      $finish;
    end
  end

  task automatic apply(input int unsigned set_number, input int unsigned j, input src_e source,
                       input int unsigned r, input int unsigned c);
    set   <= bg_set_e'(set_number);
    index <= BG_INDEX_W'(j);
    src   <= source;
    row   <= ROW_W'(r);
    col   <= COL_W'(c);
    @(posedge clk);
  endtask

  initial begin
    int unsigned total_errors;
    int unsigned total_checked;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set   = BG_SOLID;
    index = '0;
    src   = SRC_D;
    row   = '0;
    col   = '0;
    @(posedge clk);

    // Row and column parities of the index-free sets
    for (int unsigned set_number = 0; set_number < 4; set_number++) begin
      for (int unsigned source = 0; source < 4; source++) begin
        for (int unsigned r = 0; r < 4; r++) begin
          for (int unsigned c = 0; c < 8; c++)
          apply(set_number, $urandom_range(0, 1023), src_e'(source), r, c);
        end
      end
    end

    // Every index up to one past the widest range, for every set and source
    for (int unsigned set_number = 0; set_number < 10; set_number++) begin
      for (int unsigned j = 0; j <= 260; j++) begin
        for (int unsigned source = 0; source < 4; source++) begin
          apply(set_number, j, src_e'(source), $urandom_range(0, 1023), $urandom_range(0, 7));
        end
      end
    end

    // Random, with indices anywhere in the field
    for (int unsigned n = 0; n < RANDOM_CYCLES; n++) begin
      apply($urandom_range(0, 9), ($urandom_range(0, 3) == 0) ? $urandom_range(0, 1023
            ) : $urandom_range(0, 20), src_e'($urandom_range(0, 3)), $urandom_range(0, 1023),
            $urandom_range(0, 7));
    end
    @(posedge clk);

    total_errors  = 0;
    total_checked = 0;
    for (int n = 0; n < UNITS; n++) begin
      total_errors += errors[n];
      total_checked += checked[n];
    end
    $display("%0d configurations, %0d words checked, %0d errors", UNITS, total_checked,
             total_errors);
    if (total_errors == 0 && total_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
