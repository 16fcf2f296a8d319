pkg/cmb_pkg.sv
cfg/pnr/cmb_cfg_pkg.sv
-F cmb_rtl.f
lib/cmb_ram.sv
top/cmb_pnr_top.sv
