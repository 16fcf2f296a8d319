// Carries REGACC accesses from the TAP into the clk domain as a four-phase level
// handshake: the TCK side raises req with the fields held, the system side runs the
// access on the register bus and raises ack with the answer held, then req and ack
// fall in turn. Each side also sees the other's reset state, so a system reset drops
// the open access as not done and never lets it run later. A TAP reset does not touch
// the handshake: the access completes once and the TAP hides its answer.
module cmb_jtag_bridge
  import cmb_pkg::*;
(
    // TCK side
    input logic tck,
    // The TAP handles its own reset and hides the answer of an access it left open,
    // so the bridge keeps its handshake through TRST and has no use for it.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic trst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // System side
    input logic clk,
    input logic rst_n,

    // From the TAP at Update-DR
    input logic                       upd_valid,
    input jtag_cmd_e                  upd_cmd,
    input logic      [REG_ADDR_W-1:0] upd_addr,
    input logic      [REG_DATA_W-1:0] upd_wdata,

    // To the TAP at Capture-DR
    output jtag_status_e                  cap_status,
    output logic         [REG_ADDR_W-1:0] cap_addr,
    output logic         [REG_DATA_W-1:0] cap_rdata,

    cmb_reg_if.master bus
);

  localparam logic [3:0] FULL_STROBE = 4'hF;

  typedef enum logic [1:0] {
    SYS_IDLE   = 2'd0,
    SYS_ACCESS = 2'd1,
    SYS_ANSWER = 2'd2
  } sys_state_e;

  // TCK side state
  logic                        tck_req;
  logic                        tck_write;
  logic       [REG_ADDR_W-1:0] tck_addr;
  logic       [REG_DATA_W-1:0] tck_wdata;
  logic                        result_done;
  logic                        result_err;
  logic       [REG_ADDR_W-1:0] result_addr;
  logic       [REG_DATA_W-1:0] result_rdata;
  logic                        ack_seen;
  logic                        sys_reset_seen;
  logic                        start_access;

  // System side state
  sys_state_e                  sys_state;
  logic                        sys_blocked;
  logic                        sys_ack;
  logic                        sys_err;
  logic       [REG_DATA_W-1:0] sys_rdata;
  logic                        req_seen;

  // Crossings
  cmb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tck_req),
      .q    (req_seen)
  );

  // The TCK side has no reset of its own for these two chains: they flush within
  // two TCK edges, and the request is held low while sys_reset_seen is high.
  cmb_sync #(
      .WIDTH(2)
  ) u_tck_sync (
      .clk  (tck),
      .rst_n(1'b1),
      .d    ({sys_ack, sys_blocked}),
      .q    ({ack_seen, sys_reset_seen})
  );

  // TCK side
  assign start_access = upd_valid && (upd_cmd == JCMD_READ || upd_cmd == JCMD_WRITE);

  // The request alone is the TCK side state; a new one never rises while ack is high
  always_ff @(posedge tck) begin
    if (sys_reset_seen) begin
      tck_req      <= 1'b0;
      result_done  <= 1'b0;
      result_addr  <= '0;
      result_rdata <= '0;
    end else if (!tck_req) begin
      if (start_access && !ack_seen) begin
        tck_req      <= 1'b1;
        result_addr  <= upd_addr;
        result_rdata <= '0;
      end
    end else if (ack_seen) begin
      tck_req     <= 1'b0;
      result_done <= 1'b1;
      result_err  <= sys_err;
      if (!tck_write) begin
        result_rdata <= sys_rdata;
      end
    end
  end

  // Request fields, held from req high until the next access
  always_ff @(posedge tck) begin
    if (!tck_req && start_access && !ack_seen) begin
      tck_write <= (upd_cmd == JCMD_WRITE);
      tck_addr  <= upd_addr;
      tck_wdata <= upd_wdata;
    end
  end

  // Pending comes from the handshake alone, from req high until the system side has
  // taken ack down again. The stored answer has no pending code, so its power-up value
  // never reads pending, and the TAP hides the rest of it until the first access.
  always_comb begin
    if (tck_req || ack_seen) begin
      cap_status = JST_PENDING;
    end else if (!result_done) begin
      cap_status = JST_NONE;
    end else if (result_err) begin
      cap_status = JST_ERR;
    end else begin
      cap_status = JST_OK;
    end
  end

  assign cap_addr  = result_addr;
  assign cap_rdata = result_rdata;

  // System side. After reset it waits to see req low once, so a request left high
  // from before the reset never runs, and sys_blocked tells the TCK side meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sys_state   <= SYS_IDLE;
      sys_blocked <= 1'b1;
      sys_ack     <= 1'b0;
      bus.req     <= 1'b0;
    end else begin
      if (!req_seen) begin
        sys_blocked <= 1'b0;
      end
      unique case (sys_state)
        SYS_IDLE: begin
          if (req_seen && !sys_blocked) begin
            sys_state <= SYS_ACCESS;
            bus.req   <= 1'b1;
          end
        end
        SYS_ACCESS: begin
          if (bus.ack) begin
            sys_state <= SYS_ANSWER;
            bus.req   <= 1'b0;
            sys_ack   <= 1'b1;
          end
        end
        SYS_ANSWER: begin
          if (!req_seen) begin
            sys_state <= SYS_IDLE;
            sys_ack   <= 1'b0;
          end
        end
        default: sys_state <= SYS_IDLE;
      endcase
    end
  end

  // Access fields are stable while req is high, so they are taken without a synchronizer
  always_ff @(posedge clk) begin
    if (sys_state == SYS_IDLE && req_seen && !sys_blocked) begin
      bus.write <= tck_write;
      bus.addr  <= tck_addr;
      bus.wdata <= tck_wdata;
    end
  end

  assign bus.strb = FULL_STROBE;

  // Answer, held while ack is high
  always_ff @(posedge clk) begin
    if (sys_state == SYS_ACCESS && bus.ack) begin
      sys_err   <= bus.err;
      sys_rdata <= bus.rdata;
    end
  end

endmodule
