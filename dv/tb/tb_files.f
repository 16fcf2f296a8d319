+incdir+.
cmb_model_dpi_pkg.sv
cmb_tb_grant.sv
cmb_tb_sram.sv
cmb_tb_efuse.sv
cmb_tb_op_monitor.sv
cmb_tb_jtag.sv
cmb_tb_apb.sv
cmb_tb_efuse.sv
tb_top.sv
