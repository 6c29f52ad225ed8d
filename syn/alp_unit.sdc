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
# leaves 100 ps for the wire at the top level. A path that runs through a
# unit from one border to another has no budget and fails here, so it must
# be registered in the unit.
#
# A unit port that carries the name of a top-level port is wired to it, and
# its other side is outside the subsystem. It keeps the top level's budget
# of a fifth of the period, the same as in the top-level constraints.
set top_level_names {
    rn_in_valid rn_in_tid rn_in_slot_valid rn_in_dst_valid rn_in_dst_fp
    rn_in_dst_lreg rn_in_src_valid rn_in_src_fp rn_in_src_lreg rn_in_move
    rn_in_zero rn_in_branch rn_in_ready rn_out_valid rn_out_tid
    rn_out_slot_valid rn_out_src_tag rn_out_src_ready rn_out_dst_valid
    rn_out_dst_tag rn_out_prev_tag rn_out_elim rn_out_ckpt_valid
    rn_out_ckpt_id rn_out_credit op_int_valid op_int_tid op_int_retry
    op_int_opnd_valid op_int_tag op_int_hint op_int_replay
    op_int_data_valid op_int_data op_fp_valid op_fp_tid op_fp_retry
    op_fp_opnd_valid op_fp_tag op_fp_hint op_fp_replay op_fp_data_valid
    op_fp_data wb_int_valid wb_int_tag wb_int_data wb_int_ready
    wb_fp_valid wb_fp_tag wb_fp_data wb_fp_ready rl_valid rl_commit
    rl_tid rl_fp rl_lreg rl_tag rl_prev_tag redir_valid redir_kind
    redir_ckpt br_valid br_ckpt lm_stall pw_int_switch_en
    pw_int_switch_ack pw_int_iso pw_int_ret pw_fp_switch_en
    pw_fp_switch_ack pw_fp_iso pw_fp_ret PSEL PENABLE PWRITE PADDR PWDATA
    PSTRB PPROT PRDATA PREADY PSLVERR irq
}
set outer_ports [get_ports -quiet $top_level_names]
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set inner_inputs [delete_from_list $unit_inputs $outer_ports]
set outer_inputs [delete_from_list $unit_inputs $inner_inputs]
set inner_outputs [delete_from_list [all_outputs] $outer_ports]
set outer_outputs [delete_from_list [all_outputs] $inner_outputs]

set_input_delay -max 1250 -clock clk $inner_inputs
set_output_delay -max 1250 -clock clk $inner_outputs
set_input_delay -max 500 -clock clk $outer_inputs
set_output_delay -max 500 -clock clk $outer_outputs

# The minimum delays meet at the border too. A driving unit holds its
# outputs until 30 ps and the hold uncertainty after the edge, and the
# receiving unit counts on no change before 50 ps.
set_input_delay -min 50 -clock clk $unit_inputs
set_output_delay -min -30 -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]

# Reset
# The reset's delays only complete the constraints, because its paths are
# timed as false below. The asynchronous reset is timed after the reset
# tree is built, because it is unbuffered before placement.
set_input_delay -max 1250 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# A power switch acknowledge comes from the switch chain with no timing
# relation to the clock. The bank power manager takes it through a two-flop
# synchronizer.
set_false_path -from [get_ports -quiet {pw_int_switch_ack* pw_fp_switch_ack*}]
