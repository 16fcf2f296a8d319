cmb_dv_pkg.sv
cmb_access_checker.sv
cmb_addr_gen_checker.sv
cmb_collar_checker.sv
cmb_rom_collar_checker.sv
cmb_reset_seen.sv
cmb_group_checker.sv
cmb_seq_context_checker.sv
cmb_prog_store_checker.sv
cmb_ra_checker.sv
cmb_regs_checker.sv
cmb_sched_checker.sv
cmb_fuse_checker.sv
cmb_diag_checker.sv
cmb_grant_checker.sv
cmb_cover.sv
cmb_cover_tran.sv
cmb_cover_restore.sv
cmb_cover_ecc.sv
