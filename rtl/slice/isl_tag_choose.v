// Tag pipeline victim and coherence stage

module isl_tag_choose (
    clk,
    rst_n,
    ms_class,
    ms_free,
    tp_ms_alloc_valid,
    tp_ms_alloc_idx,
    tp_ms_alloc_beat,
    wc_win_wake,
    tp_gt_core,
    tp_gt_freed,
    tp_gt_proto_valid,
    tp_gt_proto_info,
    tp_gt_proto_more,
    tp_rel_line_p3,
    tp_rel_set_p3,
    tp_valid_p3,
    tp_pay_p3,
    tp_tag_set_p3,
    tp_repl_p3,
    tp_rperr_p3,
    tp_hit_p3,
    tp_perr_p3,
    tp_ms_hit_p3,
    tp_ms_idx_p3,
    tp_ms_stale_p3,
    tp_ib_hit_p3,
    tp_sn_hit_p3,
    tp_wb_block_p3,
    tp_busy_wmask_p3,
    tp_gmatch_p3,
    tp_line_seen_p3,
    tp_set_seen_p3,
    tp_gnt_seen_p3,
    tp_part_mask_p3,
    tp_pinned_p3,
    tp_win_seen_p3,
    tp_win_ro_p3,
    tp_win_recalled_p3,
    tp_win_closing_p3,
    tp_mnt_p3,
    tp_mway_p3,
    tp_scan_p3,
    tp_base_p3,
    tp_limit_p3,
    tp_mt_word_p3,
    tp_pf_fill_p3,
    tp_pf_free_p3,
    tp_wb_any_p3,
    tp_holder_p3,
    bw_hold,
    tp_err_valid,
    tp_err_kind,
    tp_err_addr,
    tp_err_info,
    tp_err_more,
    tp_valid_p4,
    tp_pay_p4,
    tp_tag_set_p4,
    tp_repl_p4,
    tp_rperr_p4,
    tp_hit_onehot_p4,
    tp_hit_way_p4,
    tp_victim_onehot_p4,
    tp_victim_way_p4,
    tp_victim_word_p4,
    tp_victim_pinned_p4,
    tp_age_mask_p4,
    tp_gap_p4,
    tp_ms_idx_p4,
    tp_ms_stale_p4,
    tp_line_seen_p4,
    tp_set_seen_p4,
    tp_gnt_seen_p4,
    tp_park_p4,
    tp_park_reason_p4,
    tp_miss_p4,
    tp_need_ms_p4,
    tp_ms_kind_p4,
    tp_ms_low_p4,
    tp_merge_p4,
    tp_need_gnt_p4,
    tp_grant_p4,
    tp_hsnp_p4,
    tp_rsnp_p4,
    tp_snp_op_p4,
    tp_snp_tgt_p4,
    tp_writego_p4,
    tp_dc_valid_p4,
    tp_dc_op_p4,
    tp_rs_valid_p4,
    tp_rs_op_p4,
    tp_sa_now_p4,
    tp_sa_err_p4,
    tp_tag_wr_p4,
    tp_new_word_p4,
    tp_repl_hit_p4,
    tp_occ_inc_p4,
    tp_gdrop_p4,
    tp_done_p4,
    tp_unresv_p4,
    tp_mt_done_p4,
    tp_init_p4,
    tp_win_seen_p4,
    tp_perr_p4,
    tp_mnt_p4,
    tp_scan_p4,
    tp_scan_in_p4,
    tp_mt_clean_p4,
    tp_mt_recall_p4,
    tp_mt_evict_p4,
    tp_mt_sweep_p4,
    tp_mt_retry_p4,
    tp_mt_err_p4,
    tp_pf_p4,
    tp_pf_fill_p4,
    tp_pf_drop_p4,
    tp_pf_reason_p4,
    tp_pf_cancel_p4
);

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"
  `include "isl_tag_fields.vh"

  localparam [2:0] ERR_KIND_PARITY = ERR_PARITY;
  localparam [2:0] ERR_KIND_PROTO = ERR_PROTO;

  integer w;
  integer vw;
  genvar s;

  input clk;
  input rst_n;
  input [P_MSHRS*GNT_W-1:0] ms_class;
  input [P_MSHRS-1:0] ms_free;
  input tp_ms_alloc_valid;
  input [MSHR_W-1:0] tp_ms_alloc_idx;
  input tp_ms_alloc_beat;
  input wc_win_wake;
  input [P_GRANTS*CORE_W-1:0] tp_gt_core;
  input [P_GRANTS-1:0] tp_gt_freed;
  input tp_gt_proto_valid;
  input [INFO_W-1:0] tp_gt_proto_info;
  input tp_gt_proto_more;
  input tp_rel_line_p3;
  input tp_rel_set_p3;
  input tp_valid_p3;
  input [PAY_W-1:0] tp_pay_p3;
  input [TAG_SET_W-1:0] tp_tag_set_p3;
  input [REPL_WORD_W-1:0] tp_repl_p3;
  input tp_rperr_p3;
  input [P_WAYS-1:0] tp_hit_p3;
  input [P_WAYS-1:0] tp_perr_p3;
  input tp_ms_hit_p3;
  input [MSHR_W-1:0] tp_ms_idx_p3;
  input tp_ms_stale_p3;
  input tp_ib_hit_p3;
  input tp_sn_hit_p3;
  input tp_wb_block_p3;
  input [P_WAYS-1:0] tp_busy_wmask_p3;
  input [P_GRANTS-1:0] tp_gmatch_p3;
  input tp_line_seen_p3;
  input tp_set_seen_p3;
  input tp_gnt_seen_p3;
  input [P_WAYS-1:0] tp_part_mask_p3;
  input [P_WAYS-1:0] tp_pinned_p3;
  input tp_win_seen_p3;
  input tp_win_ro_p3;
  input tp_win_recalled_p3;
  input tp_win_closing_p3;
  input [MNT_OP_W-1:0] tp_mnt_p3;
  input [WAY_W-1:0] tp_mway_p3;
  input tp_scan_p3;
  input [PAGE_W-1:0] tp_base_p3;
  input [PAGE_W-1:0] tp_limit_p3;
  input [WAY_WORD_W-1:0] tp_mt_word_p3;
  input tp_pf_fill_p3;
  input tp_pf_free_p3;
  input tp_wb_any_p3;
  input [P_WAYS-1:0] tp_holder_p3;
  input [PARTS-1:0] bw_hold;
  output reg tp_err_valid;
  output reg [2:0] tp_err_kind;
  output reg [LINE_W-1:0] tp_err_addr;
  output reg [INFO_W-1:0] tp_err_info;
  output reg tp_err_more;
  output reg tp_valid_p4;
  output reg [PAY_W-1:0] tp_pay_p4;
  output reg [TAG_SET_W-1:0] tp_tag_set_p4;
  output reg [REPL_WORD_W-1:0] tp_repl_p4;
  output reg tp_rperr_p4;
  output reg [P_WAYS-1:0] tp_hit_onehot_p4;
  output reg [WAY_W-1:0] tp_hit_way_p4;
  output reg [P_WAYS-1:0] tp_victim_onehot_p4;
  output reg [WAY_W-1:0] tp_victim_way_p4;
  output reg [WAY_WORD_W-1:0] tp_victim_word_p4;
  output reg tp_victim_pinned_p4;
  output reg [P_WAYS-1:0] tp_age_mask_p4;
  output reg [RRPV_W-1:0] tp_gap_p4;
  output reg [MSHR_W-1:0] tp_ms_idx_p4;
  output reg tp_ms_stale_p4;
  output reg tp_line_seen_p4;
  output reg tp_set_seen_p4;
  output reg tp_gnt_seen_p4;
  output reg tp_park_p4;
  output reg [PK_W-1:0] tp_park_reason_p4;
  output reg tp_miss_p4;
  output reg tp_need_ms_p4;
  output reg [MSK_W-1:0] tp_ms_kind_p4;
  output reg tp_ms_low_p4;
  output reg tp_merge_p4;
  output reg tp_need_gnt_p4;
  output reg [GNT_W-1:0] tp_grant_p4;
  output reg tp_hsnp_p4;
  output reg tp_rsnp_p4;
  output reg [SNP_OP_W-1:0] tp_snp_op_p4;
  output reg [P_CORES-1:0] tp_snp_tgt_p4;
  output reg tp_writego_p4;
  output reg tp_dc_valid_p4;
  output reg [DC_OP_W-1:0] tp_dc_op_p4;
  output reg tp_rs_valid_p4;
  output reg [RSP_OP_W-1:0] tp_rs_op_p4;
  output reg tp_sa_now_p4;
  output reg tp_sa_err_p4;
  output reg tp_tag_wr_p4;
  output reg [WAY_WORD_W-1:0] tp_new_word_p4;
  output reg tp_repl_hit_p4;
  output reg tp_occ_inc_p4;
  output reg tp_gdrop_p4;
  output reg tp_done_p4;
  output reg [1:0] tp_unresv_p4;
  output reg tp_mt_done_p4;
  output reg tp_init_p4;
  output reg tp_win_seen_p4;
  output reg [P_WAYS-1:0] tp_perr_p4;
  output reg [MNT_OP_W-1:0] tp_mnt_p4;
  output reg tp_scan_p4;
  output reg [P_WAYS-1:0] tp_scan_in_p4;
  output reg tp_mt_clean_p4;
  output reg tp_mt_recall_p4;
  output reg tp_mt_evict_p4;
  output reg tp_mt_sweep_p4;
  output reg tp_mt_retry_p4;
  output reg tp_mt_err_p4;
  output reg tp_pf_p4;
  output reg tp_pf_fill_p4;
  output reg tp_pf_drop_p4;
  output reg [PFD_W-1:0] tp_pf_reason_p4;
  output reg tp_pf_cancel_p4;

  wire [OPK_W-1:0] tp_kind_p3 = tp_pay_p3[OFS_KIND+:OPK_W];
  wire [LINE_W-1:0] tp_addr_p3 = tp_pay_p3[OFS_ADDR+:LINE_W];
  wire tp_hit_any_p3;
  wire [WAY_W-1:0] tp_hit_way_p3;
  wire [P_WAYS-1:0] tp_hit_onehot_p3;
  wire [WAY_WORD_W-1:0] tp_hit_word_p3;
  wire [P_WAYS-1:0] tp_way_valid_p3;
  wire [P_WAYS-1:0] tp_way_pending_p3;
  wire [GNT_W-1:0] tp_ms_class_p3 = ms_class[tp_ms_idx_p3*GNT_W+:GNT_W];
  reg [P_CORES-1:0] tp_gnt_cores_p3;
  reg [P_MSHRS-1:0] tp_ms_beat;
  wire tp_pf_p3 = tp_pay_p3[OFS_PF];
  wire tp_held_p3 = bw_hold[tp_pay_p3[OFS_PART+:PART_W]];

  // Decode the maintenance op
  wire tp_maint_p3 = (tp_kind_p3 == OPK_MAINT);
  wire tp_act_p3 = tp_maint_p3 && !tp_scan_p3;
  wire [P_WAYS-1:0] tp_mway_onehot_p3 = tp_act_p3 ? (WAY_ONE << tp_mway_p3) : {P_WAYS{1'b0}};
  wire [LINE_W-1:0] tp_first_p3 = {tp_base_p3, {PAGE_LINE_W{1'b0}}};
  wire [LINE_W-1:0] tp_last_p3 = {tp_limit_p3, {PAGE_LINE_W{1'b1}}};
  wire [LINE_W-1:0] tp_mt_line_p3 = {tp_mt_word_p3[WAY_TAG+:TAG_W], tp_addr_p3[SET_W-1:0]};
  wire tp_mt_in_p3 = (tp_mt_line_p3 >= tp_first_p3) && (tp_mt_line_p3 <= tp_last_p3);

  // Compare every way's line with the scan range, registered for P4
  wire [P_WAYS-1:0] tp_scan_in_p3;

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_scan
      wire [LINE_W-1:0] way_line = {
        tp_tag_set_p3[s*WAY_CELL_W+WAY_TAG+:TAG_W], tp_addr_p3[SET_W-1:0]
      };
      assign tp_scan_in_p3[s] = (way_line >= tp_first_p3) && (way_line <= tp_last_p3);
    end
  endgenerate

  isl_prio_enc #(
      .N(P_WAYS)
  ) u_hit_enc (
      .pe_vec(tp_hit_p3),
      .pe_any(tp_hit_any_p3),
      .pe_idx(tp_hit_way_p3),
      .pe_onehot(tp_hit_onehot_p3)
  );

  // Remember each MSHR's critical beat, because the fill sends that beat first to merged requesters too
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_ms_beat <= {P_MSHRS{1'b0}};
    end else if (tp_ms_alloc_valid) begin
      tp_ms_beat[tp_ms_alloc_idx] <= tp_ms_alloc_beat;
    end
  end

  // Select hit way and gather way flags
  assign tp_hit_word_p3 = tp_tag_set_p3[tp_hit_way_p3*WAY_CELL_W+:WAY_WORD_W];

  // Keep a prefetch off every way with a holder, so it never back-invalidates
  wire [P_WAYS-1:0] tp_way_held_p3;

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_flags
      assign tp_way_valid_p3[s] = tp_tag_set_p3[s*WAY_CELL_W+WAY_VALID];
      assign tp_way_pending_p3[s] = tp_tag_set_p3[s*WAY_CELL_W+WAY_PENDING];
      assign tp_way_held_p3[s] = tp_pf_p3 && tp_holder_p3[s];
    end
  endgenerate

  // Collect cores owing CompAck for this line
  always @* begin
    tp_gnt_cores_p3 = {P_CORES{1'b0}};
    for (w = 0; w < P_GRANTS; w = w + 1) begin
      if (tp_gmatch_p3[w])
        tp_gnt_cores_p3 = tp_gnt_cores_p3 | (CORE_ONE << tp_gt_core[w*CORE_W+:CORE_W]);
    end
  end

  // Choose victim
  wire tp_victim_found_p3;
  wire [P_WAYS-1:0] tp_victim_onehot_p3;
  wire [WAY_W-1:0] tp_victim_way_p3;
  wire tp_victim_pinned_p3;
  wire tp_parity_only_p3;
  wire [P_WAYS-1:0] tp_age_mask_p3;
  wire [RRPV_W-1:0] tp_gap_p3;

  isl_alloc #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_alloc (
      .al_part_mask(tp_part_mask_p3),
      .al_pinned(tp_pinned_p3),
      .al_pin_req((tp_kind_p3 == OPK_STASH) && tp_pay_p3[OFS_PIN]),
      .al_valid(tp_way_valid_p3),
      .al_perr(tp_perr_p3),
      .al_block(tp_way_pending_p3 | tp_busy_wmask_p3 | tp_way_held_p3 | {P_WAYS{tp_maint_p3}}),
      .al_rrpv(tp_repl_p3[RRPV_SET_W-1:0]),
      .al_rank(tp_repl_p3[RRPV_SET_W+:RANK_SET_W]),
      .al_victim_found(tp_victim_found_p3),
      .al_victim_onehot(tp_victim_onehot_p3),
      .al_victim_way(tp_victim_way_p3),
      .al_victim_pinned(tp_victim_pinned_p3),
      .al_parity_only(tp_parity_only_p3),
      .al_age_mask(tp_age_mask_p3),
      .al_gap(tp_gap_p3)
  );

  // Select the victim word with the one-hot way
  // The encoded way index comes too late for a word mux at the end of P3. A maintenance op
  // finds no victim and puts its own way in the victim word instead.
  reg [WAY_WORD_W-1:0] tp_victim_sel_p3;
  always @* begin
    tp_victim_sel_p3 = {WAY_WORD_W{tp_act_p3}} & tp_mt_word_p3;
    for (vw = 0; vw < P_WAYS; vw = vw + 1) begin
      tp_victim_sel_p3 = tp_victim_sel_p3 |
          ({WAY_WORD_W{tp_victim_onehot_p3[vw]}} & tp_tag_set_p3[vw*WAY_CELL_W+:WAY_WORD_W]);
    end
  end

  // Decide coherence action
  wire td_park;
  wire [PK_W-1:0] td_park_reason;
  wire td_miss;
  wire td_need_ms;
  wire [MSK_W-1:0] td_ms_kind;
  wire td_ms_low;
  wire td_merge;
  wire td_need_gnt;
  wire [GNT_W-1:0] td_grant;
  wire td_hsnp;
  wire td_rsnp;
  wire [SNP_OP_W-1:0] td_snp_op;
  wire [P_CORES-1:0] td_snp_tgt;
  wire td_writego;
  wire td_dc_valid;
  wire [DC_OP_W-1:0] td_dc_op;
  wire td_rs_valid;
  wire [RSP_OP_W-1:0] td_rs_op;
  wire td_sa_now;
  wire td_sa_err;
  wire td_tag_wr;
  wire [WAY_WORD_W-1:0] td_new_word;
  wire td_repl_hit;
  wire td_occ_inc;
  wire td_gdrop;
  wire td_done;
  wire [1:0] td_unresv;
  wire td_mt_done;
  wire td_mt_clean;
  wire td_mt_recall;
  wire td_mt_evict;
  wire td_mt_sweep;
  wire td_mt_retry;
  wire td_mt_err;
  wire td_init;
  wire td_pf_drop;
  wire [PFD_W-1:0] td_pf_reason;
  wire td_pf_cancel;

  isl_tag_decide #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_decide (
      .td_valid(tp_valid_p3),
      .td_kind(tp_kind_p3),
      .td_req(tp_pay_p3[OFS_REQ+:REQ_OP_W]),
      .td_core(tp_pay_p3[OFS_CORE+:CORE_W]),
      .td_full(&tp_pay_p3[OFS_MASK+:LINE_BYTES]),
      .td_tgt(tp_pay_p3[OFS_TGT+:P_CORES]),
      .td_grant_in(tp_pay_p3[OFS_GRANT+:GNT_W]),
      .td_dirty_in(tp_pay_p3[OFS_DIRTY]),
      .td_err_in(tp_pay_p3[OFS_ERR]),
      .td_sack_in(tp_pay_p3[OFS_SACK]),
      .td_snp_in(tp_pay_p3[OFS_SNP+:SNP_OP_W]),
      .td_hasdata_in(tp_pay_p3[OFS_HASDATA]),
      .td_hit(tp_hit_any_p3),
      .td_hit_word(tp_hit_word_p3),
      .td_hit_pinned(tp_pinned_p3[tp_hit_way_p3]),
      .td_ms_hit(tp_ms_hit_p3),
      .td_ms_class_ok(tp_win_ro_p3 ? (tp_ms_class_p3 == GNT_RO) :
                                     ((tp_ms_class_p3 == GNT_E) || (tp_ms_class_p3 == GNT_S))),
      .td_ms_beat_ok(tp_ms_beat[tp_ms_idx_p3] == tp_pay_p3[OFS_BEAT]),
      .td_ib_hit(tp_ib_hit_p3),
      .td_sn_hit(tp_sn_hit_p3),
      .td_wb_block(tp_wb_block_p3),
      .td_gnt_cores(tp_gnt_cores_p3),
      .td_victim_found(tp_victim_found_p3),
      .td_parity_only(tp_parity_only_p3),
      .td_win_ro(tp_win_ro_p3),
      .td_win_recalled(tp_win_recalled_p3),
      .td_win_closing(tp_win_closing_p3),
      .td_mnt(tp_mnt_p3),
      .td_scan(tp_scan_p3),
      .td_mt_word(tp_mt_word_p3),
      .td_mt_perr(tp_perr_p3[tp_mway_p3]),
      .td_mt_busy(tp_busy_wmask_p3[tp_mway_p3]),
      .td_mt_in(tp_mt_in_p3),
      .td_pf(tp_pf_p3),
      .td_pf_free(tp_pf_free_p3),
      .td_part(tp_pay_p3[OFS_PART+:PART_W]),
      .td_held(tp_held_p3),
      .td_wb_any(tp_wb_any_p3),
      .td_park(td_park),
      .td_park_reason(td_park_reason),
      .td_miss(td_miss),
      .td_need_ms(td_need_ms),
      .td_ms_kind(td_ms_kind),
      .td_ms_low(td_ms_low),
      .td_merge(td_merge),
      .td_need_gnt(td_need_gnt),
      .td_grant(td_grant),
      .td_hsnp(td_hsnp),
      .td_rsnp(td_rsnp),
      .td_snp_op(td_snp_op),
      .td_snp_tgt(td_snp_tgt),
      .td_writego(td_writego),
      .td_dc_valid(td_dc_valid),
      .td_dc_op(td_dc_op),
      .td_rs_valid(td_rs_valid),
      .td_rs_op(td_rs_op),
      .td_sa_now(td_sa_now),
      .td_sa_err(td_sa_err),
      .td_tag_wr(td_tag_wr),
      .td_new_word(td_new_word),
      .td_repl_hit(td_repl_hit),
      .td_occ_inc(td_occ_inc),
      .td_gdrop(td_gdrop),
      .td_done(td_done),
      .td_unresv(td_unresv),
      .td_mt_done(td_mt_done),
      .td_mt_clean(td_mt_clean),
      .td_mt_recall(td_mt_recall),
      .td_mt_evict(td_mt_evict),
      .td_mt_sweep(td_mt_sweep),
      .td_mt_retry(td_mt_retry),
      .td_mt_err(td_mt_err),
      .td_init(td_init),
      .td_pf_drop(td_pf_drop),
      .td_pf_reason(td_pf_reason),
      .td_pf_cancel(td_pf_cancel)
  );

  // Raise parity and protocol errors
  reg [INFO_W-1:0] tp_perr_info_p3;

  always @* begin
    tp_perr_info_p3 = {INFO_W{1'b0}};
    for (w = P_WAYS - 1; w >= 0; w = w - 1) begin
      if (tp_perr_p3[w]) tp_perr_info_p3[WAY_W-1:0] = w[WAY_W-1:0];
    end
    tp_perr_info_p3[INFO_TAG_BIT]  = |tp_perr_p3;
    tp_perr_info_p3[INFO_REPL_BIT] = tp_rperr_p3;
  end

  // Hold a protocol event that meets a parity event, so its status bit is still set
  // The older held event goes first, as the logs keep the first one.
  wire tp_perr_event_p3 = tp_valid_p3 && ((|tp_perr_p3) || tp_rperr_p3);
  reg tp_proto_held;
  reg [INFO_W-1:0] tp_proto_held_info;
  reg tp_proto_held_more;
  wire tp_proto_now = tp_proto_held || tp_gt_proto_valid;
  wire [INFO_W-1:0] tp_proto_now_info = tp_proto_held ? tp_proto_held_info : tp_gt_proto_info;
  wire tp_proto_now_more = tp_proto_held ? tp_proto_held_more : tp_gt_proto_more;

  // Count a new protocol event behind one held through a second parity event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_proto_held <= 1'b0;
      tp_proto_held_info <= {INFO_W{1'b0}};
      tp_proto_held_more <= 1'b0;
    end else if (tp_perr_event_p3 && tp_proto_now) begin
      tp_proto_held <= 1'b1;
      tp_proto_held_info <= tp_proto_now_info;
      tp_proto_held_more <= tp_proto_now_more || (tp_proto_held && tp_gt_proto_valid);
    end else if (tp_proto_held && tp_gt_proto_valid) begin
      tp_proto_held_info <= tp_gt_proto_info;
      tp_proto_held_more <= tp_gt_proto_more;
    end else begin
      tp_proto_held <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_err_valid <= 1'b0;
      tp_err_kind  <= 3'd0;
      tp_err_addr  <= {LINE_W{1'b0}};
      tp_err_info  <= {INFO_W{1'b0}};
      tp_err_more  <= 1'b0;
    end else begin
      tp_err_valid <= tp_perr_event_p3 || tp_proto_now;
      tp_err_more  <= !tp_perr_event_p3 && tp_proto_now && tp_proto_now_more;
      if (tp_perr_event_p3) begin
        tp_err_kind <= ERR_KIND_PARITY;
        tp_err_addr <= tp_addr_p3;
        tp_err_info <= tp_perr_info_p3;
      end else if (tp_proto_now) begin
        tp_err_kind <= ERR_KIND_PROTO;
        tp_err_addr <= {LINE_W{1'b0}};
        tp_err_info <= tp_proto_now_info;
      end
    end
  end

  // Register P3

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p4 <= 1'b0;
      tp_line_seen_p4 <= 1'b0;
      tp_set_seen_p4 <= 1'b0;
      tp_gnt_seen_p4 <= 1'b0;
      tp_win_seen_p4 <= 1'b0;
    end else begin
      tp_valid_p4 <= tp_valid_p3;
      tp_line_seen_p4 <= tp_line_seen_p3 || tp_rel_line_p3;
      tp_set_seen_p4 <= tp_set_seen_p3 || tp_rel_set_p3;
      tp_gnt_seen_p4 <= tp_gnt_seen_p3 || (|tp_gt_freed);
      tp_win_seen_p4 <= tp_win_seen_p3 || wc_win_wake;
    end
  end

  always @(posedge clk) begin
    if (tp_valid_p3) begin
      tp_pay_p4 <= tp_pay_p3;
      tp_tag_set_p4 <= tp_tag_set_p3;
      tp_repl_p4 <= tp_repl_p3;
      tp_rperr_p4 <= tp_rperr_p3;
      tp_hit_onehot_p4 <= tp_hit_onehot_p3 | tp_mway_onehot_p3;
      tp_hit_way_p4 <= tp_act_p3 ? tp_mway_p3 : tp_hit_way_p3;
      tp_victim_onehot_p4 <= tp_victim_onehot_p3;
      tp_victim_way_p4 <= tp_victim_way_p3;
      tp_victim_word_p4 <= tp_victim_sel_p3;
      tp_victim_pinned_p4 <= tp_victim_pinned_p3;
      tp_age_mask_p4 <= tp_age_mask_p3;
      tp_gap_p4 <= tp_gap_p3;
      tp_ms_idx_p4 <= tp_ms_idx_p3;
      tp_ms_stale_p4 <= tp_ms_stale_p3 || ms_free[tp_ms_idx_p3];
      tp_park_p4 <= td_park;
      tp_park_reason_p4 <= td_park_reason;
      tp_miss_p4 <= td_miss;
      tp_need_ms_p4 <= td_need_ms;
      tp_ms_kind_p4 <= td_ms_kind;
      tp_ms_low_p4 <= td_ms_low;
      tp_merge_p4 <= td_merge;
      tp_need_gnt_p4 <= td_need_gnt;
      tp_grant_p4 <= td_grant;
      tp_hsnp_p4 <= td_hsnp;
      tp_rsnp_p4 <= td_rsnp;
      tp_snp_op_p4 <= td_snp_op;
      tp_snp_tgt_p4 <= td_snp_tgt;
      tp_writego_p4 <= td_writego;
      tp_dc_valid_p4 <= td_dc_valid;
      tp_dc_op_p4 <= td_dc_op;
      tp_rs_valid_p4 <= td_rs_valid;
      tp_rs_op_p4 <= td_rs_op;
      tp_sa_now_p4 <= td_sa_now;
      tp_sa_err_p4 <= td_sa_err;
      tp_tag_wr_p4 <= td_tag_wr;
      tp_new_word_p4 <= td_new_word;
      tp_repl_hit_p4 <= td_repl_hit;
      tp_occ_inc_p4 <= td_occ_inc;
      tp_gdrop_p4 <= td_gdrop;
      tp_done_p4 <= td_done;
      tp_unresv_p4 <= td_unresv;
      tp_mt_done_p4 <= td_mt_done;
      tp_init_p4 <= td_init;
      tp_perr_p4 <= tp_perr_p3;
      tp_mnt_p4 <= tp_mnt_p3;
      tp_scan_p4 <= tp_scan_p3;
      tp_scan_in_p4 <= tp_scan_in_p3;
      tp_mt_clean_p4 <= td_mt_clean;
      tp_mt_recall_p4 <= td_mt_recall;
      tp_mt_evict_p4 <= td_mt_evict;
      tp_mt_sweep_p4 <= td_mt_sweep;
      tp_mt_retry_p4 <= td_mt_retry;
      tp_mt_err_p4 <= td_mt_err;
      tp_pf_p4 <= tp_pf_p3;
      tp_pf_fill_p4 <= tp_pf_fill_p3;
      tp_pf_drop_p4 <= td_pf_drop;
      tp_pf_reason_p4 <= td_pf_reason;
      tp_pf_cancel_p4 <= td_pf_cancel;
    end
  end

endmodule
