// Simulation model of the ASAP7 platform macro fakeram7_256x32: one port, output held between reads
module fakeram7_256x32 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  output logic [31:0] rd_out
);

  logic [31:0] storage[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end

endmodule
