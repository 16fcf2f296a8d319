# Repair passes of one collar of type fa: START, pass, analysis, soft repair, re-test and the reported status
[tasks]
pass_bmc_60 bmc ci
pass_cover_53 cover full
pass_bmc_80 bmc full
pass_prove prove full

[options]
bmc: mode bmc
pass_bmc_60: depth 60
pass_bmc_80: depth 80
cover: mode cover
cover: depth 53
# Writing each trace of this model takes about a minute, and the cover step is in the log
cover: vcd off
prove: mode prove
ci: timeout 480
full: timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -G TYPE=23 --top cmb_ra_pass_formal cmb_pkg.sv cmb_op_if.sv cmb_mem_if.sv cmb_fail_if.sv cmb_addr_gen.sv cmb_bg_gen.sv cmb_compare.sv cmb_fail_fifo.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_repair_reg.sv cmb_collar_front.sv cmb_expect_gen.sv cmb_misr.sv cmb_tran_path.sv cmb_collar_ecc.sv cmb_grant_ctl.sv cmb_collar_repair.sv cmb_collar.sv cmb_ra_pass_formal.sv
prep -top cmb_ra_pass_formal

[files]
../../../rtl/pkg/cmb_pkg.sv
../../../rtl/if/cmb_op_if.sv
../../../rtl/if/cmb_mem_if.sv
../../../rtl/if/cmb_fail_if.sv
../../../rtl/collar/cmb_addr_gen.sv
../../../rtl/collar/cmb_bg_gen.sv
../../../rtl/collar/cmb_compare.sv
../../../rtl/diag/cmb_fail_fifo.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
../../../rtl/ra/cmb_repair_reg.sv
../../../rtl/collar/cmb_collar_front.sv
../../../rtl/collar/cmb_expect_gen.sv
../../../rtl/collar/cmb_misr.sv
../../../rtl/collar/cmb_tran_path.sv
../../../rtl/collar/cmb_collar_ecc.sv
../../../rtl/collar/cmb_grant_ctl.sv
../../../rtl/collar/cmb_collar_repair.sv
../../../rtl/collar/cmb_collar.sv
cmb_ra_pass_formal.sv
