../../../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv
../../../rtl/if/cmb_prog_if.sv
../../../rtl/group/cmb_seq_pkg.sv
../../../rtl/group/cmb_seq_walker.sv
../../../rtl/group/cmb_seq_grant.sv
../../../rtl/group/cmb_seq_restore.sv
../../../rtl/group/cmb_seq_context.sv
../../../rtl/group/cmb_group_seq.sv
../../checkers/cmb_reset_seen.sv
../../checkers/cmb_seq_context_checker.sv
../../checkers/cmb_group_checker.sv
../../checkers/cmb_cover_restore.sv
tb_seq_transparent.sv
