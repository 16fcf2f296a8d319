# cmb_pnr_top timing constraints, shared by synthesis and layout of the layout
# build. Times are in ps, capacitance in fF (the units of the ASAP7 cells).

set clk_period 2353
set tck_period 20000

# Clocks
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]
set_clock_uncertainty -setup 50 [get_clocks {clk tck}]
set_clock_uncertainty -hold 20 [get_clocks {clk tck}]

# clk and tck come from unrelated sources, so no path between them has a
# meaningful clock relation. The JTAG bridge's request and acknowledge go
# through cmb_sync synchronizers, whose first flops are not timed. Its request
# fields (write, address, write data) are taken on clk without a synchronizer,
# at the earliest on the third clk edge after the TCK edge that raises the
# request, and its answer (error, read data) on tck, at the earliest on the
# third TCK edge after the clk edge that raises the acknowledge. We bound each
# such path to one period of the capturing clock without clock latency, which
# leaves a period for the synchronizer and the skew between the two trees.
# Hold is not checked between the clocks, because each field stays unchanged
# for several periods after it is taken.
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk]
set_max_delay $tck_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -from [get_clocks tck] -to [get_cells -hierarchical *u_req_sync.*]
set_false_path -from [get_clocks clk] -to [get_cells -hierarchical *u_tck_sync.*]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports {clk tck}]]
set_load 2.0 [all_outputs]

# Budgets as shares of the clk period
set host_max  [expr {0.40 * $clk_period}]
set port_min  [expr {0.05 * $clk_period}]
set func_max  [expr {0.35 * $clk_period}]
set func_take [expr {0.45 * $clk_period}]
set macro_max [expr {0.45 * $clk_period}]

# APB, eFuse and status
set host_in  [get_ports {paddr psel penable pwrite pwdata pstrb pprot efuse_rdata}]
set host_out [get_ports {pready prdata pslverr irq repair_ready efuse_addr efuse_rd efuse_pgm efuse_bit}]
set_input_delay  -clock clk -max $host_max $host_in
set_input_delay  -clock clk -min $port_min $host_in
set_output_delay -clock clk -max $host_max $host_out
set_output_delay -clock clk -min $port_min $host_out

# Functional side. The macros sit inside this top, so a request runs from its
# port through the collar's mux to the macro's setup, and read data from the
# macro's clock edge through the collar to func_rd_data, which the functional
# logic takes 45% before the next edge.
set func_in [get_ports {func_rd_en func_rd_addr func_wr_en func_wr_addr func_wr_data func_wr_mask}]
set_input_delay  -clock clk -max $func_max $func_in
set_input_delay  -clock clk -min $port_min $func_in
set_output_delay -clock clk -max $func_take [get_ports func_rd_data]
set_output_delay -clock clk -min $port_min [get_ports func_rd_data]

# Request and grant. The functional logic launches the grant as it launches
# its requests and takes the request 45% before the edge, as it takes read data.
set_input_delay  -clock clk -max $func_max [get_ports mem_grant]
set_input_delay  -clock clk -min $port_min [get_ports mem_grant]
set_output_delay -clock clk -max $func_take [get_ports mem_req]
set_output_delay -clock clk -min $port_min [get_ports mem_req]

# Repair port of the memory with spares, which goes to the macro's repair pins
# outside this top with the budget of the mem_* outputs in cmb.sdc
set repair_out [get_ports {rep_row_en rep_row rep_col_en rep_col_io}]
set_output_delay -clock clk -max $macro_max $repair_out
set_output_delay -clock clk -min $port_min $repair_out

# JTAG. The tester changes TMS and TDI after the falling edge of tck and
# samples TDO on the rising edge; the TAP launches TDO on the falling edge.
set_input_delay  -clock tck -clock_fall -max 5000 [get_ports {tms tdi}]
set_input_delay  -clock tck -clock_fall -min 1000 [get_ports {tms tdi}]
set_output_delay -clock tck -max 5000 [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min 1000 [get_ports {tdo tdo_en}]

# Resets
set_input_delay -clock clk -max $host_max [get_ports rst_n]
set_input_delay -clock clk -min $port_min [get_ports rst_n]
set_input_delay -clock tck -max 5000 [get_ports trst_n]
set_input_delay -clock tck -min 1000 [get_ports trst_n]

# rst_n only reaches the asynchronous clear of cmb_reset_sync, whose two flops
# release the reset in step with clk, so the pin itself is not timed.
set_false_path -from [get_ports rst_n]

# trst_n clears the TAP asynchronously. IEEE 1149.1 has TMS held high around its
# release, which keeps the controller in Test-Logic-Reset whichever tck edge the
# release meets, so its recovery is not timed.
set_false_path -from [get_ports trst_n]
