# Medan-FTL constraints

# Clock of 533 MHz, in picoseconds
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port budgets of a fifth of the period on each side
set port_budget [expr {$clock_period * 0.2}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max $port_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $port_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Reset exception. The reset net reaches every register unbuffered until placement builds its
# tree, so only data pins are timed here. The layout times recovery and removal in two parts: each
# unit from its rst_ni pin within the port budget, and the reset tree harness from the
# synchronizer to every unit's rst_ni pin within the same budget.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
