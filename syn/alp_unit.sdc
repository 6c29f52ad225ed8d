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

# Unit borders
# A path that crosses a border starts in one unit and ends in the next, in
# one period. Each net between two units has a split time t. The driving
# unit has an output delay of the period less t and the receiving unit an
# input delay of t, so the two sides add up to the period on every border.
# Every net between units leaves a flop of its driver or ends in flops of
# its receivers, so the split is set by rule: a net that leaves a flop gets
# t = 700 ps (clock tree, clock to output, the wire and port buffers) and a
# net that ends in flops gets t = 2150 ps (port buffers, an enable or reset
# select and the setup time). A net that does both keeps the default of
# half the period. The border check (make pnr-borders) judges each net from
# the worst path through every unit input in a synthesis of the top level
# with the units kept, and checks that both sides of every net take the
# same t.
set period 2500
set default_split 1250
set from_flop_split 700
set to_flop_split 2150

# Ports of nets that leave a flop of the driving unit, per unit
set from_flop {
    alp_alloc {wb_ready ck_thread_live rn_pick_tid al_held_tag al_count al_free_valid al_free_tag al_offer_bank al_gate_cap al_bank_spare al_written al_held_bank al_short al_err_underflow al_err_wfree rn_alloc_valid rn_alloc_tag rn_alloc_tid rn_share_valid rn_share_tag pm_bank_on pm_bank_waking al_bank_live al_bank_awaiting}
    alp_rename {wb_int_ready wb_fp_ready ck_thread_live rn_pick_tid al_int_held_tag al_fp_held_tag al_int_written al_fp_written rn_alloc_tid rn_int_alloc_valid rn_int_alloc_tag rn_fp_alloc_valid rn_fp_alloc_tag rn_int_share_valid rn_int_share_tag rn_fp_share_valid rn_fp_share_tag rn_int_use_valid rn_int_use_tag rn_fp_use_valid rn_fp_use_tag rn_ck_write rn_ck_write_id rn_ck_write_tid rn_err_credit rn_err_proto al_int_count al_fp_count ck_avail_valid ck_avail_more ck_avail_id ck_restore_valid ck_restore_map ck_walk_busy ck_walk_valid ck_walk_step ck_walk_tag cs_move_en cs_zero_en}
    alp_ckpt {ck_thread_live rn_ck_tid ck_avail_valid ck_avail_more ck_avail_id ck_restore_valid ck_restore_map ck_walk_busy ck_walk_valid ck_walk_step ck_walk_tag ck_free_count ck_err rn_ck_write rn_ck_write_id rn_ck_write_tid}
    alp_csr {cs_move_en cs_zero_en cs_rc_int_en cs_rc_fp_en cs_gate_en cs_gate_delay cs_gate_headroom cs_int_floor cs_fp_floor cs_int_floor_lm cs_fp_floor_lm cs_ret_en cs_ret_idle cs_err_set rc_int_err_fill rc_fp_err_fill ck_free_count pm_int_bank_state pm_fp_bank_state}
    alp_pwrmgr {wb_int_ready wb_fp_ready pm_int_bank_offer pm_fp_bank_offer pm_int_bank_waking pm_fp_bank_waking pm_int_bank_wr_ok pm_fp_bank_wr_ok pm_int_bank_closing pm_fp_bank_closing pm_int_bank_rd_ok pm_fp_bank_rd_ok pm_int_bank_on pm_fp_bank_on pm_int_bank_state pm_fp_bank_state al_int_offer_bank al_fp_offer_bank al_int_gate_cap al_fp_gate_cap al_int_held_bank al_fp_held_bank al_int_short al_fp_short al_int_bank_live al_fp_bank_live al_int_bank_awaiting al_fp_bank_awaiting wb_int_wb1_valid wb_int_wb1_tag wb_fp_wb1_valid wb_fp_wb1_tag ra_int_rd_en ra_fp_rd_en ra_int_bank_req ra_fp_bank_req cs_gate_en cs_gate_delay cs_gate_headroom cs_ret_en cs_ret_idle al_int_bank_spare al_fp_bank_spare cs_int_floor cs_fp_floor cs_int_floor_lm cs_fp_floor_lm rn_int_alloc_valid rn_int_alloc_tag rn_fp_alloc_valid rn_fp_alloc_tag pw_int_iso pw_fp_iso}
    alp_regfile {ra_rd_en ra_rd_entry ra_opnd_sel ra_fill_sel pm_bank_on pm_iso}
    alp_wbuf {wb_wb1_valid wb_wb1_tag wb_wb1_data al_free_valid al_free_tag pm_bank_wr_ok pm_bank_closing al_bank_awaiting wb_ready}
    alp_rcache {ck_thread_live cs_rc_en ra_served_valid ra_served_tag ra_served_cache ra_fill_valid ra_fill_tag ra_fill_tid ra_fill_first wb_wb1_valid wb_wb1_tag wb_wb1_data rn_use_valid rn_use_tag rn_alloc_valid rn_alloc_tag al_free_valid al_free_tag rc_err_fill}
    alp_rdarb {wb_ready ck_thread_live ra_rd_en ra_rd_entry ra_opnd_sel ra_fill_sel ra_bank_req ra_served_valid ra_served_tag ra_served_cache ra_fill_valid ra_fill_tag ra_fill_tid ra_fill_first ra_err_novalue al_written al_free_valid al_free_tag pm_bank_rd_ok wb_wb1_valid wb_wb1_tag wb_wb1_data}
}

