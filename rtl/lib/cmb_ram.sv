// RAM wrapper of the layout build. It maps one memory's flat macro-side port
// onto the ASAP7 platform macro of its type. The one-port macros take a read or
// a write per cycle (the collar and the functional side never ask for both),
// so the write address wins the shared address pins. The register-file macro
// has a bit mask, which each byte enable drives for its eight bits.
module cmb_ram
  import cmb_pkg::*;
#(
    parameter int unsigned TYPE = TYPE_LA
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [DATA_W-1:0] wr_data,
    input  logic [MASK_W-1:0] wr_mask,
    output logic [DATA_W-1:0] rd_data
);

  localparam mem_type_t KIND = MEM_TYPES[TYPE];
  localparam int unsigned WIDTH = KIND.width;
  localparam int unsigned DEPTH_W = $clog2(KIND.depth);

  logic [  WIDTH-1:0] macro_rd_data;
  logic [DEPTH_W-1:0] one_port_addr;

  assign one_port_addr = wr_en ? wr_addr[DEPTH_W-1:0] : rd_addr[DEPTH_W-1:0];

  if (TYPE == TYPE_LA) begin : g_la
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (rd_en || wr_en),
        .we_in  (wr_en),
        .addr_in(one_port_addr),
        .wd_in  (wr_data[WIDTH-1:0]),
        .rd_out (macro_rd_data)
    );
  end else if (TYPE == TYPE_LB) begin : g_lb
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (rd_en || wr_en),
        .we_in  (wr_en),
        .addr_in(one_port_addr),
        .wd_in  (wr_data[WIDTH-1:0]),
        .rd_out (macro_rd_data)
    );
  end else if (TYPE == TYPE_LC) begin : g_lc
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (rd_en || wr_en),
        .we_in  (wr_en),
        .addr_in(one_port_addr),
        .wd_in  (wr_data[WIDTH-1:0]),
        .rd_out (macro_rd_data)
    );
  end else if (TYPE == TYPE_LD) begin : g_ld
    localparam int unsigned BYTE_BITS = KIND.byte_bits;

    logic [WIDTH-1:0] bit_mask;

    for (genvar i = 0; i < WIDTH; i++) begin : g_bit_mask
      assign bit_mask[i] = wr_mask[i/BYTE_BITS];
    end

    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr[DEPTH_W-1:0]),
        .wen_in   (wr_en),
        .waddr_in (wr_addr[DEPTH_W-1:0]),
        .wdata_in (wr_data[WIDTH-1:0]),
        .wmask_in (bit_mask),
        .rdata_out(macro_rd_data)
    );
  end else begin : g_no_macro
    $error("cmb_ram: type %0d has no macro", TYPE);
  end

  // Bits above the macro's width read 0
  assign rd_data = DATA_W'(macro_rd_data);

endmodule
