// Expected data of a read from its tag: the background at the read's position under its source,
// inverted in the bytes that a masked read's pattern leaves out
module cmb_expect_gen
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = 0
) (
    input  bg_set_e                             set,
    input  logic    [           BG_INDEX_W-1:0] index,
    input  src_e                                src,
    input  logic    [                ROW_W-1:0] row,
    input  logic    [                COL_W-1:0] col,
    // A type without a write mask never inverts a byte
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                mask,
    input  logic    [                      3:0] pattern,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [MEM_TYPES[TYPE].width-1:0] data
);

  localparam mem_type_t MT = MEM_TYPES[TYPE];
  localparam int unsigned WIDTH = MT.width;
  localparam int unsigned PATTERN_W = 4;

  logic [WIDTH-1:0] background;
  logic [WIDTH-1:0] keep;

  cmb_bg_gen #(
      .WIDTH     (WIDTH),
      .MUX       (MT.mux),
      .ODD_MIRROR(MT.odd_mirror)
  ) u_bg (
      .set  (set),
      .index(index),
      .src  (src),
      .row  (row),
      .col  (col),
      .data (background)
  );

  if (MT.mask_bytes != 0) begin : g_mask
    for (genvar i = 0; i < WIDTH; i++) begin : g_bit
      localparam int unsigned PATTERN_BIT = (i / MT.byte_bits) % PATTERN_W;

      assign keep[i] = !mask || pattern[PATTERN_BIT];
    end
  end else begin : g_plain
    assign keep = '1;
  end

  assign data = background ^ ~keep;

endmodule
