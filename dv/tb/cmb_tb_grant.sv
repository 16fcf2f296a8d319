// Functional side of one memory's request and grant handshake
package cmb_tb_grant_pkg;

  // prompt:  grant DELAY cycles after the request rises, release one cycle after it falls
  // late:    grant and release after random delays of 1 to PARAM cycles, seeded
  // never:   the grant stays low
  // dropped: grant as prompt, then lower it PARAM cycles later while the request is high
  // stale:   grant high from the arm on, lowered PARAM cycles later, then prompt
  typedef enum int {
    GRANT_PROMPT  = 0,
    GRANT_LATE    = 1,
    GRANT_NEVER   = 2,
    GRANT_DROPPED = 3,
    GRANT_STALE   = 4
  } grant_behaviour_e;

  // Whether the behaviour breaks the four-phase rules on the functional side
  function automatic bit grant_violates(input grant_behaviour_e behaviour);
    return behaviour == GRANT_DROPPED || behaviour == GRANT_STALE;
  endfunction

endpackage

module cmb_tb_grant
  import cmb_tb_grant_pkg::*;
#(
  parameter int unsigned MEM = 0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             req,
  output logic             grant,
  input  grant_behaviour_e behaviour,
  input  int               delay,
  input  int               param,
  input  int               seed,
  // A change of epoch restarts the behaviour (a stale grant goes high again)
  input  int               epoch
);
  timeunit 1ns;
  timeprecision 1ps;

  int  seen_epoch = -1;
  int  count = 0;
  int  wait_cycles = 0;
  bit  req_seen = 1'b0;
  bit  dropped = 1'b0;
  bit  stale = 1'b0;

  initial grant = 1'b0;

  function automatic int late_delay();
    return 1 + int'($urandom_range((param < 1) ? 0 : param - 1));
  endfunction

  always @(posedge clk) begin
    bit rose;
    bit fell;

    if (epoch != seen_epoch) begin
      seen_epoch = epoch;
      void'($urandom(seed * 65537 + int'(MEM) * 257 + epoch));
      stale    = behaviour == GRANT_STALE;
      dropped  = 1'b0;
      req_seen = req === 1'b1;
      count    = 0;
      if (stale) grant <= 1'b1;
    end

    rose     = req === 1'b1 && !req_seen;
    fell     = req !== 1'b1 && req_seen;
    req_seen = req === 1'b1;

    if (!rst_n) begin
      grant <= 1'b0;
      stale = 1'b0;
      count = 0;
    end else if (stale) begin
      // Held high before any request, then lowered whatever the request does
      count++;
      if (count >= param) begin
        grant <= 1'b0;
        stale = 1'b0;
        count = 0;
      end
    end else if (rose) begin
      dropped     = 1'b0;
      count       = 0;
      wait_cycles = (behaviour == GRANT_LATE) ? late_delay() : ((delay < 1) ? 1 : delay);
    end else if (fell) begin
      count       = 0;
      wait_cycles = (behaviour == GRANT_LATE) ? late_delay() : 1;
    end

    // Counting towards the next change of the grant
    if (rst_n && !stale && !rose && !fell) begin
      count++;
      if (req_seen && grant !== 1'b1 && !dropped && behaviour != GRANT_NEVER &&
          count >= wait_cycles) begin
        grant <= 1'b1;
        count = 0;
      end else if (req_seen && grant === 1'b1 && behaviour == GRANT_DROPPED && count >= param) begin
        grant <= 1'b0;
        dropped = 1'b1;
      end else if (!req_seen && grant === 1'b1 && count >= wait_cycles) begin
        grant <= 1'b0;
      end
    end
  end

endmodule
