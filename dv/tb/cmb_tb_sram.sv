// Behavioral SRAM or ROM macro: storage, ROM content and faults live in the reference model
module cmb_tb_sram
  import cmb_pkg::*;
  import cmb_model_dpi_pkg::*;
#(
  parameter int unsigned MEM  = 0,
  parameter int unsigned TYPE = 0
) (
  input  logic                                    clk,
  input  logic                                    check_en,
  // Functional traffic may read and write one address in a cycle, so only test
  // mode is held to the two-port rule. Left open, the rule is not checked.
  input  logic                                    test_mode = 1'b0,
  input  longint                                  cycle,
  input  logic                                    rd_en,
  input  logic [ADDR_W-1:0]                       rd_addr,
  input  logic                                    wr_en,
  input  logic [ADDR_W-1:0]                       wr_addr,
  input  logic [DATA_W-1:0]                       wr_data,
  input  logic [MASK_W-1:0]                       wr_mask,
  output logic [DATA_W-1:0]                       rd_data,
  input  int                                      epoch,
  // Repair port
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
  localparam int unsigned MUX     = KIND.mux;
  localparam int unsigned ROWS    = KIND.rows;
  localparam int unsigned SPARE_R = KIND.spare_rows;
  localparam int unsigned SPARE_C = KIND.spare_cols;
  localparam bit          ROM     = KIND.kind == MEM_ROM;
  localparam bit [DATA_W-1:0] WIDTH_MASK = (WIDTH == DATA_W) ? '1 : ((DATA_W'(1) << WIDTH) - 1);

  // Spare storage. A spare row holds every column select of its row. A spare
  // column holds one cell per main row and one per spare row (positions ROWS
  // and up) at every column select. Bad cells hold their stuck value.
  bit [DATA_W-1:0] spare_row_data  [MAX_SPARE_ROWS][MUX];
  bit [DATA_W-1:0] spare_row_bad   [MAX_SPARE_ROWS][MUX];
  bit [DATA_W-1:0] spare_row_stuck [MAX_SPARE_ROWS][MUX];
  bit              spare_col_data  [MAX_SPARE_COLS][ROWS + MAX_SPARE_ROWS][MUX];
  bit              spare_col_bad   [MAX_SPARE_COLS][ROWS + MAX_SPARE_ROWS][MUX];
  bit              spare_col_stuck [MAX_SPARE_COLS][ROWS + MAX_SPARE_ROWS][MUX];

  function automatic void clear_spares();
    foreach (spare_row_data[k, c]) begin
      spare_row_data[k][c]  = '0;
      spare_row_bad[k][c]   = '0;
      spare_row_stuck[k][c] = '0;
    end
    foreach (spare_col_data[k, p, c]) begin
      spare_col_data[k][p][c]  = 1'b0;
      spare_col_bad[k][p][c]   = 1'b0;
      spare_col_stuck[k][p][c] = 1'b0;
    end
  endfunction

  function automatic void bad_spare_row_cell(int spare, int column, int io, bit value);
    if (spare >= int'(MAX_SPARE_ROWS) || column >= int'(MUX) || io >= int'(DATA_W)) return;
    spare_row_bad[spare][column][io]   = 1'b1;
    spare_row_stuck[spare][column][io] = value;
  endfunction

  // Position: a main row, or ROWS + k for spare row k
  function automatic void bad_spare_col_cell(int spare, int position, int column, bit value);
    if (spare >= int'(MAX_SPARE_COLS) || position >= int'(ROWS + MAX_SPARE_ROWS) || column >= int'(MUX)) return;
    spare_col_bad[spare][position][column]   = 1'b1;
    spare_col_stuck[spare][position][column] = value;
  endfunction

  initial clear_spares();

  // Whole faulty spares set by tests: one IO of a spare row, or a whole spare
  // column, reads bad_value wherever the spare serves
  int seen_epoch = -1;
  int bad_row_spare = -1;
  int bad_row_io = 0;
  int bad_col_spare = -1;
  bit bad_value = 1'b1;

  // Enabled spares; where two name one address the higher-numbered one wins
  function automatic int row_winner(int row);
    for (int k = int'(SPARE_R) - 1; k >= 0; k--)
      if (rep_row_en[k] === 1'b1 && rep_row[k] == ROW_W'(row)) return k;
    return -1;
  endfunction

  function automatic int col_winner(int io);
    for (int k = int'(SPARE_C) - 1; k >= 0; k--)
      if (rep_col_en[k] === 1'b1 && rep_col_io[k] == IO_W'(io)) return k;
    return -1;
  endfunction

  // Bits served by spares replace the main array's bits on a read
  function automatic void spare_read(int addr, inout bit [DATA_W-1:0] data);
    int row, column, spare_row, position;
    if (SPARE_R + SPARE_C == 0) return;
    cmb_model_coord(TYPE, addr, row, column);
    spare_row = row_winner(row);
    position  = (spare_row >= 0) ? int'(ROWS) + spare_row : row;
    for (int io = 0; io < int'(WIDTH); io++) begin
      int spare_col = col_winner(io);
      if (spare_col >= 0)
        data[io] = spare_col_bad[spare_col][position][column] ? spare_col_stuck[spare_col][position][column]
                                                              : spare_col_data[spare_col][position][column];
      else if (spare_row >= 0)
        data[io] = spare_row_bad[spare_row][column][io] ? spare_row_stuck[spare_row][column][io]
                                                        : spare_row_data[spare_row][column][io];
      if (spare_col >= 0 && spare_col == bad_col_spare) data[io] = bad_value;
      else if (spare_col < 0 && spare_row >= 0 && spare_row == bad_row_spare && io == bad_row_io)
        data[io] = bad_value;
    end
  endfunction

  // Bits of a word that live spares serve. The main array cells under them
  // are neither written nor read, so their faults stay silent.
  function automatic bit [DATA_W-1:0] served_bits(int addr);
    int row, column;
    bit [DATA_W-1:0] served;
    served = '0;
    if (SPARE_R + SPARE_C == 0) return served;
    cmb_model_coord(TYPE, addr, row, column);
    if (row_winner(row) >= 0) served = WIDTH_MASK;
    else for (int io = 0; io < int'(WIDTH); io++) if (col_winner(io) >= 0) served[io] = 1'b1;
    return served;
  endfunction

  function automatic void spare_write(int addr, bit [DATA_W-1:0] data, bit [MASK_W-1:0] mask);
    int row, column, spare_row, position;
    if (SPARE_R + SPARE_C == 0) return;
    cmb_model_coord(TYPE, addr, row, column);
    spare_row = row_winner(row);
    position  = (spare_row >= 0) ? int'(ROWS) + spare_row : row;
    for (int io = 0; io < int'(WIDTH); io++) begin
      int spare_col = col_winner(io);
      if (KIND.mask_bytes != 0 && !mask[io / KIND.byte_bits]) continue;
      if (spare_col >= 0) spare_col_data[spare_col][position][column] = data[io];
      else if (spare_row >= 0) spare_row_data[spare_row][column][io] = data[io];
    end
  endfunction

  bit                      pipe_valid [LATENCY];
  bit [DATA_W-1:0]         pipe_data [LATENCY];
  int                      errors = 0;
  bit                      unknown_idle = 1'b0;

  initial unknown_idle = $test$plusargs("sram_x");

  // Start content and snapshot. By default the storage starts cleared, as it
  // always did; content_seed gives every word a random value instead.
  localparam int unsigned DEPTH = KIND.depth;

  bit [DATA_W-1:0] snapshot [DEPTH];

  // Random start content from seed, handed to the model word by word, and taken as the snapshot
  function automatic void content_seed(input int seed);
    if (ROM) return;
    void'($urandom(seed * 7919 + MEM * 104729 + 1));
    for (int addr = 0; addr < int'(DEPTH); addr++) begin
      bit [DATA_W-1:0] word;
      for (int part = 0; part < DATA_W / 32; part++) word[part*32 +: 32] = $urandom();
      word &= WIDTH_MASK;
      void'(cmb_model_set_word(MEM, addr, word));
      snapshot[addr] = word;
    end
  endfunction

  // Snapshot of what a read of each word returns now
  function automatic void snapshot_take();
    if (ROM) return;
    for (int addr = 0; addr < int'(DEPTH); addr++) begin
      bit [DATA_W-1:0] word;
      cmb_mem_read(MEM, addr, word, cycle);
      snapshot[addr] = word & WIDTH_MASK;
    end
  endfunction

  // Every word read against the snapshot, or against the model's final content where
  // against_model is set (a faulty memory). Returns the number of words that differ.
  // A faulty memory's cells are compared without a read, because the model's final
  // content is its cells and a read can pass through a decoder fault or disturb a word.
  function automatic int content_check(input bit against_model, input string what);
    int differ;
    differ = 0;
    if (ROM) return 0;
    for (int addr = 0; addr < int'(DEPTH); addr++) begin
      bit [DATA_W-1:0] word;
      bit [DATA_W-1:0] wanted;
      if (against_model) begin
        cmb_mem_peek(MEM, addr, word);
        void'(cmb_model_get_word(MEM, addr, wanted));
      end else begin
        cmb_mem_read(MEM, addr, word, cycle);
        wanted = snapshot[addr];
      end
      word &= WIDTH_MASK;
      wanted &= WIDTH_MASK;
      if (word != wanted) begin
        differ++;
        if (differ <= 4) begin
          $error("mem %0d: %s: word %0d holds %h, %s %h", MEM, what, addr, word,
                 against_model ? "model" : "snapshot", wanted);
        end
      end
    end
    errors += differ;
    return differ;
  endfunction

  // Port rules
  always @(posedge clk) begin
    if (check_en) begin
      if ($isunknown({rd_en, wr_en})) begin
        $error("mem %0d: unknown macro enable (rd_en %b wr_en %b)", MEM, rd_en, wr_en);
        errors++;
      end
      if (KIND.kind == MEM_1RW && rd_en === 1'b1 && wr_en === 1'b1) begin
        $error("mem %0d: single-port macro sees read and write in one cycle", MEM);
        errors++;
      end
      if (KIND.kind == MEM_1R1W && test_mode === 1'b1 && rd_en === 1'b1 && wr_en === 1'b1 &&
          rd_addr === wr_addr) begin
        $error("mem %0d: two-port macro sees read and write at address %0h in one cycle", MEM, rd_addr);
        errors++;
      end
      if (ROM && wr_en !== 1'b0) begin
        $error("mem %0d: ROM sees write enable %b at address %0h", MEM, wr_en, wr_addr);
        errors++;
      end
      if (rd_en === 1'b1 && ($isunknown(rd_addr) || rd_addr >= KIND.depth)) begin
        $error("mem %0d: read address %0h outside depth %0d", MEM, rd_addr, KIND.depth);
        errors++;
      end
      if (!ROM && wr_en === 1'b1 && ($isunknown(wr_addr) || wr_addr >= KIND.depth)) begin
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
    bit [DATA_W-1:0] served;
    bit [DATA_W-1:0] enables;
    logic [DATA_W-1:0] filler;

    for (int stage = LATENCY - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_data[stage]  = pipe_data[stage-1];
    end
    pipe_valid[0] = 1'b0;

    // A new storage epoch clears the spares' contents; their bad cells stay
    if (epoch != seen_epoch) begin
      foreach (spare_row_data[k, c]) spare_row_data[k][c] = '0;
      foreach (spare_col_data[k, p, c]) spare_col_data[k][p][c] = 1'b0;
      seen_epoch = epoch;
    end

    // Both ports busy: the model applies the inter-port faults of this cycle's pair
    if (KIND.kind == MEM_1R1W && rd_en === 1'b1 && wr_en === 1'b1 && !$isunknown({rd_addr, wr_addr}) &&
        rd_addr < KIND.depth && wr_addr < KIND.depth) begin
      mask = (KIND.mask_bytes == 0) ? '1 : wr_mask;
      cmb_mem_pair(MEM, int'(rd_addr), int'(wr_addr), wr_data, mask, cycle);
    end

    if (rd_en === 1'b1 && !$isunknown(rd_addr) && rd_addr < KIND.depth) begin
      served = served_bits(int'(rd_addr));
      if (served == '0) cmb_mem_read(MEM, int'(rd_addr), data, cycle);
      else if (served == WIDTH_MASK) data = '0;
      else cmb_mem_read_bits(MEM, int'(rd_addr), data, WIDTH_MASK & ~served, cycle);
      spare_read(int'(rd_addr), data);
      for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) data[bit_index] = 1'b0;
      pipe_valid[0] = 1'b1;
      pipe_data[0]  = data;
    end

    // A ROM has no write port
    if (!ROM && wr_en === 1'b1 && !$isunknown(wr_addr) && wr_addr < KIND.depth) begin
      mask = (KIND.mask_bytes == 0) ? '1 : wr_mask;
      data = wr_data;
      served = served_bits(int'(wr_addr));
      if (served == '0) begin
        cmb_mem_write(MEM, int'(wr_addr), data, mask, cycle);
      end else if (served != WIDTH_MASK) begin
        enables = WIDTH_MASK & ~served;
        if (KIND.mask_bytes != 0) begin
          for (int io = 0; io < int'(WIDTH); io++) if (!mask[io / KIND.byte_bits]) enables[io] = 1'b0;
        end
        cmb_mem_write_bits(MEM, int'(wr_addr), data, enables, cycle);
      end
      spare_write(int'(wr_addr), data, mask);
    end

    if (unknown_idle) filler = 'x;
    else for (int word = 0; word < DATA_W / 32; word++) filler[word*32 +: 32] = $urandom;
    for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) filler[bit_index] = 1'b0;
    rd_data <= pipe_valid[LATENCY-1] ? pipe_data[LATENCY-1] : filler;
  end

endmodule
