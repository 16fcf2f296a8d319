// Bound assertions inside one sequencer context
module cmb_seq_context_checker (
    input logic clk,
    input logic rst_n,

    input logic busy,
    input logic held,
    input logic head_delay
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A retention delay keeps counting under hold, so the context is not held yet
  a_delay_not_held :
  assert property (busy && head_delay |-> !held)
  else $error("context reports held while a retention delay counts");

endmodule

bind cmb_seq_context cmb_seq_context_checker u_context_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (busy),
    .held      (held),
    .head_delay(head_delay)
);
