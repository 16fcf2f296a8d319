../../../rtl/pkg/cmb_pkg.sv
../../../rtl/cfg/tb_one/cmb_cfg_pkg.sv
../../../rtl/access/cmb_regs_pkg.sv
../../../rtl/if/cmb_reg_if.sv
../../../rtl/if/cmb_ctrl_if.sv
../../../rtl/if/cmb_prog_host_if.sv
../../../rtl/if/cmb_rb_if.sv
../../../rtl/if/cmb_diag_if.sv
../../../rtl/if/cmb_fuse_if.sv
../../../rtl/access/cmb_regs_decode.sv
../../../rtl/access/cmb_reg_arbiter.sv
../../../rtl/access/cmb_results_window.sv
../../../rtl/access/cmb_regs_snapshot.sv
../../../rtl/access/cmb_period_timer.sv
../../../rtl/access/cmb_regs_control.sv
../../../rtl/access/cmb_regs.sv
../../checkers/cmb_regs_checker.sv
tb_regs.sv
