-F ../../../rtl/pnr.f
-F ../../macro/models.f
../cmb_tb_apb.sv
tb_pnr.sv
