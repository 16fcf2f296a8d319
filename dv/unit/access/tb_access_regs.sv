// Register-block model: one access at a time, APB first unless JTAG waited through
// an APB access, a random answer delay, and a log of every executed access
module tb_access_regs
  import cmb_pkg::*;
  import tb_access_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  cmb_reg_if.slave apb,
  cmb_reg_if.slave jtag
);

  localparam bit PORT_APB = 1'b0;
  localparam bit PORT_JTAG = 1'b1;

  // Set by the testbench
  int unsigned apb_delay_max = 4;
  int unsigned jtag_delay_max = 4;
  bit          stall_apb = 1'b0;
  bit          stall_jtag = 1'b0;

  access_t apb_log[$];
  access_t jtag_log[$];

  logic [REG_DATA_W-1:0] regs [REG_WORDS];
  bit          busy;
  bit          port;
  bit          jtag_turn;
  int unsigned count;
  access_t     current;

  always @(posedge clk) begin
    apb.ack  <= 1'b0;
    jtag.ack <= 1'b0;
    if (!rst_n) begin
      busy      <= 1'b0;
      jtag_turn <= 1'b0;
      for (int i = 0; i < REG_WORDS; i++) begin
        regs[i] <= '0;
      end
    end else if (!busy) begin
      if (apb.req && !apb.ack && !(jtag_turn && jtag.req && !jtag.ack)) begin
        busy      <= 1'b1;
        port      <= PORT_APB;
        jtag_turn <= jtag.req && !jtag.ack;
        count     <= $urandom_range(apb_delay_max, 0);
        current   <= '{apb.write, apb.addr, apb.wdata, apb.strb, '0, 1'b0};
      end else if (jtag.req && !jtag.ack) begin
        busy      <= 1'b1;
        port      <= PORT_JTAG;
        jtag_turn <= 1'b0;
        count     <= $urandom_range(jtag_delay_max, 0);
        current   <= '{jtag.write, jtag.addr, jtag.wdata, jtag.strb, '0, 1'b0};
      end
    end else if (count != 0) begin
      count <= count - 1;
    end else if (!(port == PORT_JTAG ? stall_jtag : stall_apb)) begin
      access_t done;
      done = current;
      if (port == PORT_JTAG) begin
        if (!jtag.req || jtag.write != done.write || jtag.addr != done.addr ||
            jtag.wdata != done.wdata || jtag.strb != done.strb) begin
          $error("JTAG request changed or dropped before its answer");
        end
      end else if (!apb.req || apb.write != done.write || apb.addr != done.addr ||
                   apb.wdata != done.wdata || apb.strb != done.strb) begin
        $error("APB request changed or dropped before its answer");
      end
      done.err   = refused(done.write, done.addr, done.strb);
      done.rdata = '0;
      if (!done.err) begin
        if (done.write) begin
          regs[word_index(done.addr)] <= done.wdata;
        end else begin
          done.rdata = regs[word_index(done.addr)];
        end
      end
      if (port == PORT_JTAG) begin
        jtag.ack   <= 1'b1;
        jtag.rdata <= done.rdata;
        jtag.err   <= done.err;
        jtag_log.push_back(done);
      end else begin
        apb.ack   <= 1'b1;
        apb.rdata <= done.rdata;
        apb.err   <= done.err;
        apb_log.push_back(done);
      end
      busy <= 1'b0;
    end
  end

endmodule
