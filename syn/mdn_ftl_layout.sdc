# Medan-FTL layout constraints

# Clock of 533 MHz, in picoseconds
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port budgets of a fifth of the period on each side
set port_budget [expr {$clock_period * 0.2}]
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $port_budget $inputs
set_input_delay -clock clk -min 0 $inputs
set_output_delay -clock clk -max $port_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset budget of a unit. The reset release crosses the top-level tree from the block's
# synchronizer to every unit, so a unit's rst_ni takes a larger share of the period than the
# other ports. The reset tree harness checks the top-level part against the same figure.
set reset_budget 450
if {[llength [get_ports -quiet rst_ni]] > 0 && [llength [get_cells -quiet {u_rst_sync.*}]] == 0} {
  set_input_delay -clock clk -max $reset_budget [get_ports rst_ni]
}

# Raw reset exception. In the whole block the reset port is asynchronous and only enters the reset
# synchronizer, whose output drives every asynchronous reset pin through the built tree, so those
# recovery and removal checks stay timed. A unit laid out alone has no synchronizer, and its reset
# port is timed with the reset budget above.
if {[llength [get_cells -quiet {u_rst_sync.*}]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
