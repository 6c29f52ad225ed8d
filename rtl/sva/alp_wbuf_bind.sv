// Binds the writeback buffer checker.
bind alp_wbuf alp_wbuf_sva #(
    .IS_FP(IS_FP)
) u_wbuf_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .wb_valid       (wb_valid),
    .wb_tag         (wb_tag),
    .wb_data        (wb_data),
    .wb_ready       (wb_ready),
    .wb_wb1_valid   (wb_wb1_valid),
    .wb_wb1_tag     (wb_wb1_tag),
    .wb_wb1_data    (wb_wb1_data),
    .wb_wr_en       (wb_wr_en),
    .wb_wr_entry    (wb_wr_entry),
    .wb_wr_data     (wb_wr_data),
    .al_free_valid  (al_free_valid),
    .al_free_tag    (al_free_tag),
    .pm_bank_wr_ok  (pm_bank_wr_ok),
    .pm_bank_closing(pm_bank_closing),
    .write_wb1      (write_wb1),
    .enq_wb1        (enq_wb1),
    .q_valid        (q_valid),
    .q_tag          (q_tag),
    .q_data         (q_data),
    .q_drain        (q_drain),
    .q_count_next   (q_count_next),
    .ra_wq_tag      (ra_wq_tag),
    .wb_wq_hit      (wb_wq_hit),
    .wb_wq_data     (wb_wq_data)
);
