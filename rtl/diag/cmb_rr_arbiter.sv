// Registered round-robin grant over N requesters, used by the fail collectors
// and the central log. The search starts above the last winner and wraps. The
// granted queue sees the grant one cycle late, so a requester granted now stays
// eligible for the next grant only with a second entry (more).
module cmb_rr_arbiter #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,
    input  logic         room,
    input  logic [N-1:0] valid,
    input  logic [N-1:0] more,
    output logic [N-1:0] grant
);

  logic [N-1:0] eligible;
  logic [N-1:0] upper;
  logic [N-1:0] candidates;
  logic [N-1:0] pick;
  logic [N-1:0] above_last;

  // Lowest eligible requester above the last winner, else the lowest of all
  assign eligible   = valid & ~(grant & ~more);
  assign upper      = eligible & above_last;
  assign candidates = (upper != '0) ? upper : eligible;
  assign pick       = candidates & (~candidates + N'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      grant      <= '0;
      above_last <= '0;
    end else begin
      grant <= room ? pick : '0;
      if (room && (pick != '0)) begin
        above_last <= ~(pick | (pick - N'(1)));
      end
    end
  end

endmodule
