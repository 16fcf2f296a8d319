// APB4 master with random idle cycles between transfers
module cmb_tb_apb
  import cmb_pkg::*;
(
  input  logic                  clk,
  output logic [REG_ADDR_W-1:0] paddr,
  output logic                  psel,
  output logic                  penable,
  output logic                  pwrite,
  output logic [REG_DATA_W-1:0] pwdata,
  output logic [3:0]            pstrb,
  output logic [2:0]            pprot,
  input  logic                  pready,
  input  logic [REG_DATA_W-1:0] prdata,
  input  logic                  pslverr
);
  timeunit 1ns;
  timeprecision 1ps;

  int idle_max   = 0;
  int wait_limit = 100000;
  int errors     = 0;
  int transfers  = 0;
  bit busy       = 1'b0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Inputs are driven with nonblocking assignments at the rising edge, so the
  // slave samples them one edge later, as from a flop
  task automatic transfer(input bit write_access, input logic [REG_ADDR_W-1:0] address,
                          input logic [31:0] write_data, input logic [3:0] strobe,
                          output logic [31:0] read_data, output logic error);
    int waits;

    while (busy) @(posedge clk);
    busy = 1'b1;
    if (idle_max > 0) repeat ($urandom_range(idle_max)) @(posedge clk);

    // Setup
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write_access;
    paddr   <= address;
    pwdata  <= write_access ? write_data : 32'($urandom);
    pstrb   <= write_access ? strobe : 4'b0;
    pprot   <= 3'($urandom);

    // Access
    @(posedge clk);
    penable <= 1'b1;

    // Completion
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < wait_limit);
    if (pready !== 1'b1) begin
      $error("apb: no pready after %0d cycles at %03h", waits, address);
      errors++;
    end
    read_data = prdata;
    error     = pslverr;
    if ($isunknown(pslverr) || (!write_access && $isunknown(prdata))) begin
      $error("apb: unknown response at %03h: pslverr %b prdata %h", address, pslverr, prdata);
      errors++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data,
                       output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic write_strobe(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, error);
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data,
                      output logic error);
    transfer(1'b0, address, '0, 4'h0, data, error);
  endtask

endmodule
