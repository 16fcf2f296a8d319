# Redundancy analysis proofs at small types, unbounded by k-induction with the harness's helper invariants
[tasks]
prove_ta ta ci
prove_tb tb ci quick
prove_tc tc ci quick

[options]
mode prove
# The depth is 2 because the checks of the result sit in a clocked block and see the state one step late
depth 2
ci: timeout 480

[engines]
smtbmc yices

[script]
ta: read_slang -G TYPE=5 -G HELPERS=1 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
tb: read_slang -G TYPE=6 -G HELPERS=1 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
tc: read_slang -G TYPE=7 -G HELPERS=1 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
prep -top cmb_ra_formal

[files]
../../../rtl/pkg/cmb_pkg.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
cmb_ra_formal.sv
