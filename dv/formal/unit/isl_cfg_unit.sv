// Configuration block unit proof

bind isl_cfg isl_unit_start u_start (
    .clk  (clk),
    .rst_n(rst_n)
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

bind isl_cfg isl_cfg_bw_contract #(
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
) u_bw_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .cf_gen     (cf_gen),
    .cf_bw_en   (cf_bw_en),
    .cf_bw_rate (cf_bw_rate),
    .cf_bw_burst(cf_bw_burst)
);
