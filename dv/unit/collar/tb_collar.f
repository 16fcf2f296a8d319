../../../rtl/pkg/cmb_pkg.sv
../../checkers/cmb_dv_pkg.sv
../../../rtl/if/cmb_op_if.sv
../../../rtl/if/cmb_mem_if.sv
../../../rtl/if/cmb_fail_if.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
../../../rtl/ra/cmb_repair_reg.sv
../../../rtl/collar/cmb_addr_gen.sv
../../../rtl/collar/cmb_bg_gen.sv
../../../rtl/collar/cmb_compare.sv
../../../rtl/diag/cmb_fail_fifo.sv
../../../rtl/collar/cmb_collar_front.sv
../../../rtl/collar/cmb_expect_gen.sv
../../../rtl/collar/cmb_tran_path.sv
../../../rtl/collar/cmb_grant_ctl.sv
../../../rtl/collar/cmb_collar_repair.sv
../../../rtl/collar/cmb_collar_ecc.sv
../../../rtl/collar/cmb_collar.sv
../../../rtl/collar/cmb_misr.sv
../../../rtl/collar/cmb_rom_collar.sv
../../checkers/cmb_addr_gen_checker.sv
../../checkers/cmb_collar_checker.sv
../../checkers/cmb_rom_collar_checker.sv
../../checkers/cmb_cover_tran.sv
tb_collar_take_part.sv
tb_collar_pair.sv
tb_collar_tran.sv
tb_collar_tran_th.sv
tb_collar_tran_ea.sv
tb_collar_tran_eb.sv
tb_collar_grant.sv
tb_collar_ecc.sv
tb_collar_pins.sv
