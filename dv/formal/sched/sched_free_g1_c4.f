../../../rtl/pkg/cmb_pkg.sv
cfg/g1_c4/cmb_cfg_pkg.sv
../../../rtl/if/cmb_ctrl_if.sv
../../../rtl/if/cmb_prog_if.sv
../../../rtl/if/cmb_launch_if.sv
cmb_sched_plan_free.sv
../../../rtl/sched/cmb_sched_launch.sv
../../../rtl/sched/cmb_scheduler.sv
cmb_sched_formal.sv
