// Behavioral eFuse macro: 256 words of 32 bits, read with two cycles of latency,
// programmed one bit per pulse, append-only, with bits that tests can mark as
// never blowing
module cmb_tb_efuse (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        check_en,
  input  logic [7:0]  efuse_addr,
  input  logic        efuse_rd,
  output logic [31:0] efuse_rdata,
  input  logic        efuse_pgm,
  input  logic [4:0]  efuse_bit
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned WORDS = 256;

  logic [31:0] words [WORDS];
  logic [31:0] stuck_low [WORDS];
  logic [31:0] stage;

  // A bit blows only under a pulse of at least this many cycles
  int          pulse_required = 16;
  int          floor_word = 0;
  int          pulses = 0;
  int          short_pulses = 0;
  int          blown = 0;
  int          errors = 0;

  int          pulse_length = 0;
  logic [7:0]  pulse_addr;
  logic [4:0]  pulse_bit;
  logic [7:0]  last_addr;
  logic [4:0]  last_bit;
  logic        last_pgm = 1'b0;

  initial clear();

  function automatic void clear();
    for (int word = 0; word < WORDS; word++) begin
      words[word]     = '0;
      stuck_low[word] = '0;
    end
  endfunction

  // Test hooks
  function automatic void preload(input int word, input logic [31:0] value);
    words[word] = words[word] | value;
  endfunction

  function automatic void stick(input int word, input int bit_index);
    stuck_low[word][bit_index] = 1'b1;
  endfunction

  function automatic logic [31:0] peek(input int word);
    return words[word];
  endfunction

  function automatic void report(input string message);
    errors++;
    $error("efuse: %s", message);
  endfunction

  // Reads: the data is only defined two cycles after the strobe
  always @(posedge clk) begin
    if (efuse_rd === 1'b1) stage <= words[efuse_addr];
    else stage <= $urandom;
    efuse_rdata <= stage;
  end

  // Program pulses: the address and bit are set one cycle before the pulse
  // and held until one cycle after it. Before the first clock edge of a reset
  // the controller's outputs are not yet defined, so no pulse starts while
  // reset is asserted.
  always @(posedge clk) begin
    if (check_en && rst_n) begin
      if ($isunknown({efuse_rd, efuse_pgm})) report("unknown strobe");
      if (efuse_rd === 1'b1 && efuse_pgm === 1'b1) report("read and program together");
      if (efuse_pgm === 1'b1 && !last_pgm && efuse_addr !== last_addr) report("address not set before the pulse");
      if (efuse_pgm === 1'b1 && !last_pgm && efuse_bit !== last_bit) report("bit not set before the pulse");
      if (last_pgm && (efuse_addr !== pulse_addr || efuse_bit !== pulse_bit)) begin
        report("address or bit moved during the pulse or the cycle after it");
      end
      if (efuse_pgm === 1'b1 && int'(efuse_addr) < floor_word) begin
        report($sformatf("pulse on word %0d, below the next free word %0d", efuse_addr, floor_word));
      end
    end

    if (efuse_pgm === 1'b1 && rst_n) begin
      if (!last_pgm) begin
        pulse_addr = efuse_addr;
        pulse_bit  = efuse_bit;
        pulse_length = 0;
        pulses++;
      end
      pulse_length++;
    end

    // A pulse ends when the strobe falls or reset cuts it
    if (last_pgm && (efuse_pgm !== 1'b1 || !rst_n)) begin
      if (pulse_length < pulse_required) begin
        short_pulses++;
      end else if (!stuck_low[pulse_addr][pulse_bit]) begin
        if (!words[pulse_addr][pulse_bit]) blown++;
        words[pulse_addr][pulse_bit] = 1'b1;
      end
    end
    last_pgm  = (efuse_pgm === 1'b1) && rst_n;
    last_addr = efuse_addr;
    last_bit  = efuse_bit;
  end

endmodule
