cmb_types.c
cmb_prog.c
cmb_walk.c
cmb_bg.c
cmb_fault.c
cmb_predict.c
cmb_log.c
cmb_sched.c
cmb_fuse.c
cmb_ra.c
cmb_fsim.c
cmb_ecc.c
