// Two-master arbiter in front of the register block. It takes one access at a
// time from the APB slave (port 0) or the JTAG bridge (port 1), APB first. A
// master holds its request low for the cycle after its ack, and the arbiter is
// free again in that cycle, so a JTAG request that waited behind an APB access
// is granted before the next APB access without any turn state. The access
// fields are latched at the grant and held until the register block answers.
module cmb_reg_arbiter
  import cmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Masters, index PORT_APB or PORT_JTAG
    input  logic [1:0]                 req,
    input  logic [1:0]                 write,
    input  logic [1:0][REG_ADDR_W-1:0] addr,
    input  logic [1:0][REG_DATA_W-1:0] wdata,
    input  logic [1:0][           3:0] strb,
    output logic [1:0]                 ack,

    // Access towards the register block
    output logic                  access_start,
    output logic                  access_write,
    output logic [REG_ADDR_W-1:0] access_addr,
    output logic [REG_DATA_W-1:0] access_wdata,
    output logic [           3:0] access_strb,
    output logic                  access_master,
    input  logic                  access_done
);

  localparam logic PORT_APB = 1'b0;
  localparam logic PORT_JTAG = 1'b1;

  logic active;
  logic grant;
  logic grant_port;

  // Grant
  always_comb begin
    grant = 1'b0;
    grant_port = PORT_APB;
    if (!active) begin
      if (req[PORT_APB]) begin
        grant = 1'b1;
        grant_port = PORT_APB;
      end else if (req[PORT_JTAG]) begin
        grant = 1'b1;
        grant_port = PORT_JTAG;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      access_start <= 1'b0;
      access_master <= PORT_APB;
    end else begin
      access_start <= grant;
      if (grant) begin
        active <= 1'b1;
        access_master <= grant_port;
      end else if (access_done) begin
        active <= 1'b0;
      end
    end
  end

  // Access fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_write <= 1'b0;
      access_addr  <= '0;
      access_wdata <= '0;
      access_strb  <= '0;
    end else if (grant) begin
      access_write <= write[grant_port];
      access_addr  <= addr[grant_port];
      access_wdata <= wdata[grant_port];
      access_strb  <= strb[grant_port];
    end
  end

  // Answer
  // The ack is also gated by reset, so that no master sees an access complete
  // in the first cycle of a reset, before the flops have cleared.
  assign ack[PORT_APB]  = rst_n && access_done && active && access_master == PORT_APB;
  assign ack[PORT_JTAG] = rst_n && access_done && active && access_master == PORT_JTAG;

endmodule
