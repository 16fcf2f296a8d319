../../../rtl/pkg/cmb_pkg.sv
../../../rtl/if/cmb_reg_if.sv
../../../rtl/lib/cmb_sync.sv
../../../rtl/lib/cmb_reset_sync.sv
../../../rtl/access/cmb_tap.sv
../../../rtl/access/cmb_jtag_bridge.sv
../../../rtl/access/cmb_apb_slave.sv
../../checkers/cmb_access_checker.sv
tb_access_pkg.sv
tb_access_regs.sv
tb_access.sv
