// Grant wait of one context in INFIELD mode. After the start, the first op waits until no collar
// of the batch waits for its grant, or until the deadline, when grant_expire rises and the
// collars that still wait time out. A batch in which no collar took its macro by then ends
// without an op.
module cmb_seq_grant
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       start,
    input logic                       idle,
    input logic                       infield,
    input logic [GRANT_TIMEOUT_W-1:0] grant_timeout,
    input logic                       batch_wait,
    input logic                       batch_test,

    output logic open,
    output logic expire,
    output logic timed_out
);

  // The collars' grant_wait flags reach the context through the collar and sequencer input
  // registers, so they are read only from this many cycles after the start
  localparam int unsigned SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  logic waiting;
  logic [SETTLE_W-1:0] settle;
  logic [GRANT_TIMEOUT_W-1:0] count;
  logic [GRANT_TIMEOUT_W-1:0] first_count;

  // A timeout of 0 counts as 1
  assign first_count = (grant_timeout == '0) ? '0 : grant_timeout - GRANT_TIMEOUT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      settle <= '0;
      count <= '0;
      open <= 1'b0;
      expire <= 1'b0;
      timed_out <= 1'b0;
    end else if (start && idle) begin
      waiting <= infield;
      settle <= SETTLE_W'(SETTLE);
      count <= first_count;
      open <= !infield;
      expire <= infield && (first_count == '0);
      timed_out <= 1'b0;
    end else if (idle) begin
      waiting <= 1'b0;
      open <= 1'b0;
      expire <= 1'b0;
      timed_out <= 1'b0;
    end else begin
      if (settle != '0) begin
        settle <= settle - SETTLE_W'(1);
      end

      // Deadline
      if (count != '0) begin
        count <= count - GRANT_TIMEOUT_W'(1);
        if (infield && (count == GRANT_TIMEOUT_W'(1))) begin
          expire <= 1'b1;
        end
      end

      // A collar takes its macro or times out before it stops waiting
      if (waiting && (settle == '0) && !batch_wait) begin
        waiting <= 1'b0;
        if (expire && !batch_test) begin
          timed_out <= 1'b1;
        end else begin
          open <= 1'b1;
        end
      end
    end
  end

endmodule
