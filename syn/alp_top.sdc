# Core clock, 400 MHz
create_clock -name clk -period 2500 [get_ports clk]

# Hold is checked with 20 ps of uncertainty in place of the 100 ps of setup.
# Cycle-to-cycle jitter and the skew of a clock tree not yet built make up
# the setup figure. Hold compares launch and capture on one edge, so jitter
# cancels, and after the clock tree is built the real skew is timed, which
# leaves only on-chip variation of the tree for the hold margin.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from the clock edge at the clock pin, and synthesis
# takes every flop at that edge. From clock tree synthesis on, the layout
# times each flop at its latency in the built tree, so an input path gains
# its capture flop's latency and an output path loses its launch flop's.
set_clock_latency 0 [get_clocks clk]

# Port groups
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set switch_acks [get_ports {pw_int_switch_ack* pw_fp_switch_ack*}]

# Input delays
# The SoC releases the reset from a flop on the core clock, so its release
# has the budget of a data input. The layout times recovery and removal
# against these delays.
set_input_delay -max 500 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]

# The decode, issue, execution and commit blocks launch from their own flops
# on the core clock, with a fifth of the period on their side of the border.
# The earliest change is a flop's clock-to-output delay.
set_input_delay -max 500 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs

# Output delays
# Receivers take a fifth of the period before their flops. The minimum
# delay is negative by a receiving flop's hold time and the skew between
# blocks, so outputs must not change within 30 ps of the edge.
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min -30 -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Timing exceptions
# The reset is cut for synthesis and placement, because its net has no
# buffer tree before placement. The layout takes the cut back before clock
# tree synthesis (syn/pnr_reset.tcl), and repairs and reports the reset's
# recovery and removal at every flop against the built clock tree.
set_false_path -from [get_ports rst_n]

# A power switch acknowledge comes from the switch chain with no timing
# relation to the clock. The bank power manager takes it through a two-flop
# synchronizer, and the array model reads it only in simulation.
set_false_path -from $switch_acks
