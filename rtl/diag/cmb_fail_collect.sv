// Fail collector of one group. Each cycle it grants one collar queue in
// round-robin order, takes that queue's head in the next cycle, adds the memory
// number and queues the record towards the central log. Grants are registered,
// so a collar granted twice in a row must show a second entry (more).
module cmb_fail_collect
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               held,
           cmb_fail_if.collect fail    [NUM_COLLARS],
           cmb_log_if.group    log,
    output logic               log_hold
);

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  diag_mode_e                    mode;
  logic                          ecc_log;
  logic        [         NC-1:0] valid;
  logic        [         NC-1:0] more;
  fail_entry_t [         NC-1:0] entry;

  logic        [         NC-1:0] pop_q;
  logic                          room;

  log_record_t                   record_in;
  logic                          push;
  logic                          out_pop;
  logic        [  OUT_PTR_W-1:0] out_wr;
  logic        [  OUT_PTR_W-1:0] out_rd;
  logic        [OUT_COUNT_W-1:0] out_count;
  log_record_t                   out_storage[OUT_DEPTH];
  logic                          pending;

  // Collar ports
  for (genvar c = 0; c < NC; c++) begin : g_port
    assign valid[c]          = fail[c].valid;
    assign more[c]           = fail[c].more;
    assign entry[c]          = fail[c].entry;
    assign fail[c].pop       = pop_q[c];
    assign fail[c].diag_mode = mode;
    assign fail[c].ecc_log   = ecc_log;
  end

  // Registers at the group end of the log's broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode     <= DIAG_GONOGO;
      ecc_log  <= 1'b0;
      log_hold <= '0;
    end else begin
      mode     <= log.diag_mode;
      ecc_log  <= log.ecc_log;
      log_hold <= log.hold;
    end
  end

  // Round-robin grant. One entry is granted only while the output queue has
  // room for it and for the grant already in flight.
  assign room = (out_count + OUT_COUNT_W'(pop_q != '0)) < OUT_COUNT_W'(OUT_DEPTH);

  cmb_rr_arbiter #(
      .N(NC)
  ) u_arbiter (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .room (room),
      .valid(valid),
      .more (more),
      .grant(pop_q)
  );

  // Granted head plus memory number
  always_comb begin
    record_in = '0;
    foreach (pop_q[c]) begin
      if (pop_q[c]) begin
        record_in.mem |= MEM_NUM_W'(GROUP * NC + c);
        record_in.entry |= entry[c];
      end
    end
  end

  // Output queue towards the log
  assign push    = pop_q != '0;
  assign out_pop = log.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_wr    <= '0;
      out_rd    <= '0;
      out_count <= '0;
    end else begin
      if (push) begin
        out_wr <= out_wr + OUT_PTR_W'(1);
      end
      if (out_pop) begin
        out_rd <= out_rd + OUT_PTR_W'(1);
      end
      out_count <= out_count + OUT_COUNT_W'(push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      out_storage[out_wr] <= record_in;
    end
  end

  assign log.valid  = out_count != '0;
  assign log.more   = out_count > OUT_COUNT_W'(1);
  assign log.record = out_storage[out_rd];

  // Pending while a record is anywhere in the group or a fail may still come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= (valid != '0) || push || (out_count != '0) || !held;
    end
  end

  assign log.pending = pending;

endmodule
