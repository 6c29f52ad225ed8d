// Binds the retention idle checker into alp_top.
bind alp_top alp_ret_idle_sva u_ret_idle_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cs_ret_idle (cs_ret_idle),
    .ra_int_rd_en(ra_int_rd_en),
    .ra_fp_rd_en (ra_fp_rd_en),
    .rf_int_wr_en(u_regfile_int.rf_wr_en_q),
    .rf_fp_wr_en (u_regfile_fp.rf_wr_en_q),
    .pw_int_ret  (pw_int_ret),
    .pw_fp_ret   (pw_fp_ret)
);
