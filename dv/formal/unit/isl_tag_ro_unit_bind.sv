// Tag pipeline RO grant proof binds

bind isl_tag_pipe isl_tag_ro_unit #(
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
) u_ro_unit (
    .clk              (clk),
    .rst_n            (rst_n),
    .tp_valid_p2      (tp_valid_p2),
    .tp_kind_p2       (tp_pay_p2[OFS_KIND+:OPK_W]),
    .tp_addr_p2       (tp_pay_p2[OFS_ADDR+:LINE_W]),
    .tp_act_win_base  (tp_act_win_base),
    .tp_act_win_limit (tp_act_win_limit),
    .wc_win_state     (wc_win_state),
    .tp_valid_p3      (tp_valid_p3),
    .tp_valid_p4      (tp_valid_p4),
    .tp_valid_p5      (tp_valid_p5),
    .tp_dc_valid      (tp_dc_valid),
    .tp_dc_grant      (tp_dc_grant),
    .tp_rs_valid      (tp_rs_valid),
    .tp_rs_grant      (tp_rs_grant),
    .tp_ms_alloc_valid(tp_ms_alloc_valid),
    .tp_ms_alloc_grant(tp_ms_alloc_grant),
    .tp_tag_we_p5     (tp_tag_we_p5),
    .tp_tag_set_p5    (tp_tag_set_p5),
    .tp_way_p5        (tp_way_p5)
);
