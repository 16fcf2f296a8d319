// Layout top of the reduced build: cmb_top with each memory's macro behind its
// RAM wrapper. The platform macros have no repair pins, so the repair port of
// the one memory with spares (SPARE_MEM) leaves through ports of its own. The
// other repair ports are 0 and end here unconnected, as does mem_test.
module cmb_pnr_top
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JTAG
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // APB4
    input  logic [REG_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [REG_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic                  pslverr,

    output logic irq,
    output logic repair_ready,

    // eFuse macro
    output logic [ 7:0] efuse_addr,
    output logic        efuse_rd,
    input  logic [31:0] efuse_rdata,
    output logic        efuse_pgm,
    output logic [ 4:0] efuse_bit,

    // Functional side, per memory
    input  logic [NUM_MEMS-1:0]             func_rd_en,
    input  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_rd_addr,
    input  logic [NUM_MEMS-1:0]             func_wr_en,
    input  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_wr_addr,
    input  logic [NUM_MEMS-1:0][DATA_W-1:0] func_wr_data,
    input  logic [NUM_MEMS-1:0][MASK_W-1:0] func_wr_mask,
    output logic [NUM_MEMS-1:0][DATA_W-1:0] func_rd_data,
    output logic [NUM_MEMS-1:0]             mem_req,
    input  logic [NUM_MEMS-1:0]             mem_grant,

    // Repair port of SPARE_MEM
    output logic [MAX_SPARE_ROWS-1:0]            rep_row_en,
    output logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] rep_row,
    output logic [MAX_SPARE_COLS-1:0]            rep_col_en,
    output logic [MAX_SPARE_COLS-1:0][ IO_W-1:0] rep_col_io
);

  logic [NUM_MEMS-1:0]                                mem_rd_en;
  logic [NUM_MEMS-1:0][        ADDR_W-1:0]            mem_rd_addr;
  logic [NUM_MEMS-1:0]                                mem_wr_en;
  logic [NUM_MEMS-1:0][        ADDR_W-1:0]            mem_wr_addr;
  logic [NUM_MEMS-1:0][        DATA_W-1:0]            mem_wr_data;
  logic [NUM_MEMS-1:0][        MASK_W-1:0]            mem_wr_mask;
  logic [NUM_MEMS-1:0][        DATA_W-1:0]            mem_rd_data;
  logic [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0]            mem_rep_row_en;
  logic [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rep_row;
  logic [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0]            mem_rep_col_en;
  logic [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0][ IO_W-1:0] mem_rep_col_io;

  cmb_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq),
      .repair_ready  (repair_ready),
      .efuse_addr    (efuse_addr),
      .efuse_rd      (efuse_rd),
      .efuse_rdata   (efuse_rdata),
      .efuse_pgm     (efuse_pgm),
      .efuse_bit     (efuse_bit),
      .func_rd_en    (func_rd_en),
      .func_rd_addr  (func_rd_addr),
      .func_wr_en    (func_wr_en),
      .func_wr_addr  (func_wr_addr),
      .func_wr_data  (func_wr_data),
      .func_wr_mask  (func_wr_mask),
      .func_rd_data  (func_rd_data),
      .mem_req       (mem_req),
      .mem_grant     (mem_grant),
      .mem_test      (),
      .mem_rd_en     (mem_rd_en),
      .mem_rd_addr   (mem_rd_addr),
      .mem_wr_en     (mem_wr_en),
      .mem_wr_addr   (mem_wr_addr),
      .mem_wr_data   (mem_wr_data),
      .mem_wr_mask   (mem_wr_mask),
      .mem_rd_data   (mem_rd_data),
      .mem_rep_row_en(mem_rep_row_en),
      .mem_rep_row   (mem_rep_row),
      .mem_rep_col_en(mem_rep_col_en),
      .mem_rep_col_io(mem_rep_col_io)
  );

  assign rep_row_en = mem_rep_row_en[SPARE_MEM];
  assign rep_row    = mem_rep_row[SPARE_MEM];
  assign rep_col_en = mem_rep_col_en[SPARE_MEM];
  assign rep_col_io = mem_rep_col_io[SPARE_MEM];

  // Macros
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    cmb_ram #(
        .TYPE(mem_type(m / NUM_COLLARS, m % NUM_COLLARS))
    ) u_ram (
        .clk    (clk),
        .rd_en  (mem_rd_en[m]),
        .rd_addr(mem_rd_addr[m]),
        .wr_en  (mem_wr_en[m]),
        .wr_addr(mem_wr_addr[m]),
        .wr_data(mem_wr_data[m]),
        .wr_mask(mem_wr_mask[m]),
        .rd_data(mem_rd_data[m])
    );
  end

endmodule
