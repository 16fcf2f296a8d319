// Signature register, one whole word compressed per cycle. The ROM collar and the
// transparent datapath of an SRAM collar both use it.
module cmb_misr #(
    parameter int unsigned             WIDTH = 32,
    parameter logic        [WIDTH-1:0] POLY  = WIDTH'(1),
    parameter logic        [WIDTH-1:0] SEED  = '1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic             clear,
    input  logic             shift,
    input  logic             restart,
    input  logic [WIDTH-1:0] data,
    output logic [WIDTH-1:0] signature
);

  logic [WIDTH-1:0] base;
  logic [WIDTH-1:0] feedback;
  logic [WIDTH-1:0] next;

  // A restart compresses the word into the seed, so a pass needs no load cycle of its own
  assign base     = restart ? SEED : signature;
  assign feedback = base[WIDTH-1] ? POLY : '0;
  assign next     = {base[WIDTH-2:0], 1'b0} ^ feedback ^ data;

  // A launch loads the seed even when START meets it in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      signature <= '0;
    end else if (load) begin
      signature <= SEED;
    end else if (clear) begin
      signature <= '0;
    end else if (shift) begin
      signature <= next;
    end
  end

endmodule
