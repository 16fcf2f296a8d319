// Chengde-MBIST top level. The host reaches the register block through APB or
// JTAG; the scheduler launches batches on the groups, whose collars take over
// their memories in test mode. Units talk through interfaces; the ports are flat.
module cmb_top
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

    // Macro side, per memory
    output logic [NUM_MEMS-1:0]                                mem_test,
    output logic [NUM_MEMS-1:0]                                mem_rd_en,
    output logic [NUM_MEMS-1:0][        ADDR_W-1:0]            mem_rd_addr,
    output logic [NUM_MEMS-1:0]                                mem_wr_en,
    output logic [NUM_MEMS-1:0][        ADDR_W-1:0]            mem_wr_addr,
    output logic [NUM_MEMS-1:0][        DATA_W-1:0]            mem_wr_data,
    output logic [NUM_MEMS-1:0][        MASK_W-1:0]            mem_wr_mask,
    input  logic [NUM_MEMS-1:0][        DATA_W-1:0]            mem_rd_data,
    output logic [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0]            mem_rep_row_en,
    output logic [NUM_MEMS-1:0][MAX_SPARE_ROWS-1:0][ROW_W-1:0] mem_rep_row,
    output logic [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0]            mem_rep_col_en,
    output logic [NUM_MEMS-1:0][MAX_SPARE_COLS-1:0][ IO_W-1:0] mem_rep_col_io
);

  localparam int unsigned NC = NUM_COLLARS;

  logic                          sys_rst_n;
  logic                          fuse_rd;
  logic                          fuse_pgm;
  logic                          regs_irq;

  logic                          jtag_upd_valid;
  jtag_cmd_e                     jtag_upd_cmd;
  logic         [REG_ADDR_W-1:0] jtag_upd_addr;
  logic         [REG_DATA_W-1:0] jtag_upd_wdata;
  jtag_status_e                  jtag_cap_status;
  logic         [REG_ADDR_W-1:0] jtag_cap_addr;
  logic         [REG_DATA_W-1:0] jtag_cap_rdata;

  cmb_reg_if apb_bus ();
  cmb_reg_if jtag_bus ();
  cmb_ctrl_if ctrl ();
  cmb_prog_host_if prog_host ();
  cmb_prog_if sched_prog ();
  cmb_prog_if group_prog[NUM_GROUPS] ();
  cmb_launch_if launch[NUM_GROUPS] ();
  cmb_rb_if readback[NUM_GROUPS] ();
  cmb_diag_if diag ();
  cmb_log_if log_bus[NUM_GROUPS] ();
  cmb_fuse_if fuse ();
  cmb_chain_if fuse_chain ();
  cmb_chain_if group_chain[NUM_GROUPS] ();

  // System reset
  cmb_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(sys_rst_n)
  );

  // Fuse controller and the repair chain, from the last group to group 0
  cmb_fuse_ctrl u_fuse_ctrl (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .host       (fuse.ctrl),
      .chain      (fuse_chain.ctrl),
      .efuse_addr (efuse_addr),
      .efuse_rd   (fuse_rd),
      .efuse_rdata(efuse_rdata),
      .efuse_pgm  (fuse_pgm),
      .efuse_bit  (efuse_bit)
  );

  // Power-up gating. These outputs are low from the moment rst_n falls, with no
  // clock running, because the flops behind them hold unknown values until
  // the first edge in reset and a program strobe can blow a fuse without one.
  assign efuse_rd     = sys_rst_n && fuse_rd;
  assign efuse_pgm    = sys_rst_n && fuse_pgm;
  assign irq          = sys_rst_n && regs_irq;
  assign repair_ready = sys_rst_n && fuse.ready;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_chain
    assign group_chain[g].shift   = fuse_chain.shift;
    assign group_chain[g].capture = fuse_chain.capture;
    assign group_chain[g].update  = fuse_chain.update;
    if (g == NUM_GROUPS - 1) begin : g_last
      assign group_chain[g].si = fuse_chain.si;
    end else begin : g_inner
      assign group_chain[g].si = group_chain[g+1].so;
    end
  end

  assign fuse_chain.so = group_chain[0].so;

  // Access
  cmb_tap u_tap (
      .tck       (tck),
      .trst_n    (trst_n),
      .tms       (tms),
      .tdi       (tdi),
      .tdo       (tdo),
      .tdo_en    (tdo_en),
      .upd_valid (jtag_upd_valid),
      .upd_cmd   (jtag_upd_cmd),
      .upd_addr  (jtag_upd_addr),
      .upd_wdata (jtag_upd_wdata),
      .cap_status(jtag_cap_status),
      .cap_addr  (jtag_cap_addr),
      .cap_rdata (jtag_cap_rdata)
  );

  cmb_jtag_bridge u_jtag_bridge (
      .tck       (tck),
      .trst_n    (trst_n),
      .clk       (clk),
      .rst_n     (sys_rst_n),
      .upd_valid (jtag_upd_valid),
      .upd_cmd   (jtag_upd_cmd),
      .upd_addr  (jtag_upd_addr),
      .upd_wdata (jtag_upd_wdata),
      .cap_status(jtag_cap_status),
      .cap_addr  (jtag_cap_addr),
      .cap_rdata (jtag_cap_rdata),
      .bus       (jtag_bus.master)
  );

  cmb_apb_slave u_apb_slave (
      .clk    (clk),
      .rst_n  (sys_rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .bus    (apb_bus.master)
  );

  cmb_regs u_regs (
      .clk         (clk),
      .rst_n       (sys_rst_n),
      .repair_ready(repair_ready),
      .irq         (regs_irq),
      .apb         (apb_bus.slave),
      .jtag        (jtag_bus.slave),
      .ctrl        (ctrl.regs),
      .prog        (prog_host.regs),
      .readback    (readback),
      .diag        (diag.regs),
      .fuse        (fuse.regs)
  );

  // Diagnosis log
  cmb_diag_log u_diag_log (
      .clk  (clk),
      .rst_n(sys_rst_n),
      .host (diag.log),
      .group(log_bus)
  );

  // Program store and scheduler
  cmb_prog_store u_prog_store (
      .clk  (clk),
      .rst_n(sys_rst_n),
      .host (prog_host.store),
      .sched(sched_prog.store),
      .group(group_prog)
  );

  cmb_scheduler u_scheduler (
      .clk   (clk),
      .rst_n (sys_rst_n),
      .ctrl  (ctrl.sched),
      .prog  (sched_prog.requester),
      .launch(launch)
  );

  // Groups
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    cmb_group #(
        .GROUP(g)
    ) u_group (
        .clk           (clk),
        .rst_n         (sys_rst_n),
        .launch        (launch[g]),
        .prog          (group_prog[g]),
        .readback      (readback[g]),
        .log           (log_bus[g]),
        .chain         (group_chain[g]),
        .func_rd_en    (func_rd_en[g*NC+:NC]),
        .func_rd_addr  (func_rd_addr[g*NC+:NC]),
        .func_wr_en    (func_wr_en[g*NC+:NC]),
        .func_wr_addr  (func_wr_addr[g*NC+:NC]),
        .func_wr_data  (func_wr_data[g*NC+:NC]),
        .func_wr_mask  (func_wr_mask[g*NC+:NC]),
        .func_rd_data  (func_rd_data[g*NC+:NC]),
        .mem_test      (mem_test[g*NC+:NC]),
        .mem_rd_en     (mem_rd_en[g*NC+:NC]),
        .mem_rd_addr   (mem_rd_addr[g*NC+:NC]),
        .mem_wr_en     (mem_wr_en[g*NC+:NC]),
        .mem_wr_addr   (mem_wr_addr[g*NC+:NC]),
        .mem_wr_data   (mem_wr_data[g*NC+:NC]),
        .mem_wr_mask   (mem_wr_mask[g*NC+:NC]),
        .mem_rd_data   (mem_rd_data[g*NC+:NC]),
        .mem_rep_row_en(mem_rep_row_en[g*NC+:NC]),
        .mem_rep_row   (mem_rep_row[g*NC+:NC]),
        .mem_rep_col_en(mem_rep_col_en[g*NC+:NC]),
        .mem_rep_col_io(mem_rep_col_io[g*NC+:NC]),
        .mem_req       (mem_req[g*NC+:NC]),
        .mem_grant     (mem_grant[g*NC+:NC])
    );
  end

endmodule
