// Binds the register cache checker into every alp_rcache
bind alp_rcache alp_rcache_sva #(
    .IS_FP(IS_FP)
) u_rcache_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ra_rc_tag       (ra_rc_tag),
    .rc_hit          (rc_hit),
    .al_free_valid   (al_free_valid),
    .al_free_tag     (al_free_tag),
    .rn_alloc_valid  (rn_alloc_valid),
    .rn_alloc_tag    (rn_alloc_tag),
    .rc_valid_q      (rc_valid_q),
    .rc_tag_q        (rc_tag_q),
    .rc_data_q       (rc_data_q),
    .rc_rem_q        (rc_rem_q),
    .rc_write        (rc_write),
    .rc_tag_d        (rc_tag_d),
    .rc_rem_d        (rc_rem_d),
    .rc_use_count    (rc_use_count),
    .rc_served_count (rc_served_count),
    .rc_fill_valid_q (rc_fill_valid_q),
    .rc_fill_tag_q   (rc_fill_tag_q),
    .rc_fill_data_q  (rc_fill_data_q),
    .rc_fill_take    (u_fill.rc_fill_take),
    .rc_fill_tag_d   (u_fill.rc_fill_tag_d),
    .rc_fill_takeover(u_fill.rc_fill_takeover),
    .ra_fill_first   (ra_fill_first),
    .rc_err_fill     (rc_err_fill),
    .wb_tag          (wb_tag),
    .wb_wb1_valid    (wb_wb1_valid),
    .wb_wb1_tag      (wb_wb1_tag)
);
