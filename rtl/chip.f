pkg/cmb_pkg.sv
cfg/chip/cmb_cfg_pkg.sv
-F cmb_rtl.f