# Ports of nets that end in flops of every receiving unit, per unit. The
# register file's write ports end in its write register, and its bank clock
# enables in the latch of the bank clock gate. The bank values that the
# register file selects for the operands and the FP fills end in the read
# arbiter's R2 registers and the cache's fill registers. The allocator's
# offer tags (al_cand_tag) are left open at the top level, since rename reads
# the allocator's hold register. Inside the allocator the same net ends in
# that register, and the class keeps the allocator's own run from giving
# the tags the default of half the period.
set to_flop {
    alp_alloc {al_cand_tag al_group_cap}
    alp_rename {rn_ck_write_map rn_ev_uops rn_ev_stall}
    alp_ckpt {rn_ck_write_map}
    alp_csr {cs_ev_count}
    alp_pwrmgr {pm_int_bank_clk_en pm_fp_bank_clk_en pm_ev_gated_int pm_ev_gated_fp pm_ev_ret_int pm_ev_ret_fp pm_ev_wake al_int_group_cap al_fp_group_cap wb_int_wr_en wb_fp_wr_en wb_int_bank_req wb_fp_bank_req}
    alp_regfile {wb_wr_en wb_wr_entry wb_wr_data pm_bank_clk_en rf_opnd_data rf_fill_data}
    alp_wbuf {wb_wr_en wb_wr_entry wb_wr_data wb_bank_req}
    alp_rcache {ra_fill_data}
    alp_rdarb {rf_opnd_data ra_ev_req ra_ev_array ra_ev_bypass ra_ev_cache ra_ev_queue ra_ev_replay}
}

# BORDER EXCEPTIONS
# Two chains run logic in more than one unit by design, and only their nets
# may break the border rule. Each of their ports takes a split row below.
#
# The R0 operand chain: the operand tag from the issue side is looked up in
# the register cache and the write queue, and their hits steer the read
# arbiter's grant in the same cycle.
set operand_chain {
    alp_rdarb {ra_rc_tag ra_wq_tag rc_hit rc_data wb_wq_hit wb_wq_data}
    alp_rcache {ra_rc_tag rc_hit rc_data}
    alp_wbuf {ra_wq_tag wb_wq_hit wb_wq_data}
}

# The RN1 offer and take handshake: the allocators offer candidates for the
# group in RN1, rename decides its stall from the offer valid bits, and the
# take and the checkpoint reserve end in the allocators' hold flops and the
# checkpoint unit's live flops in the same cycle. Full-rate rename needs the
# whole loop in one cycle, because a registered take would offer a
# candidate twice or withhold every offer for a cycle.
set offer_take {
    alp_alloc {rn_pick_valid rn_pick_need rn_pick_take al_cand_valid}
    alp_rename {rn_pick_valid rn_pick_int_need rn_pick_fp_need rn_pick_take al_int_cand_valid al_fp_cand_valid rn_ck_reserve}
    alp_ckpt {rn_ck_reserve}
}

