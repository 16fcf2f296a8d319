// Central diagnosis log. Each cycle it grants one group in round-robin order
// and writes that group's record into a 32-entry log, which the host reads at
// the head and pops through the register block. When the log fills, LOG_FULL
// holds every group until the host has drained the log and every queue behind
// it and written CONTINUE.
module cmb_diag_log
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          cmb_diag_if.log host,
          cmb_log_if.log  group[NUM_GROUPS]
);

  localparam int unsigned NG = NUM_GROUPS;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(LOG_DEPTH);

  diag_mode_e                mode;
  logic                      ecc_log;
  logic        [        1:0] start_delay;
  logic                      clear;

  logic        [     NG-1:0] valid;
  logic        [     NG-1:0] more;
  log_record_t [     NG-1:0] record;
  logic        [     NG-1:0] pending;

  logic        [     NG-1:0] ready_q;
  logic                      room;

  log_record_t               record_in;
  logic                      push;
  logic                      pop;
  logic        [  PTR_W-1:0] wr_ptr;
  logic        [  PTR_W-1:0] rd_ptr;
  logic        [  PTR_W-1:0] rd_ptr_next;
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] count_next;
  log_record_t               storage     [LOG_DEPTH];
  log_record_t               head;

  logic                      drained;
  logic                      full;
  logic                      full_event;
  logic                      resume;

  // Group ports
  for (genvar g = 0; g < NG; g++) begin : g_port
    assign valid[g]           = group[g].valid;
    assign more[g]            = group[g].more;
    assign record[g]          = group[g].record;
    assign pending[g]         = group[g].pending;
    assign group[g].ready     = ready_q[g];
    assign group[g].hold      = full;
    assign group[g].diag_mode = mode;
    assign group[g].ecc_log   = ecc_log;
  end

  // START reaches the collars' queues and the collectors two registers after
  // the command pulse (scheduler, then group), so the log clears in that same
  // cycle and no record can move between a cleared and an uncleared part.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= DIAG_GONOGO;
      ecc_log     <= 1'b0;
      start_delay <= '0;
    end else begin
      mode        <= host.diag_mode;
      ecc_log     <= host.ecc_log;
      start_delay <= {start_delay[0], host.start};
    end
  end

  assign clear = start_delay[1];

  // Round-robin grant over the groups. One is granted only while the count
  // plus the grant in flight leaves room.
  assign room  = (count + COUNT_W'(ready_q != '0)) < FULL_COUNT;

  cmb_rr_arbiter #(
      .N(NG)
  ) u_arbiter (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .room (room),
      .valid(valid),
      .more (more),
      .grant(ready_q)
  );

  always_comb begin
    record_in = '0;
    foreach (ready_q[g]) begin
      if (ready_q[g]) begin
        record_in |= record[g];
      end
    end
  end

  // Log
  assign push        = ready_q != '0;
  assign pop         = host.pop && (count != '0);
  assign count_next  = count + COUNT_W'(push) - COUNT_W'(pop);
  assign rd_ptr_next = rd_ptr + PTR_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      head   <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + PTR_W'(1);
      end
      rd_ptr <= rd_ptr_next;
      count  <= count_next;

      // The head register reads 0 in an empty log
      if (count_next == '0) begin
        head <= '0;
      end else if (push && count_next == COUNT_W'(1)) begin
        head <= record_in;
      end else begin
        head <= storage[rd_ptr_next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      storage[wr_ptr] <= record_in;
    end
  end

  // Log full and CONTINUE
  assign drained = (count == '0) && (ready_q == '0) && (pending == '0);
  assign resume  = host.cont && drained;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      full       <= 1'b0;
      full_event <= 1'b0;
    end else begin
      full_event <= !full && (count == FULL_COUNT);
      if (full) begin
        full <= !resume;
      end else begin
        full <= count == FULL_COUNT;
      end
    end
  end

  assign host.head       = head;
  assign host.count      = count;
  assign host.drained    = drained;
  assign host.full       = full;
  assign host.full_event = full_event;

  // From the START pulse to the clear the log still shows what START removes
  assign host.clearing   = host.start || (start_delay != '0);

endmodule
