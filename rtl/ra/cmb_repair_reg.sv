// Repair register of one repairable memory
module cmb_repair_reg
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    soft_load,
    input  repair_t soft_value,
    input  logic    chain_update,
    input  repair_t chain_value,
    output repair_t value
);

  localparam int unsigned SPARE_ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned SPARE_COLS = MEM_TYPES[TYPE].spare_cols;

  repair_t next_value;

  // A chain merge lands on top of a soft load in the same cycle. A spare that
  // arrives both enabled and retired is stored as retired, so the stored
  // enable can drive the macro directly.
  always_comb begin
    next_value = value;
    if (soft_load) next_value = soft_value;

    if (chain_update) begin
      for (int i = 0; i < SPARE_ROWS; i++) begin
        if (chain_value.rows[i].enable || chain_value.rows[i].retired) begin
          next_value.rows[i] = chain_value.rows[i];
        end
      end
      for (int j = 0; j < SPARE_COLS; j++) begin
        if (chain_value.cols[j].enable || chain_value.cols[j].retired) begin
          next_value.cols[j] = chain_value.cols[j];
        end
      end
    end

    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      if (i >= SPARE_ROWS) next_value.rows[i] = '0;
      else if (next_value.rows[i].retired) next_value.rows[i].enable = 1'b0;
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      if (j >= SPARE_COLS) next_value.cols[j] = '0;
      else if (next_value.cols[j].retired) next_value.cols[j].enable = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) value <= '0;
    else value <= next_value;
  end

endmodule
