# Constraints for timing one unit alone, outside cmb_top. Times are in ps.

set clk_period 2353
set tck_period 20000

# Clocks that the unit has
set clock_ports {}
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clock_ports clk
}
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  lappend clock_ports tck
}
# A unit without a clock of its own is timed port to port on a virtual clk
if {[llength $clock_ports] == 0} {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Every port below gets delays on both clocks, which gives paths between the
# clocks no meaning in a unit run, so none is timed here. The builds' own
# constraints bound the JTAG bridge's crossings.
if {[llength $clock_ports] == 2} {
  set_clock_groups -asynchronous -name cmb_async -group [get_clocks clk] -group [get_clocks tck]
}

# Neighbouring units register what they send and what they take, so every
# port is given 30% of the period on the far side. A path straight through
# the unit keeps 40% of the period.
set unit_inputs  [delete_from_list [all_inputs] [get_ports $clock_ports]]
set unit_outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 $unit_outputs
foreach clock [all_clocks] {
  set period [get_property $clock period]
  set_input_delay  -clock $clock -max [expr {0.30 * $period}] -add_delay $unit_inputs
  set_input_delay  -clock $clock -min [expr {0.05 * $period}] -add_delay $unit_inputs
  set_output_delay -clock $clock -max [expr {0.30 * $period}] -add_delay $unit_outputs
  set_output_delay -clock $clock -min [expr {0.05 * $period}] -add_delay $unit_outputs
}
