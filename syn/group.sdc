# Constraints for one cmb_group timed alone as part of the chip. Times are in ps.

set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2.0 [all_outputs]

set port_min  [expr {0.05 * $clk_period}]
set unit_max  [expr {0.30 * $clk_period}]
set func_max  [expr {0.35 * $clk_period}]
set func_take [expr {0.45 * $clk_period}]
set macro_max [expr {0.45 * $clk_period}]
set reset_max [expr {0.10 * $clk_period}]

# The func_* and mem_* ports go straight to the chip's own ports, so they get
# the budgets of cmb.sdc. The functional requests keep 20% of the period for
# the collar's mux and the read data 10% for the feed-through.
set func_in   [get_ports {func_rd_en func_rd_addr func_wr_en func_wr_addr func_wr_data func_wr_mask}]
set func_out  [get_ports func_rd_data]
set macro_in  [get_ports mem_rd_data]
set macro_out [get_ports {mem_test mem_rd_en mem_rd_addr mem_wr_en mem_wr_addr mem_wr_data mem_wr_mask
                          mem_rep_row_en mem_rep_row mem_rep_col_en mem_rep_col_io}]
set_input_delay  -clock clk -max $func_max $func_in
set_input_delay  -clock clk -min $port_min $func_in
set_output_delay -clock clk -max $func_take $func_out
set_output_delay -clock clk -min $port_min $func_out
set_input_delay  -clock clk -max $macro_max $macro_in
set_input_delay  -clock clk -min $port_min $macro_in
set_output_delay -clock clk -max $macro_max $macro_out
set_output_delay -clock clk -min $port_min $macro_out

# Request and grant. The functional logic launches the grant as it launches
# its requests and takes the request 45% before the edge, as it takes read data.
set_input_delay  -clock clk -max $func_max [get_ports mem_grant]
set_input_delay  -clock clk -min $port_min [get_ports mem_grant]
set_output_delay -clock clk -max $func_take [get_ports mem_req]
set_output_delay -clock clk -min $port_min [get_ports mem_req]

# The scheduler, program store, fail log, fuse chain and reset synchronizer
# register what they send to a group and what they take from it, so the other
# ports get 30% of the period on the far side, as in unit.sdc.
set unit_in  [delete_from_list [all_inputs] [concat [get_ports {clk rst_n mem_grant}] $func_in $macro_in]]
set unit_out [delete_from_list [all_outputs] [concat [get_ports mem_req] $func_out $macro_out]]
set_input_delay  -clock clk -max $unit_max $unit_in
set_input_delay  -clock clk -min $port_min $unit_in
set_output_delay -clock clk -max $unit_max $unit_out
set_output_delay -clock clk -min $port_min $unit_out

# In the chip rst_n is sys_rst_n, launched by the second flop of
# cmb_reset_sync. The top level adds only the buffers to the groups and the
# central units, so the port gets 10% of the period where unit.sdc gives 30%.
set_input_delay -clock clk -max $reset_max [get_ports rst_n]
set_input_delay -clock clk -min $port_min [get_ports rst_n]
