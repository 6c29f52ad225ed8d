// Binds the rename count checker into alp_top, where both allocators are seen
bind alp_top alp_rename_count_sva u_rename_count_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .rn2_valid         (u_rename.rn2_valid_q),
    .rn2_move          (u_rename.rn2_move_q),
    .rn2_root_ext      (u_rename.rn2_root_ext_q),
    .rn2_dst_fp        (u_rename.rn2_dst_fp_q),
    .rn2_root_tag      (u_rename.u_rn2.rn2_root_tag),
    .rn2_base          (u_rename.u_rn2.rn2_base),
    .al_int_count      (al_int_count),
    .al_fp_count       (al_fp_count),
    .al_int_pend_valid (u_alloc_int.u_count.al_pend_inc_valid_q),
    .al_int_pend_tag   (u_alloc_int.u_count.al_pend_inc_tag_q),
    .al_fp_pend_valid  (u_alloc_fp.u_count.al_pend_inc_valid_q),
    .al_fp_pend_tag    (u_alloc_fp.u_count.al_pend_inc_tag_q),
    .rn_out_dst_tag    (rn_out_dst_tag),
    .rn_int_alloc_valid(rn_int_alloc_valid),
    .rn_int_share_valid(rn_int_share_valid),
    .rn_fp_alloc_valid (rn_fp_alloc_valid),
    .rn_fp_share_valid (rn_fp_share_valid)
);
