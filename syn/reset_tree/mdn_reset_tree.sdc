# Top-level reset tree constraints

# Clock of the block, in picoseconds
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk_i]

# Reset budget of a unit. Each unit is laid out with its rst_ni arriving at most 450 ps after the
# clock edge and at the earliest with it, so the tree from the synchronizer to every unit pin must
# stay inside that window.
set reset_budget 450
set unit_pins [get_ports unit_rst_no*]
set_output_delay -clock clk -max [expr {$clock_period - $reset_budget}] $unit_pins
set_output_delay -clock clk -min 0 $unit_pins

# Skew between the synchronizer's clock pin and a unit's clk_i pin, which the top-level clock tree
# must keep within this figure. It shortens the window at both ends.
set_clock_uncertainty 50 [get_clocks clk]

# Raw reset exception. The raw port only enters the synchronizer, whose release is asynchronous by
# design, and its assertion reaches the units without a clock.
set_input_delay -clock clk 0 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
