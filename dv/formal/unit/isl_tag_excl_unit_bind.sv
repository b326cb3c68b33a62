// Tag pipeline single-writer proof binds

bind isl_tag_pipe isl_tag_excl_unit #(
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
    .P_PA    (P_PA)
) u_excl_unit (
    .clk          (clk),
    .rst_n        (rst_n),
    .tp_rd_tag_p2 (tp_rd_tag_p2),
    .tp_valid_p5  (tp_valid_p5),
    .tp_tag_we_p5 (tp_tag_we_p5),
    .tp_tag_set_p5(tp_tag_set_p5)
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
    .P_ASSUME(1)
) u_install_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_op_valid_p1(fe_op_valid_p1),
    .fe_op_kind_p1 (fe_op_kind_p1),
    .fe_op_grant_p1(fe_op_grant_p1),
    .fe_op_tgt_p1  (fe_op_tgt_p1)
);
