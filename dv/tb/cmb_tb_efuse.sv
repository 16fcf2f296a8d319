// Behavioral eFuse array: 256 words of 32 bits, append-only, read latency two
// cycles, program pulses checked against the required width, and bits that
// tests can mark as never blowing
module cmb_tb_efuse (
  input  logic        clk,
  input  logic        rst_n,
  input  logic [7:0]  addr,
  input  logic        rd,
  output logic [31:0] rdata,
  input  logic        pgm,
  input  logic [4:0]  bit_sel
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int WORDS = 256;

  logic [31:0] words [WORDS];
  logic [31:0] stuck [WORDS];
  logic [31:0] stage = '0;

  int unsigned pulse_required = 1;
  int          errors = 0;
  int          pulses = 0;
  int          short_pulses = 0;
  int          blown = 0;
  int          lowest_programmed = WORDS;

  bit          in_pulse = 1'b0;
  int unsigned pulse_length = 0;
  logic [7:0]  pulse_addr;
  logic [4:0]  pulse_bit;
  logic [7:0]  last_addr = '0;
  logic [4:0]  last_bit = '0;

  initial begin
    rdata = '0;
    clear();
  end

  function automatic void clear();
    for (int w = 0; w < WORDS; w++) begin
      words[w] = '0;
      stuck[w] = '0;
    end
    lowest_programmed = WORDS;
  endfunction

  // Test hooks
  function automatic void preload(input int word, input logic [31:0] value);
    words[word] = words[word] | value;
  endfunction

  function automatic void stick(input int word, input int bit_index);
    stuck[word][bit_index] = 1'b1;
  endfunction

  function automatic logic [31:0] peek(input int word);
    return words[word];
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("efuse: %s", message);
  endfunction

  always @(posedge clk) begin
    if (rd === 1'b1) stage <= words[addr];
    rdata <= stage;

    // Before the first clock edge of a reset the controller's outputs are not
    // yet defined, so the array takes no new pulse while reset is asserted
    if ($isunknown({rd, pgm}) && rst_n === 1'b1) fail("unknown rd or pgm");
    if (pgm === 1'b1 && rd === 1'b1 && rst_n === 1'b1) fail("read during a program pulse");

    // Program pulses: address and bit set a cycle ahead and held a cycle after
    if (pgm === 1'b1 && (in_pulse || rst_n === 1'b1)) begin
      if (!in_pulse) begin
        if (addr !== last_addr || bit_sel !== last_bit) begin
          fail($sformatf("word %0d bit %0d not set up a cycle before its pulse", addr, bit_sel));
        end
        in_pulse     = 1'b1;
        pulse_length = 1;
        pulse_addr   = addr;
        pulse_bit    = bit_sel;
      end else begin
        pulse_length++;
        if (rst_n === 1'b1 && (addr !== pulse_addr || bit_sel !== pulse_bit)) begin
          fail($sformatf("word %0d bit %0d changed during its pulse", pulse_addr, pulse_bit));
        end
      end
    end else if (in_pulse) begin
      in_pulse = 1'b0;
      pulses++;
      if (rst_n === 1'b1 && (addr !== pulse_addr || bit_sel !== pulse_bit)) begin
        fail($sformatf("word %0d bit %0d not held a cycle after its pulse", pulse_addr, pulse_bit));
      end
      if (pulse_length < pulse_required) begin
        short_pulses++;
      end else if (!stuck[pulse_addr][pulse_bit]) begin
        if (!words[pulse_addr][pulse_bit]) blown++;
        words[pulse_addr][pulse_bit] = 1'b1;
        if (pulse_addr < lowest_programmed) lowest_programmed = pulse_addr;
      end
    end
    last_addr = addr;
    last_bit  = bit_sel;
  end

endmodule
