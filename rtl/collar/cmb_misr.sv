// Signature register of a ROM collar, one whole word compressed per cycle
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
    input  logic [WIDTH-1:0] data,
    output logic [WIDTH-1:0] signature
);

  logic [WIDTH-1:0] feedback;
  logic [WIDTH-1:0] next;

  assign feedback = signature[WIDTH-1] ? POLY : '0;
  assign next     = {signature[WIDTH-2:0], 1'b0} ^ feedback ^ data;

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
