// Simulation model of the ASAP7 platform macro fakeram7_256x32: one port, output held between reads.
// It also carries the spares of type la (4 rows, 2 columns), which the real macro lacks, and takes
// their repair port from cmb_macro_repair_pkg.
module fakeram7_256x32
  import cmb_pkg::*;
  import cmb_macro_repair_pkg::*;
(
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  output logic [31:0] rd_out
);

  // Row above column select (address bit 0), two words per row
  localparam int unsigned ROWS  = 128;
  localparam int unsigned WIDTH = 32;

  logic [31:0] storage[256];

  // A spare row holds both words of its row. A spare column holds one cell per
  // main row and per spare row (positions ROWS and up) at each column select.
  logic [31:0] spare_row_data[MAX_SPARE_ROWS][2];
  logic        spare_col_data[MAX_SPARE_COLS][ROWS + MAX_SPARE_ROWS][2];

  // Enabled spares; where two name one address the higher-numbered one wins
  function automatic int row_winner(input logic [6:0] row);
    for (int k = MAX_SPARE_ROWS - 1; k >= 0; k--) begin
      if (rep_row_en[k] === 1'b1 && rep_row[k] == ROW_W'(row)) return k;
    end
    return -1;
  endfunction

  function automatic int col_winner(input logic [4:0] io);
    for (int k = MAX_SPARE_COLS - 1; k >= 0; k--) begin
      if (rep_col_en[k] === 1'b1 && rep_col_io[k] == IO_W'(io)) return k;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    logic [ 6:0] row;
    logic        column;
    int          spare_row;
    logic [ 7:0] position;
    int          spare_col;
    logic [31:0] word;

    row       = addr_in[7:1];
    column    = addr_in[0];
    spare_row = row_winner(row);
    position  = spare_row >= 0 ? 8'(ROWS + spare_row) : {1'b0, row};

    if (ce_in && we_in) begin
      for (int io = 0; io < WIDTH; io++) begin
        spare_col = col_winner(5'(io));
        if (spare_col >= 0) spare_col_data[spare_col][position][column] <= wd_in[io];
        else if (spare_row >= 0) spare_row_data[spare_row][column][io] <= wd_in[io];
        else storage[addr_in][io] <= wd_in[io];
      end
    end else if (ce_in) begin
      word = (storage[addr_in] & ~stuck_mask[addr_in]) | (stuck_value[addr_in] & stuck_mask[addr_in]);
      for (int io = 0; io < WIDTH; io++) begin
        spare_col = col_winner(5'(io));
        if (spare_col >= 0) word[io] = spare_col_data[spare_col][position][column];
        else if (spare_row >= 0) word[io] = spare_row_data[spare_row][column][io];
      end
      rd_out <= word;
    end
  end

endmodule
