// Bit-level JTAG host with the REGACC access protocol
module cmb_tb_jtag
  import cmb_pkg::*;
(
  output logic tck,
  output logic trst_n,
  output logic tms,
  output logic tdi,
  input  logic tdo,
  input  logic tdo_en
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned IR_W     = 4;
  localparam int unsigned REGACC_W = 50;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REGACC = 4'h8;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;

  // Timing knobs, in ns
  real half_period = 10.0;
  real gap_min     = 0.0;
  real gap_max     = 0.0;
  int  poll_limit  = 200;

  int  errors = 0;
  int  scans  = 0;
  bit  busy   = 1'b0;
  bit  access_busy = 1'b0;
  bit  in_reset = 1'b1;

  // Raised on the rising edge that enters Update-DR
  event update_dr;

  // TRST falls just after time 0 so that the asynchronous reset sees an edge
  // whatever start state the simulator gave the design
  initial begin
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    trst_n = 1'b1;
    #1ps trst_n = 1'b0;
  end

  // A module task is inlined by Verilator at every call site and a class task is
  // built once, so the bodies sit in this class and the module tasks only call them.
  class jtag_tasks;

    // One TCK period: TMS and TDI change while TCK is low, TDO is sampled at
    // the rising edge
    static task clock(input logic tms_value, input logic tdi_value, output logic tdo_value);
      tms = tms_value;
      tdi = tdi_value;
      #(half_period);
      tck = 1'b1;
      tdo_value = tdo;
      #(half_period);
      tck = 1'b0;
    endtask

    static task gap();
      real length;
      if (gap_max > 0.0) begin
        length = gap_min + (gap_max - gap_min) * ($urandom_range(1000) / 1000.0);
        #(length);
      end
    endtask

    static task lock();
      while (busy) #(half_period);
      busy = 1'b1;
    endtask

    static task unlock();
      busy = 1'b0;
    endtask

    // Asynchronous reset, TCK stopped
    static task pulse_trst(input real width = 50.0);
      trst_n = 1'b0;
      in_reset = 1'b1;
      #(width);
      if (tdo_en !== 1'b0) begin
        $error("jtag: tdo_en %b in TRST", tdo_en);
        errors++;
      end
      trst_n = 1'b1;
      #(half_period);
    endtask

    // TRST asserted and released with TCK running and TMS high, which leaves
    // the TAP in Test-Logic-Reset
    static task pulse_trst_clocked(input int cycles);
      logic unused;
      lock();
      trst_n = 1'b0;
      in_reset = 1'b1;
      repeat (cycles) clock(1'b1, 1'b0, unused);
      if (tdo_en !== 1'b0) begin
        $error("jtag: tdo_en %b in TRST", tdo_en);
        errors++;
      end
      trst_n = 1'b1;
      repeat (cycles) clock(1'b1, 1'b0, unused);
      unlock();
    endtask

    // Five TMS-high clocks reach Test-Logic-Reset, then Run-Test/Idle
    static task reset_tap();
      logic unused;
      lock();
      repeat (5) clock(1'b1, 1'b0, unused);
      clock(1'b0, 1'b0, unused);
      in_reset = 1'b0;
      unlock();
    endtask

    static task idle(input int count);
      logic unused;
      lock();
      repeat (count) clock(1'b0, 1'b0, unused);
      unlock();
    endtask

    // From Run-Test/Idle through Shift, back to Run-Test/Idle
    static task shift(input bit ir, input logic [63:0] data_in, input int length,
                      output logic [63:0] data_out);
      logic sample;
      logic unused;

      gap();
      lock();
      data_out = '0;
      if (in_reset) clock(1'b0, 1'b0, unused);
      in_reset = 1'b0;
      clock(1'b1, 1'b0, unused);
      if (ir) clock(1'b1, 1'b0, unused);
      clock(1'b0, 1'b0, unused);
      clock(1'b0, 1'b0, unused);
      for (int index = 0; index < length; index++) begin
        clock(index == length - 1, data_in[index], sample);
        data_out[index] = sample;
        if (tdo_en !== 1'b1) begin
          $error("jtag: tdo_en low during shift bit %0d", index);
          errors++;
        end
      end
      tms = 1'b1;
      #(half_period);
      tck = 1'b1;
      if (!ir) ->update_dr;
      #(half_period);
      tck = 1'b0;
      clock(1'b0, 1'b0, unused);
      if (tdo_en !== 1'b0) begin
        $error("jtag: tdo_en high in Run-Test/Idle");
        errors++;
      end
      scans++;
      unlock();
    endtask

    static task scan_ir(input logic [IR_W-1:0] instruction, output logic [IR_W-1:0] captured);
      logic [63:0] out;
      shift(1'b1, 64'(instruction), IR_W, out);
      captured = out[IR_W-1:0];
    endtask

    static task scan_dr(input logic [63:0] data_in, input int length,
                        output logic [63:0] data_out);
      shift(1'b0, data_in, length, data_out);
    endtask

    static task select_regacc();
      logic [IR_W-1:0] captured;
      scan_ir(IR_REGACC, captured);
      if (captured !== 4'b0001) begin
        $error("jtag: Capture-IR gave %b, expected 0001", captured);
        errors++;
      end
    endtask

    // One REGACC scan: request in, previous access's answer out
    static task regacc_scan(input jtag_cmd_e command, input logic [REG_ADDR_W-1:0] address,
                            input logic [31:0] write_data, output jtag_status_e status,
                            output logic [REG_ADDR_W-1:0] captured_address,
                            output logic [31:0] read_data);
      logic [63:0] out;
      logic [63:0] request;
      request = '0;
      request[31:0]  = write_data;
      request[43:32] = address;
      request[49:48] = command;
      scan_dr(request, REGACC_W, out);
      read_data        = out[31:0];
      captured_address = out[43:32];
      status           = jtag_status_e'(out[49:48]);
      if ($isunknown(out[49:0])) begin
        $error("jtag: unknown bits captured %h", out[49:0]);
        errors++;
      end
      if (out[47:44] !== 4'b0) begin
        $error("jtag: captured bits 47:44 are %b, expected 0", out[47:44]);
        errors++;
      end
    endtask

    // Polls with command none until the answer is no longer pending
    static task poll(output jtag_status_e status, output logic [REG_ADDR_W-1:0] captured_address,
                     output logic [31:0] read_data);
      int polls;
      polls = 0;
      do begin
        regacc_scan(JCMD_NOP, '0, '0, status, captured_address, read_data);
        polls++;
      end while (status == JST_PENDING && polls < poll_limit);
      if (status == JST_PENDING) begin
        $error("jtag: access still pending after %0d polls", polls);
        errors++;
      end
    endtask

    // Issues one access, repeating the request scan while the previous answer is
    // pending, then polls for its own answer
    static task access(input jtag_cmd_e command, input logic [REG_ADDR_W-1:0] address,
                       input logic [31:0] write_data, output jtag_status_e status,
                       output logic [31:0] read_data);
      jtag_status_e previous;
      logic [REG_ADDR_W-1:0] captured_address;
      logic [31:0] unused;
      int tries;

      while (access_busy) #(half_period);
      access_busy = 1'b1;
      tries = 0;
      do begin
        regacc_scan(command, address, write_data, previous, captured_address, unused);
        tries++;
      end while (previous == JST_PENDING && tries < poll_limit);
      if (previous == JST_PENDING) begin
        $error("jtag: request for %03h never left pending", address);
        errors++;
      end
      poll(status, captured_address, read_data);
      if ((status == JST_OK || status == JST_ERR) && captured_address !== address) begin
        $error("jtag: answer for address %03h names %03h", address, captured_address);
        errors++;
      end
      access_busy = 1'b0;
    endtask

    static task write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data,
                      output jtag_status_e status);
      logic [31:0] unused;
      access(JCMD_WRITE, address, data, status, unused);
    endtask

    static task read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data,
                     output jtag_status_e status);
      access(JCMD_READ, address, '0, status, data);
    endtask

  endclass

  task automatic pulse_trst(input real width = 50.0);
    jtag_tasks::pulse_trst(width);
  endtask

  task automatic pulse_trst_clocked(input int cycles);
    jtag_tasks::pulse_trst_clocked(cycles);
  endtask

  task automatic reset_tap();
    jtag_tasks::reset_tap();
  endtask

  task automatic idle(input int count);
    jtag_tasks::idle(count);
  endtask

  task automatic scan_ir(input logic [IR_W-1:0] instruction, output logic [IR_W-1:0] captured);
    jtag_tasks::scan_ir(instruction, captured);
  endtask

  task automatic scan_dr(input logic [63:0] data_in, input int length,
                         output logic [63:0] data_out);
    jtag_tasks::scan_dr(data_in, length, data_out);
  endtask

  task automatic select_regacc();
    jtag_tasks::select_regacc();
  endtask

  task automatic regacc_scan(input jtag_cmd_e command, input logic [REG_ADDR_W-1:0] address,
                             input logic [31:0] write_data, output jtag_status_e status,
                             output logic [REG_ADDR_W-1:0] captured_address,
                             output logic [31:0] read_data);
    jtag_tasks::regacc_scan(command, address, write_data, status, captured_address, read_data);
  endtask

  task automatic write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data,
                       output jtag_status_e status);
    jtag_tasks::write(address, data, status);
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data,
                      output jtag_status_e status);
    jtag_tasks::read(address, data, status);
  endtask

endmodule
