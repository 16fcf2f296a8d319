// Data background of one collar, combinational. The index and the set are decoded once into
// one-hot vectors, and every data bit picks its value from them through constants fixed at
// elaboration (its physical column parity, its bits of i, i mod 3, its position), so the logic
// per bit is a small AND-OR with no arithmetic on the bit index.
module cmb_bg_gen
  import cmb_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned MUX = 2,
    parameter int unsigned ODD_MIRROR = 0
) (
    input  bg_set_e                  set,
    input  logic    [BG_INDEX_W-1:0] index,
    input  src_e                     src,
    // Every pattern depends on row and column parity only, so the upper bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [     ROW_W-1:0] row,
    input  logic    [     COL_W-1:0] col,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [     WIDTH-1:0] data
);

  localparam int unsigned LEVELS = clog2_of(WIDTH);
  localparam int unsigned NUM_SETS = 10;

  // Highest pattern index any set uses (cCFst runs 0 to B, crCFst 0 to 3)
  localparam int unsigned TOP_PATTERN = (WIDTH > 3) ? WIDTH : 3;

  if (WIDTH < 1 || WIDTH > DATA_W || TOP_PATTERN + 1 >= (1 << BG_INDEX_W)) begin : g_bad_width
    $error("cmb_bg_gen: WIDTH out of range");
  end
  if (MUX < 1 || MUX > 8 || (MUX & (MUX - 1)) != 0) begin : g_bad_mux
    $error("cmb_bg_gen: MUX must be 1, 2, 4 or 8");
  end

  // uCFst mask of bit i: index j = 1 to LEVELS selects bit j-1 of i
  function automatic logic [TOP_PATTERN:1] ucf_mask(input int unsigned i);
    logic [TOP_PATTERN:1] mask;
    mask = '0;
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      mask[level] = 1'((i >> (level - 1)) & 1);
    end
    return mask;
  endfunction

  // Index decode (pattern 0 is all zero in every set that depends on the index)
  logic [TOP_PATTERN+1:1] index_hot;

  for (genvar value = 1; value <= TOP_PATTERN + 1; value++) begin : g_index_hot
    assign index_hot[value] = (index == BG_INDEX_W'(unsigned'(value)));
  end

  // P is pattern j-1, so its decode is the index decode moved down by one. For j = 0 and
  // j = 1 no bit is left, which gives pattern 0 as the table asks.
  logic [TOP_PATTERN:1] pattern_hot;
  logic                 use_previous;
  logic                 invert;

  assign use_previous = (src == SRC_P) || (src == SRC_NP);
  assign invert       = (src == SRC_ND) || (src == SRC_NP);
  assign pattern_hot  = use_previous ? index_hot[TOP_PATTERN+1:2] : index_hot[TOP_PATTERN:1];

  // Set decode
  logic [NUM_SETS-1:0] set_hot;

  for (genvar number = 0; number < NUM_SETS; number++) begin : g_set_hot
    assign set_hot[number] = (set == bg_set_e'(number));
  end

  // Bit patterns
  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    logic                parity;
    logic [NUM_SETS-1:0] set_bits;

    // Physical column parity: i*M is even for M > 1, and an odd mirrored bit sits at M-1-c
    if (MUX == 1) begin : g_parity_flat
      assign parity = 1'(i % 2);
    end else if (ODD_MIRROR != 0 && (i % 2) == 1) begin : g_parity_mirror
      assign parity = !col[0];
    end else begin : g_parity_plain
      assign parity = col[0];
    end

    // crCFst: i mod 3 = 2, i mod 3 = 0, i mod 3 not 1
    logic crcf_bit;

    if ((i % 3) == 0) begin : g_crcf_0
      assign crcf_bit = pattern_hot[2] | pattern_hot[3];
    end else if ((i % 3) == 1) begin : g_crcf_1
      assign crcf_bit = 1'b0;
    end else begin : g_crcf_2
      assign crcf_bit = pattern_hot[1] | pattern_hot[3];
    end

    // crCFdst: i mod 3 = 2, i mod 3 = 1, i mod 3 not 0
    logic crcfd_bit;

    if ((i % 3) == 0) begin : g_crcfd_0
      assign crcfd_bit = 1'b0;
    end else if ((i % 3) == 1) begin : g_crcfd_1
      assign crcfd_bit = pattern_hot[2] | pattern_hot[3];
    end else begin : g_crcfd_2
      assign crcfd_bit = pattern_hot[1] | pattern_hot[3];
    end

    assign set_bits[BG_SOLID]      = 1'b0;
    assign set_bits[BG_CHECKER]    = row[0] ^ parity;
    assign set_bits[BG_ROW_STRIPE] = row[0];
    assign set_bits[BG_COL_STRIPE] = parity;
    assign set_bits[BG_UCFST]      = |(pattern_hot & ucf_mask(i));
    assign set_bits[BG_RCFST]      = ((i % 2) == 1) ? pattern_hot[1] : 1'b0;
    assign set_bits[BG_CRCFST]     = crcf_bit;
    assign set_bits[BG_CCFST]      = pattern_hot[i+1];

    // uCFdst levels reuse the uCFst patterns
    assign set_bits[BG_UCFDST]     = set_bits[BG_UCFST];
    assign set_bits[BG_CRCFDST]    = crcfd_bit;

    assign data[i]                 = (|(set_hot & set_bits)) ^ invert;
  end

endmodule
