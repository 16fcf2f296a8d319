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

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] eligible;
  logic [N-1:0] upper;
  logic         take_upper;
  logic [N-1:0] below_upper;
  logic [N-1:0] below_eligible;
  logic [N-1:0] pick;
  logic [N-1:0] above_pick;
  logic [N-1:0] above_last;

  // Bits with a set bit somewhere below them, as a log-depth prefix OR, so that
  // 24 requesters do not make a ripple chain of the lowest-bit search. Above the
  // lowest set bit every bit is marked, so the same mask gives the new above_last.
  function automatic logic [N-1:0] set_below(input logic [N-1:0] bits);
    logic [N-1:0] spread;
    spread = bits << 1;
    for (int level = 0; level < LEVELS; level++) begin
      spread = spread | (spread << (1 << level));
    end
    return spread;
  endfunction

  // Lowest eligible requester above the last winner, else the lowest of all.
  // Both searches run side by side and the select comes last.
  assign eligible       = valid & ~(grant & ~more);
  assign upper          = eligible & above_last;
  assign take_upper     = (upper != '0);
  assign below_upper    = set_below(upper);
  assign below_eligible = set_below(eligible);
  assign pick           = take_upper ? (upper & ~below_upper) : (eligible & ~below_eligible);
  assign above_pick     = take_upper ? below_upper : below_eligible;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      grant      <= '0;
      above_last <= '0;
    end else begin
      grant <= room ? pick : '0;
      if (room && (pick != '0)) begin
        above_last <= above_pick;
      end
    end
  end

endmodule
