# Macro positions of the layout build, in a row along the bottom of the core.
# Every macro keeps its pins on its left edge (R0, or MX for the tall one),
# because the router left 437 spacing faults at the pins of a macro that the
# automatic placer had mirrored to face right (MY), and each pin edge faces a
# channel of standard cells.
place_macro -macro_name {g_mem\[2\].u_ram.g_lc.u_macro} -location {7.022 5.28} -orientation R0
place_macro -macro_name {g_mem\[1\].u_ram.g_lb.u_macro} -location {42.407 5.312} -orientation MX
place_macro -macro_name {g_mem\[0\].u_ram.g_la.u_macro} -location {64.872 5.28} -orientation R0
place_macro -macro_name {g_mem\[3\].u_ram.g_ld.u_macro} -location {100.86 5.28} -orientation R0

# The register file sits at a multiple of 48 nm plus 12 in x, so that an M5
# track runs along its pin edge and a via there keeps its M4 inside the 24 nm
# pin. At 100.872 the router took the next track inside instead, and its M4
# patch came 24 nm from one of the macro's 96 nm supply straps, where wide
# metal needs 72 nm.

# Soft placement halos: one site on three sides, and on the pin side 2 um, or
# 6 um for the register file. Its 212 pins on 33.6 um left two pins with
# spacing faults against its own supply stripes under a 2 um halo.
foreach {name pin_side} {
  {g_mem[0].u_ram.g_la.u_macro} 2.0
  {g_mem[1].u_ram.g_lb.u_macro} 2.0
  {g_mem[2].u_ram.g_lc.u_macro} 2.0
  {g_mem[3].u_ram.g_ld.u_macro} 6.0
} {
  set block [ord::get_db_block]
  set inst [$block findInst $name]
  set box [$inst getBBox]
  set left [ord::microns_to_dbu $pin_side]
  set other [ord::microns_to_dbu 0.135]
  set blockage [odb::dbBlockage_create $block [expr {[$box xMin] - $left}] [expr {[$box yMin] - $other}] \
    [expr {[$box xMax] + $other}] [expr {[$box yMax] + $other}] $inst]
  $blockage setSoft
}