# unit, port, t in ps, reason
set border_split {
    alp_rdarb ra_rc_tag 800 {operand tag from the top-level port, wired straight through to the cache lookup}
    alp_rcache ra_rc_tag 800 {operand tag of the read arbiter, wired straight through from the top-level port}
    alp_rdarb ra_wq_tag 850 {operand tag from the top-level port, wired straight through to the queue lookup}
    alp_wbuf ra_wq_tag 850 {operand tag of the read arbiter, wired straight through from the top-level port}
    alp_rcache rc_hit 1450 {cache lookup from the operand tag, the longest step of the chain, then the grant}
    alp_rdarb rc_hit 1450 {cache lookup from the operand tag, then the grant}
    alp_rcache rc_data 2000 {cache lookup from the operand tag, ends in the read arbiter's R1 data flops after a four-way select}
    alp_rdarb rc_data 2000 {ends in the R1 data flops after a four-way select}
    alp_wbuf wb_wq_hit 1400 {queue lookup from the operand tag, then the grant}
    alp_rdarb wb_wq_hit 1400 {queue lookup from the operand tag, then the grant}
    alp_wbuf wb_wq_data 2000 {queue lookup from the operand tag, ends in the read arbiter's R1 data flops after a four-way select}
    alp_rdarb wb_wq_data 2000 {ends in the R1 data flops after a four-way select}

    alp_rename rn_pick_valid 800 {RN1 valid after rename's flops through a few gates, then the allocator's offer valid}
    alp_alloc rn_pick_valid 800 {RN1 valid of rename through a few gates, gates the offer valid}
    alp_alloc al_cand_valid 1350 {offer valid from the bank states through the picker's bank order, then rename's stall}
    alp_rename al_int_cand_valid 1350 {offer valid of the allocator, then the RN1 stall to the pick take and reservation}
    alp_rename al_fp_cand_valid 1350 {offer valid of the allocator, then the RN1 stall to the pick take and reservation}
    alp_rename rn_pick_int_need 1350 {RN1 candidate need after rename's flops and the zero idiom enable, then the allocator's shortfall flops}
    alp_rename rn_pick_fp_need 1350 {RN1 candidate need after rename's flops and the zero idiom enable, then the allocator's shortfall flops}
    alp_alloc rn_pick_need 1350 {RN1 candidate need of rename, less the offer size, ends in the shortfall flops}
    alp_rename rn_pick_take 1750 {RN1 stall from the allocator's offer valid bits, ends in the allocator's hold flops through a select}
    alp_alloc rn_pick_take 1750 {RN1 stall of rename, ends in the hold flops through a select}
    alp_rename rn_ck_reserve 1800 {RN1 stall from the offer valid bits, ends in the checkpoint live and age flops after the reservation decode}
    alp_ckpt rn_ck_reserve 1800 {RN1 stall of rename, ends in the live and age flops after the reservation decode}
}

# Unit ports wired to a top-level port under another name, per unit. Their
# other side is outside the subsystem, so they keep the top-level budget like
# the ports named below.
set top_level_aliases {
    alp_wbuf {wb_valid wb_tag wb_data wb_ready}
    alp_rdarb {op_valid op_tid op_retry op_opnd_valid op_tag op_hint op_replay op_data_valid op_data wb_valid wb_acc_tag}
    alp_alloc {wb_valid wb_acc_tag}
    alp_rcache {wb_tag}
    alp_rename {wb_int_acc_tag wb_fp_acc_tag}
    alp_regfile {pm_switch_ack}
}

# A unit port that carries the name of a top-level port is wired to it. Such
# ports and the aliases above have a fifth of the period outside the
# subsystem, the same as in the top-level constraints. A net between units
# that also reaches a top-level output takes its border split on both sides.
# The driving unit then meets the tighter of the two output delays, and the
# receiving unit gets the split as its input delay.
set top_level_delay 500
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

# Current unit: the layout flow names it, synthesis takes the linked design
if {[info exists ::env(DESIGN_NAME)]} {
    set unit $::env(DESIGN_NAME)
} else {
    set unit [get_name [current_design]]
}

set unit_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set outer_names $top_level_names
set outer_ports [get_ports -quiet $top_level_names]
foreach {alias_unit alias_ports} $top_level_aliases {
    if {$alias_unit eq $unit} {
        set outer_names [concat $outer_names $alias_ports]
        set outer_ports [concat $outer_ports [get_ports $alias_ports]]
    }
}
set inner_inputs [delete_from_list $unit_inputs $outer_ports]
set outer_inputs [delete_from_list $unit_inputs $inner_inputs]
set inner_outputs [delete_from_list [all_outputs] $outer_ports]
set outer_outputs [delete_from_list [all_outputs] $inner_outputs]

set_input_delay -max $default_split -clock clk $inner_inputs
set_output_delay -max [expr {$period - $default_split}] -clock clk $inner_outputs
set_input_delay -max $top_level_delay -clock clk $outer_inputs
set_output_delay -max $top_level_delay -clock clk $outer_outputs

# Split times of this unit replace the default on their ports. A listed
# port that this unit does not have is passed over here, and the border
# check reports it.
set unit_split [dict create]
foreach {table_name split_time} [list from_flop $from_flop_split to_flop $to_flop_split] {
    foreach {list_unit list_ports} [set $table_name] {
        if {$list_unit eq $unit} {
            foreach port_name $list_ports {
                dict set unit_split $port_name $split_time
            }
        }
    }
}
foreach line [split [string trim $border_split] "\n"] {
    lassign $line split_unit split_port split_time
    if {$split_unit eq $unit} {
        dict set unit_split $split_port $split_time
    }
}
dict for {port_name split_time} $unit_split {
    set port [get_ports -quiet $port_name]
    if {[llength $port] == 0} {
        continue
    }
    if {[get_property [lindex $port 0] direction] eq "input"} {
        set_input_delay -max $split_time -clock clk $port
    } else {
        set output_delay [expr {$period - $split_time}]
        if {$port_name in $outer_names && $output_delay < $top_level_delay} {
            set output_delay $top_level_delay
        }
        set_output_delay -max $output_delay -clock clk $port
    }
}

# The minimum delays meet at the border too. Each net has a hold time m: the
# driving unit holds its output until m after the edge (an output minimum
# delay of the hold uncertainty less m) and the receiving unit counts on no
# change before m (an input minimum delay of m). Every border takes the
# default of 50 ps. The register file writes its banks from its own write
# register on the ungated clock, so the late clock of the bank-gated array
# flops is met inside the unit and needs no border hold time. A row of the
# table below sets another m for one port, with its reason.
set hold_uncertainty 20
set default_hold_time 50

# unit, port, m in ps, reason
set border_hold {
}

set_input_delay -min $default_hold_time -clock clk $unit_inputs
set_output_delay -min [expr {$hold_uncertainty - $default_hold_time}] -clock clk [all_outputs]
foreach line [split [string trim $border_hold] "\n"] {
    lassign $line hold_unit hold_port hold_time
    if {$hold_unit ne $unit} {
        continue
    }
    set port [get_ports -quiet $hold_port]
    if {[llength $port] == 0} {
        continue
    }
    if {[get_property [lindex $port 0] direction] eq "input"} {
        set_input_delay -min $hold_time -clock clk $port
    } else {
        set_output_delay -min [expr {$hold_uncertainty - $hold_time}] -clock clk $port
    }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]

# Reset
# The reset is released on the core clock and takes the default split. It
# is cut for synthesis and placement, because its net has no buffer tree
# before placement. The layout takes the cut back before clock tree
# synthesis (syn/pnr_reset.tcl), and repairs and reports the reset's
# recovery and removal at every flop against the built clock tree.
set_input_delay -max 1250 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# A power switch acknowledge comes from the switch chain with no timing
# relation to the clock. The bank power manager takes it through a two-flop
# synchronizer.
set_false_path -from [get_ports -quiet {pw_int_switch_ack* pw_fp_switch_ack*}]
