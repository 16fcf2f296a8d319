../../../rtl/pkg/cmb_pkg.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
../../tb/cmb_model_dpi_pkg.sv
+incdir+.
tb_ra_lane.sv
tb_ra.sv
-F ../../model/model.f
-CFLAGS -O2
