// APB4 slave in front of the register bus. The access phase starts one register
// access with the fields registered, and the answer comes back a cycle after the
// register block acknowledges it, as pready with prdata and pslverr.
module cmb_apb_slave
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [REG_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [REG_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    // Protection attributes carry no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic                  pslverr,

    cmb_reg_if.master bus
);

  logic ready;

  // Request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus.req <= 1'b0;
      ready   <= 1'b0;
      pslverr <= 1'b0;
    end else begin
      ready <= 1'b0;
      if (bus.req) begin
        if (bus.ack) begin
          bus.req <= 1'b0;
          ready   <= 1'b1;
          pslverr <= bus.err;
        end
      end else if (psel && penable && !ready) begin
        bus.req <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bus.req && psel && penable && !ready) begin
      bus.write <= pwrite;
      bus.addr  <= paddr;
      bus.wdata <= pwdata;
      bus.strb  <= pstrb;
    end
  end

  // Response data
  always_ff @(posedge clk) begin
    if (bus.req && bus.ack) begin
      prdata <= bus.rdata;
    end
  end

  // Gate with the reset so pready drops as the reset asserts, not one edge later
  assign pready = ready && rst_n;

endmodule
