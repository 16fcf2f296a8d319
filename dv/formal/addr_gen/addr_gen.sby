# Address generator proofs at small depths
[tasks]
d4_m1
d4_m2
d5_m1
d6_m2
d7_m1
d8_m2_twist
d8_m4_reverse
d9_m1
d16_m4_scrambled
cover_d6_m2

[options]
~cover_d6_m2: mode prove
cover_d6_m2: mode cover
cover_d6_m2: depth 24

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
