// Tag pipeline allocation proof binds

bind isl_tag_pipe isl_tag_alloc_unit #(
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
) u_alloc_unit (
    .clk            (clk),
    .rst_n          (rst_n),
    .cf_gen         (cf_gen),
    .cf_masks       (cf_masks),
    .cf_pinned      (cf_pinned),
    .tp_act_loaded  (tp_act_loaded),
    .tp_act_gen     (tp_act_gen),
    .tp_act_masks   (tp_act_masks),
    .tp_act_pinned  (tp_act_pinned),
    .tp_valid_p2    (tp_valid_p2),
    .tp_kind_p2     (tp_pay_p2[OFS_KIND+:OPK_W]),
    .tp_part_p2     (tp_pay_p2[OFS_PART+:PART_W]),
    .tp_pin_p2      (tp_pay_p2[OFS_PIN]),
    .tp_valid_p3    (tp_valid_p3),
    .tp_part_mask_p3(tp_part_mask_p3),
    .tp_pinned_p3   (tp_pinned_p3),
    .tp_valid_p4    (tp_valid_p4),
    .tp_tag_set_p4  (tp_tag_set_p4),
    .tp_valid_p5    (tp_valid_p5),
    .tp_tag_we_p5   (tp_tag_we_p5),
    .tp_tag_set_p5  (tp_tag_set_p5)
);

bind isl_tag_pipe isl_cfg_gen_contract #(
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
