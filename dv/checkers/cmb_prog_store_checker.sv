// Assertions on the program store's read ports: handshake, fixed latency,
// one grant per cycle and the round-robin bound
module cmb_prog_store_checker
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
#(
  parameter int unsigned READ_LATENCY = 1,
  parameter int unsigned NUM_ROM_PROGS = int'(PROG_SEL_MAX)
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [PROG_SEL_W-1:0]                 prog_sel,
  input logic                                  sched_req,
  input logic [ELEM_IDX_W-1:0]                 sched_index,
  input logic [CTX_W-1:0]                      sched_tag,
  input logic                                  sched_gnt,
  input logic                                  sched_rsp_valid,
  input logic [NUM_GROUPS-1:0]                 group_req,
  input logic [NUM_GROUPS-1:0][ELEM_IDX_W-1:0] group_index,
  input logic [NUM_GROUPS-1:0][CTX_W-1:0]      group_tag,
  input logic [NUM_GROUPS-1:0]                 group_gnt,
  input logic [NUM_GROUPS-1:0]                 group_rsp_valid,
  input logic [CTX_W-1:0]                      rsp_tag,
  input kind_e                                 rsp_kind,
  input logic                                  rsp_signature,
  input pair_e                                 rsp_pair
);

  localparam int unsigned NUM_PORTS = NUM_GROUPS + 1;
  localparam int unsigned COUNT_W = $clog2(NUM_GROUPS + 1);

  logic [NUM_PORTS-1:0] port_req;
  logic [NUM_PORTS-1:0][ELEM_IDX_W-1:0] port_index;
  logic [NUM_PORTS-1:0][CTX_W-1:0] port_tag;
  logic [NUM_PORTS-1:0] port_gnt;
  logic [NUM_PORTS-1:0] port_rsp_valid;
  logic [NUM_GROUPS-1:0][COUNT_W-1:0] passed_over;
  logic sched_gnt_q;
  logic [NUM_PORTS-1:0] sig_at;

  // The scheduler's grant comes in its decision cycle and a group's one cycle later, so the
  // scheduler's is delayed here to line the decisions up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_gnt_q <= 1'b0;
    end else begin
      sched_gnt_q <= sched_gnt;
    end
  end

  // Port NUM_GROUPS is the scheduler
  assign port_req = {sched_req, group_req};
  assign port_index = {sched_index, group_index};
  assign port_tag = {sched_tag, group_tag};
  assign port_gnt = {sched_gnt, group_gnt};
  assign port_rsp_valid = {sched_rsp_valid, group_rsp_valid};

  one_grant_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({sched_gnt_q, group_gnt}));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned LATENCY = (p == NUM_GROUPS) ? READ_LATENCY + 1 : READ_LATENCY;

    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_req[p] && !port_gnt[p] |=> port_req[p] && $stable(port_index[p]) &&
                                      $stable(port_tag[p]));

    grant_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) port_gnt[p] |-> port_req[p]);

    if (p < NUM_GROUPS) begin : g_pulse
      grant_is_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) port_gnt[p] |=> !port_gnt[p]);
    end

    response_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_gnt[p] |-> ##LATENCY port_rsp_valid[p] &&
                                     rsp_tag == $past(port_tag[p], LATENCY));

    response_needs_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rsp_valid[p] |-> $past(port_gnt[p], LATENCY));

    ram_end_guard :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_gnt[p] && prog_sel == PROG_RAM && port_index[p] >= ELEM_IDX_W'(PROG_RAM_ELEMS)
      |-> ##LATENCY rsp_kind == KIND_END);

    // Every march element of the ROM signature program is a signature element, the transparent
    // programs open with two, and no other built-in program holds one
    assign sig_at[p] = (prog_sel == PROG_ROM_SIG) ||
        ((prog_sel inside {PROG_TRANS_CM, PROG_TRANS_LR, PROG_TRANS_UCF}) && (port_index[p] < 2));

    signature_rom_program :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_gnt[p] && prog_sel != PROG_RAM && prog_sel <= PROG_SEL_W'(NUM_ROM_PROGS)
      |-> ##LATENCY rsp_signature == ($past(sig_at[p], LATENCY) && (rsp_kind == KIND_MARCH)));

    // Only the inter-port program holds paired elements
    paired_two_port_program :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_gnt[p] && prog_sel != PROG_RAM && prog_sel <= PROG_SEL_W'(NUM_ROM_PROGS)
      && prog_sel != PROG_TWO_PORT |-> ##LATENCY rsp_pair == PAIR_OFF);

    unknown_program :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_gnt[p] && prog_sel > PROG_SEL_W'(NUM_ROM_PROGS)
      |-> ##LATENCY rsp_kind == KIND_RSVD);
  end

  // Round robin: a waiting group sees at most NUM_GROUPS - 1 other groups granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (!group_req[g] || group_gnt[g]) begin
          passed_over[g] <= '0;
        end else if (group_gnt != '0) begin
          passed_over[g] <= passed_over[g] + COUNT_W'(1);
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_fair
    granted_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      passed_over[g] < COUNT_W'(NUM_GROUPS));
  end

endmodule

bind cmb_prog_store cmb_prog_store_checker u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .prog_sel       (prog_sel),
  .sched_req      (sched_req),
  .sched_index    (sched_index),
  .sched_tag      (sched_tag),
  .sched_gnt      (sched_wins),
  .sched_rsp_valid(sched_rsp_valid),
  .group_req      (group_req),
  .group_index    (group_index),
  .group_tag      (group_tag),
  .group_gnt      (group_gnt),
  .group_rsp_valid(group_rsp_valid),
  .rsp_tag        (rsp_tag),
  .rsp_kind       (rsp_elem.kind),
  .rsp_signature  (rsp_elem.signature),
  .rsp_pair       (rsp_elem.pair)
);
