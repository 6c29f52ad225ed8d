# Core clock, 400 MHz
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# The flops across every port sit on the same clock tree, so port paths
# start and end at the same latency as the flops inside. An ideal latency
# keeps synthesis from crediting port paths with the delay of the tree.
set_clock_latency 0 [get_clocks clk]

# Unit ports, a fifth of the period on each side of a unit border
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 500 -clock clk $unit_inputs
set_input_delay -min 50 -clock clk $unit_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Asynchronous reset is timed after the reset tree is built
set_false_path -from [get_ports rst_n]
