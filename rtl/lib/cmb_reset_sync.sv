// Reset synchronizer: asynchronous assertion, release through two flops
module cmb_reset_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [1:0] stage;

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst_out_n = stage[1];

endmodule
