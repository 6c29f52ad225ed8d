// Binds the allocator checker into every alp_alloc
bind alp_alloc alp_alloc_sva #(
    .IS_FP(IS_FP)
) u_alloc_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rn_pick_valid   (rn_pick_valid),
    .rn_pick_take    (rn_pick_take),
    .rn_pick_need    (rn_pick_need),
    .al_cand_valid   (al_cand_valid),
    .al_cand_tag     (al_cand_tag),
    .rn_alloc_valid  (rn_alloc_valid),
    .rn_alloc_tag    (rn_alloc_tag),
    .rn_share_valid  (rn_share_valid),
    .rn_share_tag    (rn_share_tag),
    .rn_cnt_tag      (rn_cnt_tag),
    .al_cnt          (al_cnt),
    .rl_valid        (rl_valid),
    .rl_commit       (rl_commit),
    .rl_fp           (rl_fp),
    .rl_tag          (rl_tag),
    .rl_prev_tag     (rl_prev_tag),
    .wb_acc_valid    (wb_acc_valid),
    .wb_acc_tag      (wb_acc_tag),
    .pm_bank_on      (pm_bank_on),
    .pm_bank_waking  (pm_bank_waking),
    .al_free_valid   (al_free_valid),
    .al_free_tag     (al_free_tag),
    .al_err_underflow(al_err_underflow),
    .al_err_wfree    (al_err_wfree),
    .al_group_cap    (al_group_cap),
    .al_count        (al_count)
);
