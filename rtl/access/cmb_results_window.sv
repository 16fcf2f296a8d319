// Results window of the register block. A fetch of memory m sends a one-cycle
// request for its collar on its group's readback bus and keeps the answer,
// whenever it comes, as the window contents. The memory-to-(group, collar) map
// is a constant table built at elaboration, so no divider is needed.
module cmb_results_window
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      fetch,
    input  logic          [MEM_W-1:0] fetch_mem,
    input  logic                      clear,
    output logic                      fetched,
    output result_t                   result,
           cmb_rb_if.regs             readback [NUM_GROUPS]
);

  localparam int unsigned TABLE_SIZE = 1 << MEM_W;

  typedef logic [GROUP_W-1:0] group_table_t[TABLE_SIZE];
  typedef logic [COLLAR_W-1:0] collar_table_t[TABLE_SIZE];

  // Memory number to group and collar
  function automatic group_table_t build_group_table();
    group_table_t table_out;
    for (int unsigned m = 0; m < TABLE_SIZE; m++) begin
      table_out[m] = '0;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
        table_out[g*NUM_COLLARS+c] = GROUP_W'(g);
      end
    end
    return table_out;
  endfunction

  function automatic collar_table_t build_collar_table();
    collar_table_t table_out;
    for (int unsigned m = 0; m < TABLE_SIZE; m++) begin
      table_out[m] = '0;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
        table_out[g*NUM_COLLARS+c] = COLLAR_W'(c);
      end
    end
    return table_out;
  endfunction

  localparam group_table_t MEM_GROUP = build_group_table();
  localparam collar_table_t MEM_COLLAR = build_collar_table();

  logic pending;
  logic [NUM_GROUPS-1:0] target;
  logic [NUM_GROUPS-1:0] request;
  logic [COLLAR_W-1:0] collar;
  logic [NUM_GROUPS-1:0] rsp_valid;
  result_t rsp[NUM_GROUPS];
  logic answer_valid;
  logic [$bits(result_t)-1:0] answer;

  // Readback buses
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_bus
    assign readback[g].req = request[g];
    assign readback[g].collar = collar;
    assign rsp_valid[g] = readback[g].rsp_valid;
    assign rsp[g] = readback[g].rsp;
  end

  // Request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      target  <= '0;
      request <= '0;
      collar  <= '0;
    end else begin
      request <= '0;
      if (fetch) begin
        pending <= 1'b1;
        target <= '0;
        target[MEM_GROUP[fetch_mem]] <= 1'b1;
        request[MEM_GROUP[fetch_mem]] <= 1'b1;
        collar <= MEM_COLLAR[fetch_mem];
      end else if (answer_valid) begin
        pending <= 1'b0;
      end
    end
  end

  // Answer from the target group only
  always_comb begin
    answer_valid = pending && ((rsp_valid & target) != '0);
    answer = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      answer |= target[g] ? $bits(result_t)'(rsp[g]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched <= 1'b0;
      result  <= '0;
    end else begin
      fetched <= answer_valid;
      if (clear) begin
        result <= '0;
      end else if (answer_valid) begin
        result <= result_t'(answer);
      end
    end
  end

endmodule
