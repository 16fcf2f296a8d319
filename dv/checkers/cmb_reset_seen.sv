// Reset seen low at least once, for checkers of the sequencer
module cmb_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output bit   seen
);

  // The sequencer takes its reset through a register of the group, whose value
  // before the first clock edge is arbitrary in a two-state simulator, so the
  // checks start once that reset has been seen low
  initial seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

endmodule
