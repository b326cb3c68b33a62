+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/slice
rtl/common/isl_ram_sp.v
rtl/common/isl_ram_2p.v
rtl/common/isl_fifo.v
rtl/common/isl_rr_arb.v
rtl/common/isl_prio_enc.v
rtl/common/isl_secded_enc.v
rtl/common/isl_secded_dec.v
rtl/slice/isl_fe_bank_chk.v
rtl/slice/isl_wait_buf.v
rtl/slice/isl_fe_queue.v
rtl/slice/isl_fe_arb.v
rtl/slice/isl_fe_ms_gate.v
rtl/slice/isl_slice_fe.v
rtl/slice/isl_alloc.v
rtl/slice/isl_tag_arrays.v
rtl/slice/isl_tag_decide.v
rtl/slice/isl_tag_resolve.v
rtl/slice/isl_tag_choose.v
rtl/slice/isl_tag_issue.v
rtl/slice/isl_grant_tab.v
rtl/slice/isl_tag_pipe.v
rtl/slice/isl_win_ctl.v
rtl/slice/isl_fill_lane.v
rtl/slice/isl_install_buf.v
rtl/slice/isl_mshr.v
rtl/slice/isl_snoop.v
rtl/slice/isl_offer.v
rtl/slice/isl_wat.v
rtl/slice/isl_mem_master.v
rtl/slice/isl_wb.v
rtl/slice/isl_data_ctl.v
rtl/slice/isl_rsp.v
rtl/slice/isl_slice_err.v
rtl/slice/isl_bw_reg.v
rtl/slice/isl_slice.v
