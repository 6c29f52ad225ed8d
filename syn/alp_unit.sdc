# Core clock, 400 MHz
create_clock -name clk -period 2500 [get_ports clk]

# Hold is checked with 20 ps of uncertainty in place of the 100 ps of setup.
# Cycle-to-cycle jitter and the skew of a clock tree not yet built make up
# the setup figure. Hold compares launch and capture on one edge, so jitter
# cancels, and after the clock tree is built the real skew is timed, which
# leaves only on-chip variation of the tree for the hold margin.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The flops across every port sit on the same clock tree, so port paths
# start and end at the same latency as the flops inside. An ideal latency
# keeps synthesis from crediting port paths with the delay of the tree.
set_clock_latency 0 [get_clocks clk]

# Unit borders
# A path that crosses a border starts in one unit and ends in the next, in
# one period. The driving unit times its side against the output delay and
# the receiving unit against the input delay, so the two maximum delays
# must add up to at least the period. At 1,250 ps each, either side has
# 1,150 ps after the uncertainty, and 1,150 + 1,150 + 100 of uncertainty
# leaves 100 ps for the wire at the top level. A path that runs through a unit from an
# input to an output has no budget and fails here, so it must be
# registered in the unit.
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 1250 -clock clk $unit_inputs
set_output_delay -max 1250 -clock clk [all_outputs]

# The minimum delays meet at the border too. A driving unit holds its
# outputs until 30 ps and the hold uncertainty after the edge, and the
# receiving unit counts on no change before 50 ps.
set_input_delay -min 50 -clock clk $unit_inputs
set_output_delay -min -30 -clock clk [all_outputs]

# Reset
# The reset's delays only complete the constraints, because its paths are
# timed as false below. The asynchronous reset is timed after the reset
# tree is built, because it is unbuffered before placement.
set_input_delay -max 1250 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
