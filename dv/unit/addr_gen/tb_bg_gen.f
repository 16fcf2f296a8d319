../../../rtl/pkg/cmb_pkg.sv
../../../rtl/collar/cmb_bg_gen.sv
tb_bg_gen_unit.sv
tb_bg_gen.sv
