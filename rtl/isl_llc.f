-f rtl/isl_slice.f
rtl/common/isl_rst_sync.v
rtl/common/isl_slice_hash.v
rtl/top/isl_xbar_req.v
rtl/top/isl_xbar_snp.v
rtl/top/isl_xbar_wdat.v
rtl/top/isl_xbar_rdat.v
rtl/top/isl_xbar.v
rtl/top/isl_stash_agen.v
rtl/top/isl_stash_txn.v
rtl/top/isl_stash.v
rtl/top/isl_maint_walk.v
rtl/top/isl_maint.v
rtl/top/isl_pf.v
rtl/top/isl_cfg_count.v
rtl/top/isl_cfg_log.v
rtl/top/isl_cfg_mon.v
rtl/top/isl_cfg.v
rtl/top/isl_llc.v
