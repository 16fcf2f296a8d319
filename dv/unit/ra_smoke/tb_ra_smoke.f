../../../rtl/pkg/cmb_pkg.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
../../../rtl/ra/cmb_repair_reg.sv
../../checkers/cmb_ra_checker.sv
tb_ra_smoke_unit.sv
tb_ra_smoke.sv
