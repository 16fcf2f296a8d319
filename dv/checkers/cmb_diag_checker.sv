// Diagnosis log assertions: queue bounds, grant handshakes, hold latency, log full

// Collar fail queue
module cmb_fail_fifo_checker
  import cmb_pkg::*;
#(
    parameter int unsigned DEPTH   = 11,
    parameter int unsigned COUNT_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input diag_mode_e               mode,
    input logic                     push,
    input logic                     push_read,
    input logic                     push_record,
    input logic                     pop,
    input logic       [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_no_overflow :
  assert property (push && !pop && !clear |-> count < COUNT_W'(DEPTH))
  else $error("fail queue: push into a full queue of %0d", DEPTH);

  a_one_source :
  assert property (!(push_read && push_record))
  else $error("fail queue: read record and signature record in one cycle");

  a_no_underflow :
  assert property (pop |-> count != '0)
  else $error("fail queue: pop of an empty queue");

  a_gonogo_silent :
  assert property (!(mode inside {DIAG_FIRST_FAIL, DIAG_FULL_LOG}) |-> !push)
  else $error("fail queue: push outside the logging modes");

endmodule

bind cmb_fail_fifo cmb_fail_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .mode (mode),
    .push (push),
    .push_read(push_read),
    .push_record(push_record),
    .pop  (pop),
    .count(count)
);

// Group fail collector
module cmb_fail_collect_checker
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned OUT_DEPTH   = 4,
    parameter int unsigned OUT_COUNT_W = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic [NUM_COLLARS-1:0] valid,
    input logic [NUM_COLLARS-1:0] more,
    input logic [NUM_COLLARS-1:0] pop_q,
    input logic                   push,
    input logic                   out_pop,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic                   log_ecc_log,
    input logic                   ecc_log
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_one_grant :
  assert property ($onehot0(pop_q))
  else $error("collector: more than one collar popped");

  a_pop_valid :
  assert property ((pop_q & ~valid) == '0)
  else $error("collector: pop of an empty collar queue");

  // A one-entry queue popped now is empty next cycle and must not be popped again
  a_pop_last :
  assert property (!clear && (pop_q & ~more) != '0 |=> (pop_q & $past(pop_q & ~more)) == '0)
  else $error("collector: second pop of a one-entry queue");

  a_out_no_overflow :
  assert property (push && !out_pop && !clear |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("collector: output queue overflow");

  a_ready_valid :
  assert property (out_pop |-> out_count != '0)
  else $error("collector: log took a record from an empty group");

  a_ecc_log_hop :
  assert property (ecc_log == $past(log_ecc_log))
  else $error("collector: ECC_LOG not the log's of the cycle before");

endmodule

bind cmb_fail_collect cmb_fail_collect_checker #(
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .valid    (valid),
    .more     (more),
    .pop_q    (pop_q),
    .push     (push),
    .out_pop  (out_pop),
    .out_count(out_count),
    .log_ecc_log(log.ecc_log),
    .ecc_log(fail[0].ecc_log)
);

// Hold latency from the thresholds and the log to the contexts' op output
module cmb_diag_hold_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic     [ NUM_COLLARS-1:0]           collar_threshold,
    input logic     [ NUM_COLLARS-1:0]           member,
    input logic     [ NUM_COLLARS-1:0][CTX_W-1:0] select,
    input logic                                  log_hold,
    input logic                                  transparent,
    input logic                                  aborting,
    input op_word_t [NUM_CONTEXTS-1:0]           ctx_op
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A threshold holds the context of the batch its collar belongs to
  logic [NUM_CONTEXTS-1:0] own_threshold;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CONTEXTS; k++) begin
      own_threshold[k] = 1'b0;
      for (int unsigned c = 0; c < NUM_COLLARS; c++) begin
        own_threshold[k] |= collar_threshold[c] && member[c] && (select[c] == CTX_W'(k));
      end
    end
  end

  for (genvar k = 0; k < NUM_CONTEXTS; k++) begin : g_ctx
    // From a transparent ABORT on no hold applies, so the context finishes its word and restores
    a_threshold_hold :
    assert property (own_threshold[k] |-> ##2 (!ctx_op[k].valid || (transparent && aborting)))
    else $error("context %0d issued two cycles after a threshold of its own collars", k);

    a_log_hold :
    assert property (log_hold |-> ##2 (!ctx_op[k].valid || (transparent && aborting)))
    else $error("context %0d issued three cycles after the log hold", k);
  end

endmodule

bind cmb_group cmb_diag_hold_checker u_diag_hold_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .collar_threshold(collar_threshold),
    .member          (member),
    .select          (select),
    .log_hold        (log_hold),
    .transparent     (transparent),
    .aborting        (aborting),
    .ctx_op          (ctx_op)
);

// Central log
module cmb_diag_log_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic        [NUM_GROUPS-1:0] valid,
    input logic        [NUM_GROUPS-1:0] ready_q,
    input logic                         push,
    input logic                         pop,
    input logic                         cont,
    input logic                         drained,
    input logic        [   COUNT_W-1:0] count,
    input log_record_t                  head,
    input logic                         full,
    input logic                         host_ecc_log,
    input logic                         ecc_log
);

  localparam int unsigned LOG_DEPTH = 32;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_one_grant :
  assert property ($onehot0(ready_q))
  else $error("log: more than one group granted");

  a_grant_valid :
  assert property ((ready_q & ~valid) == '0)
  else $error("log: grant of a group with no record");

  a_no_overflow :
  assert property (push && !pop && !clear |-> count < COUNT_W'(LOG_DEPTH))
  else $error("log: write into a full log");

  a_full_set :
  assert property (!clear && !full ##1 full |-> $past(count == COUNT_W'(LOG_DEPTH)))
  else $error("log: LOG_FULL set below 32 records");

  a_full_clear :
  assert property (full ##1 !full |-> $past(clear || (cont && drained)))
  else $error("log: LOG_FULL cleared without CONTINUE on a drained log");

  a_full_holds_count :
  assert property (!full && count == COUNT_W'(LOG_DEPTH) && !clear |=> full)
  else $error("log: 32 records without LOG_FULL");

  a_head_stable :
  assert property (count != '0 && !pop && !clear |=> $stable(head))
  else $error("log: head changed without a pop");

  a_ecc_log_hop :
  assert property (ecc_log == $past(host_ecc_log))
  else $error("log: ECC_LOG not the register block's of the cycle before");

  a_head_empty :
  assert property (count == '0 |-> head == '0)
  else $error("log: head not 0 in an empty log");

  // Only an SRAM read can be paired, so a ROM's signature record never is
  a_signature_not_paired :
  assert property (count != '0 && head.entry.elem == SIG_RECORD_ELEM |-> !head.entry.paired)
  else $error("log: signature record of memory %0d marked paired", $sampled(head.mem));

endmodule

bind cmb_diag_log cmb_diag_log_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .valid  (valid),
    .ready_q(ready_q),
    .push   (push),
    .pop    (pop),
    .cont   (host.cont),
    .drained(drained),
    .count  (count),
    .head   (head),
    .full   (full),
    .host_ecc_log(host.ecc_log),
    .ecc_log(group[0].ecc_log)
);

// Round-robin bound: a requester with an entry waits at most N-1 grants of
// the others. The checker works from the handshake alone (valid, more and the
// registered grant), so the grant logic's own view of eligibility is not
// trusted.
module cmb_diag_rr_checker #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic [N-1:0] valid,
    input logic [N-1:0] more,
    input logic [N-1:0] grant
);

  logic [N-1:0]      waiting;
  logic [N-1:0]      waiting_q;
  logic [N-1:0][7:0] passed_over;

  // A grant in this cycle takes the head, so only a second entry still waits
  assign waiting = valid & ~(grant & ~more);

  // The grant seen now was chosen in the cycle before, against waiting_q
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waiting_q   <= '0;
      passed_over <= '0;
    end else begin
      waiting_q <= waiting;
      for (int unsigned i = 0; i < N; i++) begin
        if (!waiting_q[i] || grant[i]) begin
          passed_over[i] <= '0;
        end else if (grant != '0 && passed_over[i] != '1) begin
          passed_over[i] <= passed_over[i] + 8'd1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_round_robin :
    assert property (passed_over[i] < 8'(N))
    else $error("round robin: requester %0d passed over %0d times", i, $sampled(passed_over[i]));
  end

endmodule

bind cmb_fail_collect cmb_diag_rr_checker #(
    .N(NC)
) u_rr_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .valid(valid),
    .more (more),
    .grant(pop_q)
);

bind cmb_diag_log cmb_diag_rr_checker #(
    .N(NG)
) u_rr_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .valid(valid),
    .more (more),
    .grant(ready_q)
);

// Round-robin arbiter: the registered grant is one-hot and goes only to a
// requester that had an entry left when it was chosen
module cmb_rr_arbiter_checker #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         room,
    input logic [N-1:0] valid,
    input logic [N-1:0] more,
    input logic [N-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_grant_one_hot :
  assert property ($onehot0(grant))
  else $error("arbiter: grant not one-hot: %b", $sampled(grant));

  a_grant_requester :
  assert property ((grant & ~valid) == '0)
  else $error("arbiter: grant %b to a requester without an entry (valid %b)", $sampled(grant),
               $sampled(valid));

  a_grant_chosen :
  assert property (!clear ##1 grant != '0 |->
                   $past(room) && (grant & ~$past(valid & ~(grant & ~more))) == '0)
  else $error("arbiter: grant %b without room or to a queue already emptied", $sampled(grant));

endmodule

bind cmb_rr_arbiter cmb_rr_arbiter_checker #(
    .N(N)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .room (room),
    .valid(valid),
    .more (more),
    .grant(grant)
);
