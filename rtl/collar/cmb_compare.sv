// Read comparator. The first stage registers the fail vector (read data XOR
// expected, B bits only). The second stage reduces it: fail flag, lowest and
// highest failing bit and a failing-bit count that saturates at 15, each a
// balanced tree of at most one 256-bit reduction. The sticky fail flag and the
// column-fail vector accumulate in the same stage.
module cmb_compare
  import cmb_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Captured read
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic [WIDTH-1:0] in_expect,
    input logic [TAG_W-1:0] in_tag,

    // Fail vector, one cycle on
    output logic             vector_valid,
    output logic [WIDTH-1:0] vector,
    output logic [TAG_W-1:0] vector_tag,

    // Read result, two cycles on
    output logic                  result_valid,
    output logic                  result_fail,
    output syndrome_t             result_syndrome,
    output logic      [TAG_W-1:0] result_tag,

    // Accumulated results
    output logic             fail,
    output logic [WIDTH-1:0] col_fail
);

  localparam int unsigned LEVELS = clog2_of(WIDTH);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam logic [SYND_COUNT_W-1:0] COUNT_MAX = '1;

  // Reduction tree, level 0 holds the leaves. Indices are relative to the node.
  // Each level reads the one below it, so the arrays are split for the simulator
  // to see no loop through them.
  logic                    node_any  [LEVELS+1][LEAVES]  /* verilator split_var */;
  logic [        IO_W-1:0] node_low  [LEVELS+1][LEAVES]  /* verilator split_var */;
  logic [        IO_W-1:0] node_high [LEVELS+1][LEAVES]  /* verilator split_var */;
  logic [SYND_COUNT_W-1:0] node_count[LEVELS+1][LEAVES]  /* verilator split_var */;
  logic [  SYND_COUNT_W:0] node_sum  [LEVELS+1][LEAVES]  /* verilator split_var */;

  // Stage 5: fail vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_valid <= 1'b0;
    end else begin
      vector_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      vector     <= in_data ^ in_expect;
      vector_tag <= in_tag;
    end
  end

  // Stage 6: reduction tree
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < WIDTH) begin : g_bit
      assign node_any[0][leaf] = vector[leaf];
    end else begin : g_pad
      assign node_any[0][leaf] = 1'b0;
    end
    assign node_low[0][leaf]   = '0;
    assign node_high[0][leaf]  = '0;
    assign node_count[0][leaf] = SYND_COUNT_W'(node_any[0][leaf]);
    assign node_sum[0][leaf]   = '0;
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam logic [IO_W-1:0] RIGHT = IO_W'(1) << (level - 1);

    for (genvar node = 0; node < LEAVES; node++) begin : g_node
      if (node < (LEAVES >> level)) begin : g_used
        logic left_any;
        logic right_any;

        assign left_any = node_any[level-1][2*node];
        assign right_any = node_any[level-1][2*node+1];

        assign node_any[level][node] = left_any | right_any;
        assign node_low[level][node] = left_any ? node_low[level-1][2*node]
                                                : (node_low[level-1][2*node+1] | RIGHT);
        assign node_high[level][node] = right_any ? (node_high[level-1][2*node+1] | RIGHT)
                                                  : node_high[level-1][2*node];
        assign node_sum[level][node] = {1'b0, node_count[level-1][2*node]}
                                     + {1'b0, node_count[level-1][2*node+1]};
        assign node_count[level][node] = node_sum[level][node][SYND_COUNT_W] ? COUNT_MAX
                                       : node_sum[level][node][SYND_COUNT_W-1:0];
      end else begin : g_unused
        assign node_any[level][node]   = 1'b0;
        assign node_low[level][node]   = '0;
        assign node_high[level][node]  = '0;
        assign node_count[level][node] = '0;
        assign node_sum[level][node]   = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= vector_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_valid) begin
      result_fail              <= node_any[LEVELS][0];
      result_syndrome.low_bit  <= node_low[LEVELS][0];
      result_syndrome.high_bit <= node_high[LEVELS][0];
      result_syndrome.count    <= node_count[LEVELS][0];
      result_tag               <= vector_tag;
    end
  end

  // Accumulated results, cleared at START
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail     <= 1'b0;
      col_fail <= '0;
    end else if (clear) begin
      fail     <= 1'b0;
      col_fail <= '0;
    end else if (vector_valid) begin
      fail     <= fail | node_any[LEVELS][0];
      col_fail <= col_fail | vector;
    end
  end

endmodule
