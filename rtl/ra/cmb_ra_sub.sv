// One sub-analyzer: allocates spares to uncovered fails in its own order of
// spare kinds, with a row forced when a read has more uncovered failing bits
// than free columns. It dies when a forced row finds no free spare row.
module cmb_ra_sub
  import cmb_pkg::*;
#(
    parameter  int unsigned TYPE       = 0,
    parameter  int unsigned ORDER      = 0,
    localparam int unsigned SPARE_ROWS = MEM_TYPES     [TYPE].spare_rows,
    localparam int unsigned SPARE_COLS = MEM_TYPES     [TYPE].spare_cols,
    localparam int unsigned PICKS      = 2 * SPARE_COLS,
    localparam int unsigned ROW_CNT_W  = 3,
    localparam int unsigned COL_CNT_W  = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 read_valid,
    input  logic [    ROW_W-1:0] read_row,
    input  logic [     IO_W-1:0] read_io      [     PICKS],
    input  logic [    PICKS-1:0] read_io_valid,
    input  logic [ROW_CNT_W-1:0] free_rows,
    input  logic [COL_CNT_W-1:0] free_cols,
    output logic                 alive,
    output logic [ROW_CNT_W-1:0] rows_taken,
    output logic [COL_CNT_W-1:0] cols_taken,
    output logic [    ROW_W-1:0] new_rows     [SPARE_ROWS],
    output logic [     IO_W-1:0] new_cols     [SPARE_COLS]
);

  localparam int unsigned KINDS = SPARE_ROWS + SPARE_COLS;

  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned result;
    result = 1;
    for (int unsigned i = 1; i <= k; i++) result = result * (n - k + i) / i;
    return result;
  endfunction

  // Word of the order: bit p set when the p-th letter is a column. Orders
  // are numbered lexicographically with rows before columns.
  function automatic logic [7:0] order_word(input int unsigned index);
    int unsigned rows_left;
    int unsigned cols_left;
    int unsigned rank;
    int unsigned with_row;
    logic [7:0] word;
    rows_left = SPARE_ROWS;
    cols_left = SPARE_COLS;
    rank = index;
    word = '0;
    for (int unsigned p = 0; p < KINDS; p++) begin
      with_row = (rows_left > 0) ? binomial(rows_left - 1 + cols_left, cols_left) : 0;
      if (rank < with_row) begin
        rows_left--;
      end else begin
        rank -= with_row;
        word[p] = 1'b1;
        cols_left--;
      end
    end
    return word;
  endfunction

  // Bit (r * MAX_SPARE_COLS + c): the (r+1)-th row letter comes before the
  // (c+1)-th column letter
  function automatic logic [MAX_SPARE_ROWS*MAX_SPARE_COLS-1:0] row_first_table(
      input int unsigned index);
    logic [7:0] word;
    int unsigned row_pos[MAX_SPARE_ROWS];
    int unsigned col_pos[MAX_SPARE_COLS];
    int unsigned rows_seen;
    int unsigned cols_seen;
    logic [MAX_SPARE_ROWS*MAX_SPARE_COLS-1:0] table_bits;
    word = order_word(index);
    rows_seen = 0;
    cols_seen = 0;
    for (int unsigned i = 0; i < MAX_SPARE_ROWS; i++) row_pos[i] = 0;
    for (int unsigned i = 0; i < MAX_SPARE_COLS; i++) col_pos[i] = 0;
    for (int unsigned p = 0; p < KINDS; p++) begin
      if (word[p]) begin
        col_pos[cols_seen] = p;
        cols_seen++;
      end else begin
        row_pos[rows_seen] = p;
        rows_seen++;
      end
    end
    table_bits = '0;
    for (int unsigned r = 0; r < SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c < SPARE_COLS; c++) begin
        table_bits[r*MAX_SPARE_COLS+c] = row_pos[r] < col_pos[c];
      end
    end
    return table_bits;
  endfunction

  localparam logic [MAX_SPARE_ROWS*MAX_SPARE_COLS-1:0] ROW_FIRST = row_first_table(ORDER);

  function automatic logic next_is_row(
      input logic [ROW_CNT_W-1:0] rows, input logic [COL_CNT_W-1:0] cols,
      input logic [ROW_CNT_W-1:0] rows_free, input logic [COL_CNT_W-1:0] cols_free);
    logic first;
    first = 1'b0;
    for (int unsigned r = 0; r < SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c < SPARE_COLS; c++) begin
        if (rows == ROW_CNT_W'(r) && cols == COL_CNT_W'(c)) first = ROW_FIRST[r*MAX_SPARE_COLS+c];
      end
    end
    return (rows < rows_free) && (cols >= cols_free || first);
  endfunction

  // State as seen by this read; a clear in the same cycle starts from empty
  logic                 alive_now;
  logic [ROW_CNT_W-1:0] rows_now;
  logic [COL_CNT_W-1:0] cols_now;

  logic                 row_hit;
  logic [    PICKS-1:0] uncovered;
  logic [          2:0] uncovered_count;
  logic [COL_CNT_W-1:0] cols_free_left;
  logic                 must_row;
  logic [     IO_W-1:0] first_io;
  logic [     IO_W-1:0] second_io;
  logic                 first_row;
  logic                 second_row;

  logic                 take_row;
  logic                 take_first_col;
  logic                 take_second_col;
  logic                 die;

  assign alive_now = clear || alive;
  assign rows_now  = clear ? '0 : rows_taken;
  assign cols_now  = clear ? '0 : cols_taken;

  // Coverage by this pass's own spares
  always_comb begin
    row_hit = 1'b0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      if (ROW_CNT_W'(k) < rows_now && new_rows[k] == read_row) row_hit = 1'b1;
    end

    for (int unsigned j = 0; j < PICKS; j++) begin
      uncovered[j] = read_io_valid[j];
      for (int unsigned k = 0; k < SPARE_COLS; k++) begin
        if (COL_CNT_W'(k) < cols_now && new_cols[k] == read_io[j]) uncovered[j] = 1'b0;
      end
    end

    uncovered_count = '0;
    for (int unsigned j = 0; j < PICKS; j++) uncovered_count += 3'(uncovered[j]);
  end

  // First two uncovered IOs, lowest first
  always_comb begin
    first_io  = '0;
    second_io = '0;
    for (int j = PICKS - 1; j >= 0; j--) begin
      if (uncovered[j]) begin
        second_io = first_io;
        first_io  = read_io[j];
      end
    end
  end

  assign cols_free_left = free_cols - cols_now;

  // Reads with more failing bits than the 2C picked always force a row here,
  // because at most C of the picked bits can be covered
  assign must_row = uncovered_count > 3'(cols_free_left);
  assign first_row = next_is_row(rows_now, cols_now, free_rows, free_cols);
  assign second_row = next_is_row(rows_now, cols_now + COL_CNT_W'(1), free_rows, free_cols);

  // Decision for this read
  always_comb begin
    take_row = 1'b0;
    take_first_col = 1'b0;
    take_second_col = 1'b0;
    die = 1'b0;
    if (read_valid && alive_now && !row_hit && uncovered_count != '0) begin
      if (must_row) begin
        if (rows_now < free_rows) take_row = 1'b1;
        else die = 1'b1;
      end else if (first_row) begin
        take_row = 1'b1;
      end else begin
        take_first_col = 1'b1;
        if (uncovered_count >= 3'd2) begin
          if (second_row) take_row = 1'b1;
          else take_second_col = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive <= 1'b1;
      rows_taken <= '0;
      cols_taken <= '0;
    end else if (clear || read_valid) begin
      alive <= alive_now && !die;
      rows_taken <= rows_now + ROW_CNT_W'(take_row);
      cols_taken <= cols_now + COL_CNT_W'(take_first_col) + COL_CNT_W'(take_second_col);
    end
  end

  // Spare addresses count only below the taken counts, so they have no reset
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      if (take_row && rows_now == ROW_CNT_W'(k)) new_rows[k] <= read_row;
    end
    for (int unsigned k = 0; k < SPARE_COLS; k++) begin
      if (take_first_col && cols_now == COL_CNT_W'(k)) new_cols[k] <= first_io;
      if (take_second_col && cols_now + COL_CNT_W'(1) == COL_CNT_W'(k)) new_cols[k] <= second_io;
    end
  end

endmodule
