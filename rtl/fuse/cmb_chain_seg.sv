// Repair chain segment beside one repairable collar
module cmb_chain_seg
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    shift,
    input  logic    capture,
    input  logic    update,
    input  logic    si,
    output logic    so,
    input  repair_t repair_value,
    output logic    chain_update,
    output repair_t chain_value
);

  localparam int unsigned ROWS = MEM_TYPES[TYPE].spare_rows;
  localparam int unsigned COLS = MEM_TYPES[TYPE].spare_cols;
  localparam int unsigned ROW_ADDR_W = clog2_of(MEM_TYPES[TYPE].rows);
  localparam int unsigned IO_ADDR_W = clog2_of(MEM_TYPES[TYPE].width);
  localparam int unsigned ROW_FIELD_W = 2 + ROW_ADDR_W;
  localparam int unsigned COL_FIELD_W = 2 + IO_ADDR_W;
  localparam int unsigned COL_BASE = ROWS * ROW_FIELD_W;
  localparam int unsigned LENGTH = COL_BASE + COLS * COL_FIELD_W;

  logic [LENGTH-1:0] bits;
  logic [LENGTH-1:0] captured;

  // Field layout: enable at bit 0, retired at bit 1, address above
  always_comb begin
    captured = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      captured[r*ROW_FIELD_W+:ROW_FIELD_W] = {
        repair_value.rows[r].row[ROW_ADDR_W-1:0],
        repair_value.rows[r].retired,
        repair_value.rows[r].enable
      };
    end
    for (int unsigned c = 0; c < COLS; c++) begin
      captured[COL_BASE+c*COL_FIELD_W+:COL_FIELD_W] = {
        repair_value.cols[c].io[IO_ADDR_W-1:0],
        repair_value.cols[c].retired,
        repair_value.cols[c].enable
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits <= '0;
    end else if (capture) begin
      bits <= captured;
    end else if (shift) begin
      bits <= {si, bits[LENGTH-1:1]};
    end
  end

  assign so = bits[0];

  // Update
  always_comb begin
    chain_value = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      chain_value.rows[r].enable = bits[r*ROW_FIELD_W];
      chain_value.rows[r].retired = bits[r*ROW_FIELD_W+1];
      chain_value.rows[r].row[ROW_ADDR_W-1:0] = bits[r*ROW_FIELD_W+2+:ROW_ADDR_W];
    end
    for (int unsigned c = 0; c < COLS; c++) begin
      chain_value.cols[c].enable = bits[COL_BASE+c*COL_FIELD_W];
      chain_value.cols[c].retired = bits[COL_BASE+c*COL_FIELD_W+1];
      chain_value.cols[c].io[IO_ADDR_W-1:0] = bits[COL_BASE+c*COL_FIELD_W+2+:IO_ADDR_W];
    end
  end

  assign chain_update = update;

endmodule
