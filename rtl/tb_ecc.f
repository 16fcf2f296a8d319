pkg/cmb_pkg.sv
cfg/tb_ecc/cmb_cfg_pkg.sv
-F cmb_rtl.f
