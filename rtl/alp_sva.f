rtl/sva/alp_alloc_sva.sv
rtl/sva/alp_ckpt_sva.sv
rtl/sva/alp_csr_sva.sv
rtl/sva/alp_pwrmgr_sva.sv
rtl/sva/alp_rcache_sva.sv
rtl/sva/alp_rdarb_sva.sv
rtl/sva/alp_regfile_sva.sv
rtl/sva/alp_ret_idle_sva.sv
rtl/sva/alp_rename_sva.sv
rtl/sva/alp_rename_count_sva.sv
rtl/sva/alp_top_sva.sv
rtl/sva/alp_wbuf_sva.sv
rtl/sva/alp_alloc_bind.sv
rtl/sva/alp_ckpt_bind.sv
rtl/sva/alp_csr_bind.sv
rtl/sva/alp_pwrmgr_bind.sv
rtl/sva/alp_rcache_bind.sv
rtl/sva/alp_rdarb_bind.sv
rtl/sva/alp_regfile_bind.sv
rtl/sva/alp_ret_idle_bind.sv
rtl/sva/alp_rename_bind.sv
rtl/sva/alp_rename_count_bind.sv
rtl/sva/alp_top_bind.sv
rtl/sva/alp_wbuf_bind.sv
