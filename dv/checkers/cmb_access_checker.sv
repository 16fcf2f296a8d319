// Bound assertions of the access path: TAP, JTAG bridge handshake and APB slave

module cmb_access_tap_checker (
  input logic tck,
  input logic trst_n,
  input logic tdo_en,
  input logic upd_valid,
  input logic in_update_dr,
  input logic in_shift,
  input logic in_reset_state,
  input logic select_regacc,
  input logic select_idcode,
  input logic pending_captured
);

  // Update only at Update-DR of a REGACC scan that did not capture pending
  a_update_state: assert property (@(posedge tck) disable iff (!trst_n)
    upd_valid |-> in_update_dr && select_regacc && !pending_captured);

  // Output enable follows the shift states from the falling edge
  a_tdo_en: assert property (@(posedge tck) disable iff (!trst_n)
    tdo_en == in_shift);

  // Test-Logic-Reset selects IDCODE
  a_reset_idcode: assert property (@(posedge tck) disable iff (!trst_n)
    in_reset_state |=> select_idcode);

endmodule

module cmb_access_bridge_checker (
  input logic        tck,
  input logic        clk,
  input logic        rst_n,
  input logic        start_access,
  input logic        tck_idle,
  input logic        tck_req,
  input logic [44:0] tck_fields,
  input logic        ack_seen,
  input logic        sys_reset_seen,
  input logic        cap_pending,
  input logic        req_seen,
  input logic        sys_ack,
  input logic        sys_idle,
  input logic        sys_blocked,
  input logic [32:0] sys_answer,
  input logic        bus_req,
  input logic        bus_ack,
  input logic [48:0] bus_fields
);

  logic served;

  // Register bus: request and fields held until the ack pulse, dropped after it
  a_bus_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bus_req && !bus_ack |=> bus_req && $stable(bus_fields));

  a_bus_drop: assert property (@(posedge clk) disable iff (!rst_n)
    bus_req && bus_ack |=> !bus_req);

  a_bus_ack_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    bus_ack |-> bus_req);

  // Four-phase handshake, system side
  a_ack_rise: assert property (@(posedge clk) disable iff (!rst_n)
    !sys_ack ##1 sys_ack |-> $past(req_seen));

  a_ack_hold: assert property (@(posedge clk) disable iff (!rst_n)
    sys_ack && req_seen |=> sys_ack);

  a_answer_stable: assert property (@(posedge clk) disable iff (!rst_n)
    sys_ack ##1 sys_ack |-> $stable(sys_answer));

  a_blocked_idle: assert property (@(posedge clk) disable iff (!rst_n)
    sys_blocked && sys_idle |=> !bus_req);

  // Four-phase handshake, TCK side
  a_req_wait: assert property (@(posedge tck) disable iff (sys_reset_seen)
    !tck_req && ack_seen |=> !tck_req);

  a_req_hold: assert property (@(posedge tck) disable iff (sys_reset_seen)
    tck_req && !ack_seen |=> tck_req);

  a_fields_stable: assert property (@(posedge tck)
    tck_req ##1 tck_req |-> $stable(tck_fields));

  // Pending only while the handshake is open, from any power-up state
  a_pending_open: assert property (@(posedge tck)
    cap_pending |-> tck_req || ack_seen);

  // The TAP hands over an access only when the bridge is idle
  a_start_idle: assert property (@(posedge tck) disable iff (sys_reset_seen)
    start_access |-> tck_idle && !ack_seen);

  // One register access per request, none for a request left high over a reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served <= 1'b1;
    end else if (!req_seen) begin
      served <= 1'b0;
    end else if (bus_req) begin
      served <= 1'b1;
    end
  end

  a_once: assert property (@(posedge clk) disable iff (!rst_n)
    !bus_req ##1 bus_req |-> !$past(served));

endmodule

module cmb_access_apb_checker (
  input logic        clk,
  input logic        rst_n,
  input logic        psel,
  input logic        penable,
  input logic        pready,
  input logic [48:0] apb_fields,
  input logic        bus_req,
  input logic        bus_ack,
  input logic [48:0] bus_fields
);

  logic started;

  a_pready_reset: assert property (@(posedge clk)
    !rst_n |-> !pready);

  a_pready_access: assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> psel && penable);

  // Master side rules, which the slave relies on
  a_setup_access: assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable |=> psel && penable && $stable(apb_fields));

  a_access_hold: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(apb_fields));

  // Register bus
  a_bus_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bus_req && !bus_ack |=> bus_req && $stable(bus_fields));

  a_bus_drop: assert property (@(posedge clk) disable iff (!rst_n)
    bus_req && bus_ack |=> !bus_req);

  a_bus_fields: assert property (@(posedge clk) disable iff (!rst_n)
    bus_req |-> bus_fields == apb_fields);

  // One register access per transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (pready) begin
      started <= 1'b0;
    end else if (bus_req) begin
      started <= 1'b1;
    end
  end

  a_once: assert property (@(posedge clk) disable iff (!rst_n)
    !bus_req ##1 bus_req |-> !$past(started));

endmodule

bind cmb_tap cmb_access_tap_checker u_checker (
  .tck             (tck),
  .trst_n          (trst_n),
  .tdo_en          (tdo_en),
  .upd_valid       (upd_valid),
  .in_update_dr    (state == UPDATE_DR),
  .in_shift        (state == SHIFT_IR || state == SHIFT_DR),
  .in_reset_state  (state == TEST_LOGIC_RESET),
  .select_regacc   (select_regacc),
  .select_idcode   (select_idcode),
  .pending_captured(pending_captured)
);

bind cmb_jtag_bridge cmb_access_bridge_checker u_checker (
  .tck           (tck),
  .clk           (clk),
  .rst_n         (rst_n),
  .start_access  (start_access),
  .tck_idle      (!tck_req),
  .tck_req       (tck_req),
  .tck_fields    ({tck_write, tck_addr, tck_wdata}),
  .ack_seen      (ack_seen),
  .sys_reset_seen(sys_reset_seen),
  .cap_pending   (cap_status == JST_PENDING),
  .req_seen      (req_seen),
  .sys_ack       (sys_ack),
  .sys_idle      (sys_state == SYS_IDLE),
  .sys_blocked   (sys_blocked),
  .sys_answer    ({sys_err, sys_rdata}),
  .bus_req       (bus.req),
  .bus_ack       (bus.ack),
  .bus_fields    ({bus.write, bus.addr, bus.wdata, bus.strb})
);

bind cmb_apb_slave cmb_access_apb_checker u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .psel      (psel),
  .penable   (penable),
  .pready    (pready),
  .apb_fields({pwrite, paddr, pwdata, pstrb}),
  .bus_req   (bus.req),
  .bus_ack   (bus.ack),
  .bus_fields({bus.write, bus.addr, bus.wdata, bus.strb})
);
