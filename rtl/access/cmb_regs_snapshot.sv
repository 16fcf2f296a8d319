// Snapshots of the diagnosis log's head record, one per register master. A
// LOG_DATA0 read copies the head into the reading master's snapshot, which is
// live if the log held a record. LOG_DATA1 and LOG_DATA2 read the snapshot, so
// a pop by the other master between the reads cannot tear a record. A pop is
// let through only with a live snapshot, and every accepted pop or START ends
// both, so a live snapshot always holds the current head. Word 0 is read from
// the log itself and is not kept.
module cmb_regs_snapshot #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clearing,
    input  logic             take,
    input  logic             pop,
    input  logic             master,
    input  logic             head_valid,
    input  logic [WIDTH-1:0] head,
    output logic [WIDTH-1:0] record,
    output logic             live
);

  localparam int unsigned NUM_MASTERS = 2;

  logic [NUM_MASTERS-1:0][WIDTH-1:0] snapshot;
  logic [NUM_MASTERS-1:0]            live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot <= '0;
    end else if (take) begin
      snapshot[master] <= head_valid ? head : '0;
    end
  end

  // An ending pop or START wins over a take in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (pop || clearing) begin
      live_q <= '0;
    end else if (take) begin
      live_q[master] <= head_valid;
    end
  end

  assign record = snapshot[master];
  assign live   = live_q[master];

endmodule
