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
# one period. Each net between two units has a split time t. The driving
# unit has an output delay of the period less t and the receiving unit an
# input delay of t, so the two sides add up to the period on every border.
# The default split is half the period. A net driven straight from a flop
# gets a small t (clock tree, clock to output and the wire), a net that ends
# in a flop or an array write of its receiver gets a large t, and a net on
# a path that runs through a unit gets the t that the chain needs. Both
# sides of a net must use the same t, which syn/pnr_borders.py checks
# against the top level's connections (make pnr-borders).
set period 2500
set default_split 1250

# unit, port, t in ps, reason
set border_split {
    alp_alloc al_free_tag 700 {allocator release tag flops, straight to the port}
    alp_wbuf al_free_tag 700 {allocator release tag flops, straight to the port}
    alp_rcache al_free_tag 700 {allocator release tag flops, straight to the port}
    alp_rdarb al_free_tag 700 {allocator release tag flops, straight to the port}
    alp_alloc al_free_valid 1000 {release count compare after the allocator flops}
    alp_wbuf al_free_valid 1000 {release count compare after the allocator flops}
    alp_rcache al_free_valid 1000 {release count compare after the allocator flops}
    alp_rdarb al_free_valid 1000 {release count compare after the allocator flops}
    alp_pwrmgr pm_int_bank_wr_ok 900 {bank state flops}
    alp_pwrmgr pm_fp_bank_wr_ok 900 {bank state flops}
    alp_pwrmgr pm_int_bank_closing 900 {bank state flops}
    alp_pwrmgr pm_fp_bank_closing 900 {bank state flops}
    alp_pwrmgr pm_int_bank_rd_ok 900 {bank state flops}
    alp_pwrmgr pm_fp_bank_rd_ok 900 {bank state flops}
    alp_pwrmgr pm_int_bank_clk_en 900 {bank state and write flops through one gate}
    alp_pwrmgr pm_fp_bank_clk_en 900 {bank state and write flops through one gate}
    alp_regfile pm_bank_clk_en 900 {bank state and write flops of the power manager through one gate}
    alp_wbuf pm_bank_wr_ok 900 {bank state flops of the power manager}
    alp_wbuf pm_bank_closing 900 {bank state flops of the power manager}
    alp_rdarb pm_bank_rd_ok 900 {bank state flops of the power manager}
    alp_ckpt ck_avail_valid 900 {checkpoint offer flops}
    alp_ckpt ck_avail_id 900 {checkpoint offer flops}
    alp_rename ck_avail_valid 900 {checkpoint offer flops}
    alp_rename ck_avail_id 900 {checkpoint offer flops}
    alp_ckpt ck_restore_map 1600 {ends in the rename map flops}
    alp_rename ck_restore_map 1600 {ends in the rename map flops, through the checkpoint restore mux}
    alp_wbuf wb_wb1_valid 700 {WB1 flops, straight to the port}
    alp_wbuf wb_wb1_tag 700 {WB1 flops, straight to the port}
    alp_wbuf wb_wb1_data 700 {WB1 flops, straight to the port}
    alp_rcache wb_wb1_valid 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_rcache wb_wb1_tag 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_rcache wb_wb1_data 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_rdarb wb_wb1_valid 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_rdarb wb_wb1_tag 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_rdarb wb_wb1_data 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_pwrmgr wb_int_wb1_valid 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_pwrmgr wb_int_wb1_tag 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_pwrmgr wb_fp_wb1_valid 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_pwrmgr wb_fp_wb1_tag 700 {WB1 flops of the writeback buffer, straight to the port}
    alp_wbuf wb_wr_en 2150 {ends in the array write decode and the bank clock enable flops}
    alp_wbuf wb_wr_entry 2150 {ends in the array write decode}
    alp_wbuf wb_wr_data 2150 {ends in the array write data mux}
    alp_regfile wb_wr_en 2150 {through the writeback buffer from the release bus}
    alp_regfile wb_wr_entry 2150 {through the writeback buffer from the release bus}
    alp_regfile wb_wr_data 2150 {through the writeback buffer from the release bus}
    alp_pwrmgr wb_int_wr_en 2150 {through the writeback buffer from the release bus}
    alp_pwrmgr wb_fp_wr_en 2150 {through the writeback buffer from the release bus}
    alp_rdarb ra_rd_en 700 {R1 port flops, straight to the port}
    alp_rdarb ra_rd_entry 700 {R1 port flops, straight to the port}
    alp_regfile ra_rd_en 700 {R1 port flops of the read arbiter, straight to the port}
    alp_regfile ra_rd_entry 700 {R1 port flops of the read arbiter, straight to the port}
    alp_pwrmgr ra_int_rd_en 700 {R1 port flops of the read arbiter, straight to the port}
    alp_pwrmgr ra_fp_rd_en 700 {R1 port flops of the read arbiter, straight to the port}
    alp_regfile rf_rd_data 1400 {bank read mux after the R1 port flops}
    alp_rdarb rf_rd_data 1400 {bank read mux after the R1 port flops of the read arbiter}
    alp_rdarb ra_bank_req 900 {R1 flops}
    alp_pwrmgr ra_int_bank_req 900 {R1 flops of the read arbiter}
    alp_pwrmgr ra_fp_bank_req 900 {R1 flops of the read arbiter}
    alp_rdarb ra_served_valid 900 {R1 flops}
    alp_rdarb ra_served_tag 900 {R1 flops}
    alp_rdarb ra_served_cache 900 {R1 flops}
    alp_rcache ra_served_valid 900 {R1 flops of the read arbiter}
    alp_rcache ra_served_tag 900 {R1 flops of the read arbiter}
    alp_rcache ra_served_cache 900 {R1 flops of the read arbiter}
    alp_rdarb ra_fill_valid 900 {R1 flops}
    alp_rdarb ra_fill_tag 900 {R1 flops}
    alp_rdarb ra_fill_tid 900 {R1 flops}
    alp_rcache ra_fill_valid 900 {R1 flops of the read arbiter}
    alp_rcache ra_fill_tag 900 {R1 flops of the read arbiter}
    alp_rcache ra_fill_tid 900 {R1 flops of the read arbiter}
    alp_rdarb ra_fill_data 1900 {through the read arbiter from the bank read, ends in the cache fill}
    alp_rcache ra_fill_data 1900 {through the read arbiter from the bank read, ends in the cache fill}
    alp_rdarb ra_rc_tag 800 {operand tag input wired straight through, early for the cache lookup behind it}
    alp_rdarb ra_wq_tag 850 {operand tag input wired straight through}
    alp_rcache ra_rc_tag 800 {operand tag of the read arbiter, wired straight through}
    alp_wbuf ra_wq_tag 850 {operand tag of the read arbiter, wired straight through}
    alp_rcache rc_hit 1450 {through the cache lookup from the operand tag, the longest step of the operand tag chain}
    alp_rcache rc_data 2000 {through the cache lookup from the operand tag, ends in the read arbiter's R1 data flops after a four-way select}
    alp_rdarb rc_hit 1450 {through the cache lookup from the operand tag, then the grant}
    alp_rdarb rc_data 2000 {ends in the R1 data flops after a four-way select}
    alp_wbuf wb_wq_hit 1400 {through the queue lookup from the operand tag}
    alp_wbuf wb_wq_data 2000 {through the queue lookup from the operand tag, ends in the read arbiter's R1 data flops after a four-way select}
    alp_rdarb wb_wq_hit 1400 {through the queue lookup from the operand tag}
    alp_rdarb wb_wq_data 2000 {ends in the R1 data flops after a four-way select}
    alp_csr cs_rc_int_en 700 {control register flop, straight to the port}
    alp_csr cs_rc_fp_en 700 {control register flop, straight to the port}
    alp_rcache cs_rc_en 700 {control register flop of the control block}
    alp_rename rn_pick_tid 800 {thread choice from registered state through a few gates}
    alp_alloc rn_pick_tid 800 {rename thread choice from registered state through a few gates}
    alp_ckpt rn_ck_tid 800 {rename thread choice from registered state through a few gates}
    alp_alloc al_cand_tag 2150 {ends in the rename RN2 candidate flops}
    alp_rename al_int_cand_tag 2150 {ends in the RN2 candidate flops}
    alp_rename al_fp_cand_tag 2150 {ends in the RN2 candidate flops}
    alp_rename rn_int_cnt_tag 700 {RN2 root tag flops, straight to the port}
    alp_rename rn_fp_cnt_tag 700 {RN2 root tag flops, straight to the port}
    alp_alloc rn_cnt_tag 700 {RN2 root tag flops of rename}
    alp_alloc al_cnt 1650 {count read from the RN2 root tag, then the sharing check in rename}
    alp_rename al_int_cnt 1650 {count read of the allocator from the RN2 root tag}
    alp_rename al_fp_cnt 1650 {count read of the allocator from the RN2 root tag}
    alp_pwrmgr pm_int_bank_offer 700 {bank state flops, straight to the port}
    alp_pwrmgr pm_fp_bank_offer 700 {bank state flops, straight to the port}
    alp_pwrmgr pm_int_bank_waking 700 {bank state flops, straight to the port}
    alp_pwrmgr pm_fp_bank_waking 700 {bank state flops, straight to the port}
    alp_alloc pm_bank_on 700 {bank state flops of the power manager}
    alp_alloc pm_bank_waking 700 {bank state flops of the power manager}
    alp_alloc al_offer_bank 1700 {bank pick from the bank states, then the gating choice of the power manager}
    alp_rename rn_pick_valid 800 {RN1 valid flops through one gate}
    alp_alloc rn_pick_valid 800 {rename RN1 valid flops through one gate}
    alp_alloc al_wake_req 2150 {ends in the wake request flop of the power manager}
    alp_pwrmgr al_int_wake_req 2150 {ends in the wake request flop}
    alp_pwrmgr al_fp_wake_req 2150 {ends in the wake request flop}
    alp_pwrmgr al_int_offer_bank 1700 {bank pick of the allocator, ends in the gating choice}
    alp_pwrmgr al_fp_offer_bank 1700 {bank pick of the allocator, ends in the gating choice}
    alp_rename rn_ck_write_map 2150 {ends in the checkpoint write map flops}
    alp_ckpt rn_ck_write_map 2150 {ends in the write map flops}
    alp_ckpt ck_walk_busy 900 {walk flop, or the redirect port through a few gates}
    alp_rename ck_walk_busy 900 {walk flop of the checkpoint unit, or the redirect port through a few gates}
    alp_rename rn_ck_reserve 1800 {ends in the checkpoint live and age flops after the reservation decode}
    alp_ckpt rn_ck_reserve 1800 {ends in the live and age flops after the reservation decode}
    alp_rename rn_ck_write 2000 {ends in the checkpoint write valid flops after one gate}
    alp_ckpt rn_ck_write 2000 {ends in the write valid flops after one gate}
    alp_csr cs_ev_count 2150 {ends in the event flops ahead of the counter add}
    alp_pwrmgr pm_ev_gated_int 2150 {ends in the event flops of the control block}
    alp_pwrmgr pm_ev_gated_fp 2150 {ends in the event flops of the control block}
    alp_pwrmgr pm_ev_ret_int 2150 {ends in the event flops of the control block}
    alp_pwrmgr pm_ev_ret_fp 2150 {ends in the event flops of the control block}
    alp_pwrmgr pm_ev_wake 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_req 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_array 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_bypass 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_cache 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_queue 2150 {ends in the event flops of the control block}
    alp_rdarb ra_ev_replay 2150 {ends in the event flops of the control block}
    alp_rename rn_ev_uops 2150 {ends in the event flops of the control block}
    alp_rename rn_ev_stall 2150 {ends in the event flops of the control block}
    alp_csr cs_move_en 700 {control register flop, straight to the port}
    alp_csr cs_zero_en 700 {control register flop, straight to the port}
    alp_rename cs_move_en 700 {control register flop of the control block}
    alp_rename cs_zero_en 700 {control register flop of the control block}
}

# Unit ports wired to a top-level port under another name, or to glue logic
# of the top level that reads one, per unit. Their other side is outside the
# subsystem, so they keep the top-level budget like the ports named below.
set top_level_aliases {
    alp_wbuf {wb_valid wb_tag wb_data wb_ready}
    alp_rdarb {op_valid op_tid op_retry op_opnd_valid op_tag op_hint op_replay op_data_valid op_data wb_acc_valid wb_acc_tag}
    alp_alloc {wb_acc_valid wb_acc_tag}
    alp_rename {wb_int_acc_valid wb_int_acc_tag wb_fp_acc_valid wb_fp_acc_tag}
    alp_pwrmgr {wb_int_acc_valid wb_fp_acc_valid}
    alp_regfile {pm_switch_ack pm_iso}
}

# A unit port that carries the name of a top-level port is wired to it. Such
# ports and the aliases above have a fifth of the period outside the
# subsystem, the same as in the top-level constraints.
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
set outer_ports [get_ports -quiet $top_level_names]
foreach {alias_unit alias_ports} $top_level_aliases {
    if {$alias_unit eq $unit} {
        set outer_ports [concat $outer_ports [get_ports $alias_ports]]
    }
}
set inner_inputs [delete_from_list $unit_inputs $outer_ports]
set outer_inputs [delete_from_list $unit_inputs $inner_inputs]
set inner_outputs [delete_from_list [all_outputs] $outer_ports]
set outer_outputs [delete_from_list [all_outputs] $inner_outputs]

set_input_delay -max $default_split -clock clk $inner_inputs
set_output_delay -max [expr {$period - $default_split}] -clock clk $inner_outputs
set_input_delay -max 500 -clock clk $outer_inputs
set_output_delay -max 500 -clock clk $outer_outputs

# Split times of this unit replace the default on their ports
foreach line [split [string trim $border_split] "\n"] {
    lassign $line split_unit split_port split_time
    if {$split_unit ne $unit} {
        continue
    }
    set port [get_ports $split_port]
    if {[get_property [lindex $port 0] direction] eq "input"} {
        set_input_delay -max $split_time -clock clk $port
    } else {
        set_output_delay -max [expr {$period - $split_time}] -clock clk $port
    }
}

# The minimum delays meet at the border too. Each net has a hold time m: the
# driving unit holds its output until m after the edge (an output minimum
# delay of the hold uncertainty less m) and the receiving unit counts on no
# change before m (an input minimum delay of m). The default is 50 ps. The
# write ports of the register arrays get a later m, because the array flops
# are clocked behind the bank clock gate and the bank's own tree, up to about
# 300 ps after the edge at the slow corner and 180 ps at the fast one. One m
# serves both corners, and the writeback buffer's write outputs pass a wide
# mux whose every leg would need its own delay, so m is set to 170 ps, near
# what the array needs at the fast corner. The register file delays its write
# data for the rest at the slow corner, where hold repair shares the delay
# among the flops of a port. Top-level ports keep 50 ps. syn/pnr_borders.py
# checks that both sides of a net take one m.
set hold_uncertainty 20
set default_hold_time 50

# unit, port, m in ps, reason
set border_hold {
    alp_wbuf wb_wr_en 170 {array write enable, ends at bank-gated array flops}
    alp_wbuf wb_wr_entry 170 {array write entry, ends at bank-gated array flops}
    alp_wbuf wb_wr_data 170 {array write data, ends at bank-gated array flops}
    alp_regfile wb_wr_en 170 {ends at the bank-gated array flops}
    alp_regfile wb_wr_entry 170 {ends at the bank-gated array flops}
    alp_regfile wb_wr_data 170 {ends at the bank-gated array flops}
    alp_pwrmgr wb_int_wr_en 170 {array write enable, held for the register file}
    alp_pwrmgr wb_fp_wr_en 170 {array write enable, held for the register file}
}

set_input_delay -min $default_hold_time -clock clk $unit_inputs
set_output_delay -min [expr {$hold_uncertainty - $default_hold_time}] -clock clk [all_outputs]
foreach line [split [string trim $border_hold] "\n"] {
    lassign $line hold_unit hold_port hold_time
    if {$hold_unit ne $unit} {
        continue
    }
    set port [get_ports $hold_port]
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
