if/cmb_reg_if.sv
if/cmb_ctrl_if.sv
if/cmb_prog_if.sv
if/cmb_prog_host_if.sv
if/cmb_launch_if.sv
if/cmb_op_if.sv
if/cmb_rb_if.sv
if/cmb_mem_if.sv
if/cmb_fail_if.sv
if/cmb_log_if.sv
if/cmb_chain_if.sv
if/cmb_fuse_if.sv
if/cmb_diag_if.sv
lib/cmb_sync.sv
lib/cmb_reset_sync.sv
access/cmb_tap.sv
access/cmb_jtag_bridge.sv
access/cmb_apb_slave.sv
access/cmb_regs_pkg.sv
access/cmb_regs_decode.sv
access/cmb_reg_arbiter.sv
access/cmb_results_window.sv
access/cmb_regs_snapshot.sv
access/cmb_period_timer.sv
access/cmb_regs_control.sv
access/cmb_regs.sv
prog/cmb_prog_rom.sv
prog/cmb_prog_store.sv
sched/cmb_prog_pattern.sv
sched/cmb_prog_check.sv
sched/cmb_sched_plan.sv
sched/cmb_sched_launch.sv
sched/cmb_scheduler.sv
ra/cmb_ra_pick.sv
ra/cmb_ra_sub.sv
ra/cmb_ra.sv
ra/cmb_repair_reg.sv
collar/cmb_addr_gen.sv
collar/cmb_bg_gen.sv
collar/cmb_compare.sv
diag/cmb_fail_fifo.sv
collar/cmb_collar_front.sv
collar/cmb_expect_gen.sv
collar/cmb_tran_path.sv
collar/cmb_grant_ctl.sv
collar/cmb_collar_repair.sv
collar/cmb_collar_ecc.sv
collar/cmb_collar.sv
collar/cmb_misr.sv
collar/cmb_rom_collar.sv
fuse/cmb_chain_seg.sv
fuse/cmb_fuse_pkg.sv
fuse/cmb_fuse_walk.sv
fuse/cmb_fuse_ctrl.sv
diag/cmb_rr_arbiter.sv
diag/cmb_fail_collect.sv
group/cmb_seq_pkg.sv
group/cmb_seq_walker.sv
group/cmb_seq_grant.sv
group/cmb_seq_restore.sv
group/cmb_seq_context.sv
group/cmb_group_seq.sv
group/cmb_group.sv
diag/cmb_diag_log.sv
top/cmb_top.sv
