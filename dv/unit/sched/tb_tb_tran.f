+incdir+.
../../../rtl/pkg/cmb_pkg.sv
../../../rtl/cfg/tb_tran/cmb_cfg_pkg.sv
../../../rtl/if/cmb_ctrl_if.sv
../../../rtl/if/cmb_prog_if.sv
../../../rtl/if/cmb_launch_if.sv
../../../rtl/sched/cmb_prog_pattern.sv
../../../rtl/sched/cmb_prog_check.sv
../../../rtl/sched/cmb_sched_plan.sv
../../../rtl/sched/cmb_sched_launch.sv
../../../rtl/sched/cmb_scheduler.sv
../../checkers/cmb_sched_checker.sv
tb_sched.sv
