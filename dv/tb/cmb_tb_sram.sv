// Behavioral SRAM macro: storage and faults live in the reference model
module cmb_tb_sram
  import cmb_pkg::*;
  import cmb_model_dpi_pkg::*;
#(
  parameter int unsigned MEM  = 0,
  parameter int unsigned TYPE = 0
) (
  input  logic                                    clk,
  input  logic                                    check_en,
  input  longint                                  cycle,
  input  logic                                    rd_en,
  input  logic [ADDR_W-1:0]                       rd_addr,
  input  logic                                    wr_en,
  input  logic [ADDR_W-1:0]                       wr_addr,
  input  logic [DATA_W-1:0]                       wr_data,
  input  logic [MASK_W-1:0]                       wr_mask,
  output logic [DATA_W-1:0]                       rd_data,
  input  int                                     epoch,
  input  logic [MAX_SPARE_ROWS-1:0]               rep_row_en,
  input  logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0]    rep_row,
  input  logic [MAX_SPARE_COLS-1:0]               rep_col_en,
  input  logic [MAX_SPARE_COLS-1:0][IO_W-1:0]     rep_col_io
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam mem_type_t   KIND    = MEM_TYPES[TYPE];
  localparam int unsigned LATENCY = KIND.latency;
  localparam int unsigned WIDTH   = KIND.width;

  bit                      pipe_valid [LATENCY];
  bit [DATA_W-1:0]         pipe_data [LATENCY];
  int                      errors = 0;
  bit                      unknown_idle = 1'b0;

  initial unknown_idle = $test$plusargs("sram_x");

  // Spare cells, fault-free: a spare row holds one word per column select,
  // and a spare column one bit per column select in every main and spare row
  localparam int unsigned MUX       = KIND.mux;
  localparam int unsigned POSITIONS = KIND.rows + MAX_SPARE_ROWS;
  localparam int unsigned BYTE_BITS = KIND.byte_bits > 0 ? KIND.byte_bits : 1;

  bit [DATA_W-1:0] spare_row_words [MAX_SPARE_ROWS][MUX];
  bit              spare_col_cells [MAX_SPARE_COLS][POSITIONS][MUX];
  int              seen_epoch = -1;

  // Faulty spares set by tests: a stuck IO in one spare row, or one spare
  // column stuck in every row
  int              bad_row_spare = -1;
  int              bad_row_io = 0;
  int              bad_col_spare = -1;
  bit              bad_value = 1'b1;

  function automatic void clear_spares();
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      for (int c = 0; c < int'(MUX); c++) spare_row_words[k][c] = '0;
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      for (int p = 0; p < int'(POSITIONS); p++) begin
        for (int c = 0; c < int'(MUX); c++) spare_col_cells[k][p][c] = 1'b0;
      end
    end
  endfunction

  // Physical row and column select of a logical address, by the type's scramble
  function automatic void coordinates(input int address, output int row, output int column);
    int bits;
    bits   = $clog2(MUX);
    column = address % int'(MUX);
    row    = address / int'(MUX);
    if (KIND.col_reverse != 0) begin
      int reversed;
      reversed = 0;
      for (int b = 0; b < bits; b++) if (column[b]) reversed[bits-1-b] = 1'b1;
      column = reversed;
    end
    if (KIND.row_twist != 0 && row[1]) row[0] = ~row[0];
  endfunction

  // The higher-numbered of two enabled spares naming the same row or IO wins
  function automatic int row_spare(input int row);
    row_spare = -1;
    for (int k = 0; k < int'(KIND.spare_rows); k++) begin
      if (rep_row_en[k] === 1'b1 && int'(rep_row[k]) == row) row_spare = k;
    end
  endfunction

  function automatic int col_spare(input int io);
    col_spare = -1;
    for (int k = 0; k < int'(KIND.spare_cols); k++) begin
      if (rep_col_en[k] === 1'b1 && int'(rep_col_io[k]) == io) col_spare = k;
    end
  endfunction

  // Port rules
  always @(posedge clk) begin
    if (check_en) begin
      if ($isunknown({rd_en, wr_en})) begin
        $error("mem %0d: unknown macro enable (rd_en %b wr_en %b)", MEM, rd_en, wr_en);
        errors++;
      end
      if (!KIND.two_port && rd_en === 1'b1 && wr_en === 1'b1) begin
        $error("mem %0d: single-port macro sees read and write in one cycle", MEM);
        errors++;
      end
      if (rd_en === 1'b1 && ($isunknown(rd_addr) || rd_addr >= KIND.depth)) begin
        $error("mem %0d: read address %0h outside depth %0d", MEM, rd_addr, KIND.depth);
        errors++;
      end
      if (wr_en === 1'b1 && ($isunknown(wr_addr) || wr_addr >= KIND.depth)) begin
        $error("mem %0d: write address %0h outside depth %0d", MEM, wr_addr, KIND.depth);
        errors++;
      end
    end
  end

  // Array access, read before write. The last pipeline stage is the output
  // register, so read data is driven only in the cycle it is due. In other
  // cycles the output is random, or unknown with +sram_x, so that a capture
  // one cycle early or late fails.
  always @(posedge clk) begin
    bit [DATA_W-1:0] data;
    bit [MASK_W-1:0] mask;
    logic [DATA_W-1:0] filler;

    for (int stage = LATENCY - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_data[stage]  = pipe_data[stage-1];
    end
    pipe_valid[0] = 1'b0;

    if (epoch != seen_epoch) begin
      clear_spares();
      seen_epoch = epoch;
    end

    if (rd_en === 1'b1 && !$isunknown(rd_addr) && rd_addr < KIND.depth) begin
      int row;
      int column;
      int spare;
      int position;
      coordinates(int'(rd_addr), row, column);
      spare    = row_spare(row);
      position = spare >= 0 ? int'(KIND.rows) + spare : row;
      if (spare >= 0) data = spare_row_words[spare][column];
      else cmb_mem_read(MEM, int'(rd_addr), data, cycle);
      if (spare >= 0 && spare == bad_row_spare) data[bad_row_io] = bad_value;
      for (int io = 0; io < int'(WIDTH); io++) begin
        int k;
        k = col_spare(io);
        if (k >= 0) data[io] = (k == bad_col_spare) ? bad_value : spare_col_cells[k][position][column];
      end
      for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) data[bit_index] = 1'b0;
      pipe_valid[0] = 1'b1;
      pipe_data[0]  = data;
    end

    if (wr_en === 1'b1 && !$isunknown(wr_addr) && wr_addr < KIND.depth) begin
      int row;
      int column;
      int spare;
      int position;
      mask = (KIND.mask_bytes == 0) ? '1 : wr_mask;
      data = wr_data;
      coordinates(int'(wr_addr), row, column);
      spare    = row_spare(row);
      position = spare >= 0 ? int'(KIND.rows) + spare : row;
      for (int io = 0; io < int'(WIDTH); io++) begin
        int k;
        bit enabled;
        enabled = (KIND.mask_bytes == 0) ? 1'b1 : mask[io / int'(BYTE_BITS)];
        if (!enabled) continue;
        if (spare >= 0) spare_row_words[spare][column][io] = data[io];
        k = col_spare(io);
        if (k >= 0) spare_col_cells[k][position][column] = data[io];
      end
      if (spare < 0) cmb_mem_write(MEM, int'(wr_addr), data, mask, cycle);
    end

    if (unknown_idle) filler = 'x;
    else for (int word = 0; word < DATA_W / 32; word++) filler[word*32 +: 32] = $urandom;
    for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) filler[bit_index] = 1'b0;
    rd_data <= pipe_valid[LATENCY-1] ? pipe_data[LATENCY-1] : filler;
  end

endmodule
