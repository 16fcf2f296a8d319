../../../rtl/pkg/cmb_pkg.sv
../../checkers/cmb_dv_pkg.sv
../../../rtl/collar/cmb_addr_gen.sv
../../checkers/cmb_addr_gen_checker.sv
tb_addr_gen_unit.sv
tb_addr_gen.sv
