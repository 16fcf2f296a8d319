// One stage of the fail-word pipeline: takes out the lowest failing IO
module cmb_ra_pick
  import cmb_pkg::*;
#(
    parameter int unsigned WIDTH = 16
) (
    input  logic [WIDTH-1:0] bits_in,
    output logic             found,
    output logic [ IO_W-1:0] io,
    output logic [WIDTH-1:0] bits_out
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK_W;
  localparam int unsigned LOCAL_W = 4;

  logic [PADDED_W-1:0] padded;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] cleared;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHUNKS-1:0] chunk_any;
  logic [LOCAL_W-1:0] chunk_low[CHUNKS];
  logic [IO_W-1:0] chunk_index;
  logic [LOCAL_W-1:0] low_in_chunk;

  assign padded = PADDED_W'(bits_in);

  // Lowest bit within each 16-bit chunk, and the chunk with that bit cleared
  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_any[c] = |padded[c*CHUNK_W+:CHUNK_W];
      chunk_low[c] = '0;
      for (int b = CHUNK_W - 1; b >= 0; b--) begin
        if (padded[c*CHUNK_W+b]) chunk_low[c] = LOCAL_W'(b);
      end
    end
  end

  // Lowest chunk that has a failing bit
  always_comb begin
    chunk_index = '0;
    for (int c = CHUNKS - 1; c >= 0; c--) begin
      if (chunk_any[c]) chunk_index = IO_W'(c);
    end
  end

  always_comb begin
    cleared = padded;
    low_in_chunk = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_index == IO_W'(c)) begin
        low_in_chunk = chunk_low[c];
        // a decoder of the lowest bit, not a subtract, to keep carries out of the stage
        cleared[c*CHUNK_W+:CHUNK_W] = padded[c*CHUNK_W+:CHUNK_W] & ~(CHUNK_W'(1) << chunk_low[c]);
      end
    end
  end

  assign found = |chunk_any;

  assign io = (chunk_index << LOCAL_W) | IO_W'(low_in_chunk);
  assign bits_out = cleared[WIDTH-1:0];

endmodule
