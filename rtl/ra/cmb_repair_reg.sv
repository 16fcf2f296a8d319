// Repair register of one repairable collar, written whole by soft repair or
// merged spare by spare from the repair chain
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

  localparam int unsigned ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned COLS = MEM_TYPES[TYPE].spare_cols;

  repair_t current;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
    end else if (soft_load) begin
      current <= soft_value;
    end else if (chain_update) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (chain_value.rows[r].enable || chain_value.rows[r].retired) begin
          current.rows[r] <= chain_value.rows[r];
        end
      end
      for (int unsigned c = 0; c < COLS; c++) begin
        if (chain_value.cols[c].enable || chain_value.cols[c].retired) begin
          current.cols[c] <= chain_value.cols[c];
        end
      end
    end
  end

  assign value = current;

endmodule
