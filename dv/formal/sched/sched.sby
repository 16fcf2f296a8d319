# Scheduler proofs at small sizes. Tasks tagged ci run in make formal, the others in make formal-full.
[tasks]
bmc_g2_c2 free_g2 cut bmc bmc24 full
bmc_g1_c4 free_g1 cut bmc bmc24 full
cover_g2_c2 free_g2 cut cover ci
pdr_g2_c2 account_g2 cut pdr ci
pdr_g1_c4 account_g1 cut pdr ci
prove_g2_c2 account_g2 cut prove ci
prove_g1_c4 account_g1 cut prove ci
budget_g2_c2 account_g2 cut budget ci
budget_g1_c4 account_g1 cut budget ci
plan_bmc_g2_c2 plan bmc bmc32 full

[options]
bmc: mode bmc
bmc24: depth 24
bmc32: depth 32
prove: mode prove
prove: depth 1
budget: mode prove
budget: depth 1
cover: mode cover
pdr: mode prove
cover: depth 26
ci: timeout 480
full: timeout 1800

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
budget: smtbmc yices
cover: smtbmc yices
pdr: abc pdr

[script]
free_g2: read_slang -G ACCOUNT=0 -F dv/formal/sched/sched_free_g2_c2.f --top cmb_sched_formal
free_g1: read_slang -G ACCOUNT=0 -F dv/formal/sched/sched_free_g1_c4.f --top cmb_sched_formal
account_g2: read_slang -G ACCOUNT=1 -F dv/formal/sched/sched_free_g2_c2.f --top cmb_sched_formal
account_g1: read_slang -G ACCOUNT=1 -F dv/formal/sched/sched_free_g1_c4.f --top cmb_sched_formal
plan: read_slang -G ACCOUNT=0 -F dv/formal/sched/sched_g2_c2.f --top cmb_sched_formal
hierarchy -top cmb_sched_formal
# The stand-in check results are undriven nets; each becomes a free value in every cycle
setundef -undriven -anyseq
proc
# The backfill limit only chooses between candidates that all fit, so it is left free
cut: cutpoint cmb_sched_formal/w:u_dut.u_launch.short_now
prep -top cmb_sched_formal
memory_map
opt -fast
flatten
bmc: techmap
# The power account is left to k-induction. Its properties are taken out of the
# pdr tasks, the prove tasks assume everything the pdr tasks prove, and the
# budget tasks take the account as proved and check the budget against it.
select -set account c:a_share_total c:a_stage_two c:a_stage_three c:a_stages_small c:a_launch_small c:a_own_held c:a_free_held c:a_held_bound c:a_form_fits c:a_select_fits
select -set budget c:a_budget c:a_launch_fits
pdr: chformal -remove @account @budget
prove: chformal -remove @budget
prove: chformal -assert -assert2assume c:a_* @account %d
budget: chformal -assert -assert2assume c:a_* @budget %d
pdr: techmap
# An out-of-range read of a constant table is x; we let it take any value, which only adds behaviour
setundef -anyseq

[files]
rtl/pkg ../../../rtl/pkg
rtl/if ../../../rtl/if
rtl/sched ../../../rtl/sched
dv/formal/sched/cfg cfg
dv/formal/sched/sched_g2_c2.f sched_g2_c2.f
dv/formal/sched/sched_free_g2_c2.f sched_free_g2_c2.f
dv/formal/sched/sched_free_g1_c4.f sched_free_g1_c4.f
dv/formal/sched/cmb_sched_plan_free.sv cmb_sched_plan_free.sv
dv/formal/sched/cmb_sched_formal.sv cmb_sched_formal.sv
