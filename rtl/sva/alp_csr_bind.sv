// Binds the APB4 checker into alp_csr
bind alp_csr alp_csr_sva u_csr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .PSEL           (PSEL),
    .PENABLE        (PENABLE),
    .PWRITE         (PWRITE),
    .PADDR          (PADDR),
    .PWDATA         (PWDATA),
    .PSTRB          (PSTRB),
    .PPROT          (PPROT),
    .PRDATA         (PRDATA),
    .PREADY         (PREADY),
    .PSLVERR        (PSLVERR),
    .cs_err_set     (error_set),
    .cs_err_status_q(cs_err_status_q),
    .cs_int_floor   (cs_int_floor),
    .cs_fp_floor    (cs_fp_floor),
    .cs_int_floor_lm(cs_int_floor_lm),
    .cs_fp_floor_lm (cs_fp_floor_lm)
);
