// Checker binding of the read-port arbiter.
bind alp_rdarb alp_rdarb_sva #(
    .IS_FP(IS_FP)
) u_rdarb_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .op_valid       (op_valid),
    .op_tid         (op_tid),
    .op_retry       (op_retry),
    .op_opnd_valid  (op_opnd_valid),
    .op_tag         (op_tag),
    .op_hint        (op_hint),
    .op_replay      (op_replay),
    .op_data_valid  (op_data_valid),
    .wb_acc_valid   (wb_acc_valid),
    .wb_acc_tag     (wb_acc_tag),
    .wb_wb1_valid   (wb_wb1_valid),
    .wb_wb1_tag     (wb_wb1_tag),
    .rc_hit         (rc_hit),
    .wb_wq_hit      (wb_wq_hit),
    .ra_served_valid(ra_served_valid),
    .ra_rd_en       (ra_rd_en),
    .ra_rd_entry    (ra_rd_entry),
    .pm_bank_rd_ok  (pm_bank_rd_ok),
    .ra_fill_valid  (ra_fill_valid),
    .ra_fill_tag    (ra_fill_tag),
    .al_free_valid  (al_free_valid),
    .al_free_tag    (al_free_tag),
    .redir_valid    (redir_act)
);
