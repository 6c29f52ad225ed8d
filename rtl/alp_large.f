+incdir+rtl/large
+incdir+rtl/include
rtl/core/alp_ram_2r2w.v
rtl/core/alp_clkgate.v
rtl/core/alp_sync.v
rtl/core/alp_regfile.v
rtl/core/alp_wbuf_queue.v
rtl/core/alp_wbuf.v
rtl/core/alp_redir_act.v
rtl/core/alp_rcache_use.v
rtl/core/alp_rcache_victim.v
rtl/core/alp_rcache_lookup.v
rtl/core/alp_rcache_fill.v
rtl/core/alp_rcache_insert.v
rtl/core/alp_rcache.v
rtl/core/alp_rdarb_grant.v
rtl/core/alp_rdarb_select.v
rtl/core/alp_rdarb.v
rtl/core/alp_alloc_therm.v
rtl/core/alp_alloc_count.v
rtl/core/alp_alloc_occ.v
rtl/core/alp_alloc_pick.v
rtl/core/alp_alloc.v
rtl/core/alp_ckpt.v
rtl/core/alp_share.v
rtl/core/alp_rename_map.v
rtl/core/alp_rename_dep.v
rtl/core/alp_rename_assign.v
rtl/core/alp_rename_ckmap.v
rtl/core/alp_rename_ext.v
rtl/core/alp_rename_rn1.v
rtl/core/alp_rename_rn2.v
rtl/core/alp_rename.v
rtl/core/alp_csr.v
rtl/core/alp_pwrmgr_bank.v
rtl/core/alp_pwrmgr_file.v
rtl/core/alp_pwrmgr.v
rtl/core/alp_top.v
