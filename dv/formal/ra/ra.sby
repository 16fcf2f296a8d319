# Redundancy analysis checks at small types, bounded at 13 (ta), 16 (tb) and 24 (tc) cycles
[tasks]
bmc_ta ta bmc ci quick
bmc_tb tb bmc ci
bmc_tc tc bmc ci

[options]
bmc: mode bmc
bmc_ta: depth 13
bmc_tb: depth 16
bmc_tc: depth 24

ci: timeout 480

[engines]
bmc: abc bmc3

[script]
ta: read_slang -G TYPE=5 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
tb: read_slang -G TYPE=6 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
tc: read_slang -G TYPE=7 --top cmb_ra_formal cmb_pkg.sv cmb_ra_pick.sv cmb_ra_sub.sv cmb_ra.sv cmb_ra_formal.sv
prep -top cmb_ra_formal

[files]
../../../rtl/pkg/cmb_pkg.sv
../../../rtl/ra/cmb_ra_pick.sv
../../../rtl/ra/cmb_ra_sub.sv
../../../rtl/ra/cmb_ra.sv
cmb_ra_formal.sv
