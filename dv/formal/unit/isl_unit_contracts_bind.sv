// Unit proof contracts, asserted in the block

bind isl_mshr isl_mshr_alloc_contract #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS  (P_SETS),
    .P_WAYS  (P_WAYS),
    .P_MSHRS (P_MSHRS),
    .P_WBS   (P_WBS),
    .P_WATS  (P_WATS),
    .P_SNPS  (P_SNPS),
    .P_WAITS (P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA    (P_PA),
    .P_ASSUME(0)
) u_alloc_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .tp_ms_alloc_valid(tp_ms_alloc_valid),
    .tp_ms_alloc_idx  (tp_ms_alloc_idx),
    .tp_ms_alloc_addr (tp_ms_alloc_addr),
    .ms_valid         (ms_valid),
    .ms_hn_onehot     (ms_hn_onehot),
    .ms_addr          (ms_addr)
);

bind isl_cfg isl_cfg_gen_contract #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS  (P_SETS),
    .P_WAYS  (P_WAYS),
    .P_MSHRS (P_MSHRS),
    .P_WBS   (P_WBS),
    .P_WATS  (P_WATS),
    .P_SNPS  (P_SNPS),
    .P_WAITS (P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA    (P_PA),
    .P_ASSUME(0)
) u_gen_contract (
    .clk         (clk),
    .rst_n       (rst_n),
    .cf_gen      (cf_gen),
    .cf_masks    (cf_masks),
    .cf_pinned   (cf_pinned),
    .cf_win_base (cf_win_base),
    .cf_win_limit(cf_win_limit),
    .cf_win_en   (cf_win_en)
);

bind isl_tag_pipe isl_install_contract #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS  (P_SETS),
    .P_WAYS  (P_WAYS),
    .P_MSHRS (P_MSHRS),
    .P_WBS   (P_WBS),
    .P_WATS  (P_WATS),
    .P_SNPS  (P_SNPS),
    .P_WAITS (P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA    (P_PA),
    .P_ASSUME(0)
) u_install_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_op_valid_p1(fe_op_valid_p1),
    .fe_op_kind_p1 (fe_op_kind_p1),
    .fe_op_grant_p1(fe_op_grant_p1),
    .fe_op_tgt_p1  (fe_op_tgt_p1)
);

bind isl_win_ctl isl_range_snoop_contract #(
    .WINDOWS  (WINDOWS),
    .WIN_IDX_W(WIN_IDX_W),
    .P_ASSUME (0)
) u_rs_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .wc_rs_valid(wc_rs_valid),
    .sn_rs_ready(sn_rs_ready),
    .wc_rs_win  (wc_rs_win),
    .sn_rs_done (sn_rs_done),
    .sn_rs_win  (sn_rs_win)
);
