// Binds the register array checker.
bind alp_regfile alp_regfile_sva #(
    .IS_FP(IS_FP)
) u_regfile_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .wb_wr_en      (wb_wr_en),
    .wb_wr_entry   (wb_wr_entry),
    .rf_wr_en_q    (rf_wr_en_q),
    .rf_wr_entry_q (rf_wr_entry_q),
    .ra_rd_en      (ra_rd_en),
    .ra_rd_entry   (ra_rd_entry),
    .pm_bank_on    (pm_bank_on),
    .pm_bank_clk_en(pm_bank_clk_en),
    .pm_switch_ack (pm_switch_ack),
    .pm_iso        (pm_iso)
);
