# Scheduler proofs at small sizes
[tasks]
bmc_g2_c2 g2_c2 bmc
bmc_g1_c4 g1_c4 bmc
prove_g2_c2 g2_c2 prove
prove_g1_c4 g1_c4 prove
cover_g2_c2 g2_c2 cover

[options]
bmc: mode bmc
bmc: depth 50
prove: mode prove
prove: timeout 1800
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc

[script]
g2_c2: read_slang -F dv/formal/sched/sched_g2_c2.f --top cmb_sched_formal
g1_c4: read_slang -F dv/formal/sched/sched_g1_c4.f --top cmb_sched_formal
prep -top cmb_sched_formal
# An out-of-range read of a constant table is x; we let it take any value, which only adds behaviour
~cover: flatten
~cover: techmap
~cover: setundef -anyseq

[files]
rtl/pkg ../../../rtl/pkg
rtl/if ../../../rtl/if
rtl/sched ../../../rtl/sched
dv/formal/sched/cfg cfg
dv/formal/sched/sched_g2_c2.f sched_g2_c2.f
dv/formal/sched/sched_g1_c4.f sched_g1_c4.f
dv/formal/sched/cmb_sched_formal.sv cmb_sched_formal.sv
