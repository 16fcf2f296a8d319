// Restore pass of a transparent ABORT: loaded, split at the stop step, and split inside a loop
// iteration
module cmb_cover_restore (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic running,
    input logic written,
    input logic in_loop
);

  c_restore_pass :
  cover property (@(posedge clk) disable iff (!rst_n) load);
  c_restore_split :
  cover property (@(posedge clk) disable iff (!rst_n) running && $fell(written));
  c_restore_split_loop :
  cover property (@(posedge clk) disable iff (!rst_n) running && $fell(written) && in_loop);

endmodule

bind cmb_seq_restore cmb_cover_restore u_cover (
  .clk    (clk),
  .rst_n  (rst_n),
  .load   (load),
  .running(state == RESTORE_RUN),
  .written(written),
  .in_loop(last_desc.in_loop)
);
