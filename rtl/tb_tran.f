pkg/cmb_pkg.sv
cfg/tb_tran/cmb_cfg_pkg.sv
-F cmb_rtl.f
