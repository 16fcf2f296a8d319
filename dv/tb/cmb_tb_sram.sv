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
  // Repair port: taken but not applied, spares are modelled in later work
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

    if (rd_en === 1'b1 && !$isunknown(rd_addr) && rd_addr < KIND.depth) begin
      cmb_mem_read(MEM, int'(rd_addr), data, cycle);
      for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) data[bit_index] = 1'b0;
      pipe_valid[0] = 1'b1;
      pipe_data[0]  = data;
    end

    if (wr_en === 1'b1 && !$isunknown(wr_addr) && wr_addr < KIND.depth) begin
      mask = (KIND.mask_bytes == 0) ? '1 : wr_mask;
      data = wr_data;
      cmb_mem_write(MEM, int'(wr_addr), data, mask, cycle);
    end

    if (unknown_idle) filler = 'x;
    else for (int word = 0; word < DATA_W / 32; word++) filler[word*32 +: 32] = $urandom;
    for (int bit_index = WIDTH; bit_index < DATA_W; bit_index++) filler[bit_index] = 1'b0;
    rd_data <= pipe_valid[LATENCY-1] ? pipe_data[LATENCY-1] : filler;
  end

endmodule
