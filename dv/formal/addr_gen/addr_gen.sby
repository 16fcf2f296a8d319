# Address generator proofs at small depths. Tasks tagged ci run in make formal, quick ones in make test.
[tasks]
d4_m1 ci quick
d4_m2 ci quick
d5_m1 ci quick
d6_m2 ci quick
d7_m1 ci quick
d8_m2_twist ci quick
d8_m4_reverse ci quick
d9_m1 ci quick
d16_m4_scrambled full
cover_d6_m2 ci quick

[options]
~cover_d6_m2: mode prove
cover_d6_m2: mode cover
cover_d6_m2: depth 24
ci: timeout 480
full: timeout 1800

[engines]
~cover_d6_m2: abc pdr
cover_d6_m2: smtbmc

[script]
d4_m1: read_slang -G DEPTH=4 -G MUX=1 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d4_m2: read_slang -G DEPTH=4 -G MUX=2 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d5_m1: read_slang -G DEPTH=5 -G MUX=1 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d6_m2: read_slang -G DEPTH=6 -G MUX=2 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
cover_d6_m2: read_slang -G DEPTH=6 -G MUX=2 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d7_m1: read_slang -G DEPTH=7 -G MUX=1 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d8_m2_twist: read_slang -G DEPTH=8 -G MUX=2 -G ROW_TWIST=1 -G COL_REVERSE=1 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d8_m4_reverse: read_slang -G DEPTH=8 -G MUX=4 -G ROW_TWIST=0 -G COL_REVERSE=1 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d9_m1: read_slang -G DEPTH=9 -G MUX=1 -G ROW_TWIST=0 -G COL_REVERSE=0 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
d16_m4_scrambled: read_slang -G DEPTH=16 -G MUX=4 -G ROW_TWIST=1 -G COL_REVERSE=1 --top cmb_addr_gen_formal cmb_pkg.sv cmb_addr_gen.sv cmb_addr_gen_formal.sv
prep -top cmb_addr_gen_formal

[files]
../../../rtl/pkg/cmb_pkg.sv
../../../rtl/collar/cmb_addr_gen.sv
cmb_addr_gen_formal.sv
