// Tag pipeline grant and issue stages

module isl_tag_issue (
    clk,
    rst_n,
    tp_gt_free,
    ms_mergeable,
    ms_free,
    sn_free,
    wb_free,
    wc_win_wake,
    tp_gt_freed,
    tp_rel_line_p4,
    tp_rel_line_p5,
    tp_rel_set_p4,
    tp_rel_set_p5,
    tp_repl_init,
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
    tp_pf_cancel_p4,
    tp_pk_valid,
    tp_pk_slot,
    tp_pk_reason,
    tp_pk_wake,
    tp_dn_valid,
    tp_dn_slot,
    tp_rel_valid,
    tp_rel_addr,
    tp_rs_unresv,
    tp_mt_done,
    tp_mt_set,
    tp_mt_scan,
    tp_mt_ways,
    tp_mt_retry,
    tp_mt_err,
    tp_ms_alloc_valid,
    tp_ms_alloc_idx,
    tp_ms_alloc_addr,
    tp_ms_alloc_way,
    tp_ms_alloc_kind,
    tp_ms_alloc_core,
    tp_ms_alloc_txid,
    tp_ms_alloc_beat,
    tp_ms_alloc_grant,
    tp_ms_alloc_gidx,
    tp_ms_alloc_part,
    tp_ms_alloc_none,
    tp_ms_alloc_debit,
    tp_ms_alloc_stag,
    tp_ms_alloc_data,
    tp_ms_alloc_mask,
    tp_ms_merge_valid,
    tp_ms_merge_idx,
    tp_ms_merge_core,
    tp_ms_merge_txid,
    tp_ms_merge_gidx,
    tp_sn_alloc_valid,
    tp_sn_alloc_idx,
    tp_sn_alloc_op,
    tp_sn_alloc_tgt,
    tp_sn_alloc_addr,
    tp_sn_alloc_way,
    tp_sn_alloc_victim,
    tp_sn_alloc_wb_valid,
    tp_sn_alloc_wb_idx,
    tp_sn_alloc_stash,
    tp_sn_alloc_stag,
    tp_wb_alloc_valid,
    tp_wb_alloc_idx,
    tp_wb_alloc_kind,
    tp_wb_alloc_addr,
    tp_wb_alloc_way,
    tp_wb_alloc_core,
    tp_wb_alloc_need_data,
    tp_wb_alloc_need_snoop,
    tp_wb_alloc_part,
    tp_wb_alloc_none,
    tp_wb_alloc_debit,
    tp_dc_valid,
    tp_dc_op,
    tp_dc_set,
    tp_dc_way,
    tp_dc_addr,
    tp_dc_wdata,
    tp_dc_wpoison,
    tp_dc_wmask,
    tp_dc_wb_idx,
    tp_dc_core,
    tp_dc_txid,
    tp_dc_grant,
    tp_dc_home,
    tp_dc_beat,
    tp_rs_valid,
    tp_rs_core,
    tp_rs_op,
    tp_rs_txid,
    tp_rs_grant,
    tp_rs_home,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err,
    tp_sa_addr,
    sn_sa_valid,
    sn_sa_ready,
    sn_sa_tag,
    sn_sa_addr,
    tp_occ_inc,
    tp_occ_dec,
    tp_valid_p5,
    tp_addr_p5,
    tp_kind_p5,
    tp_gdrop_vec_p5,
    tp_tag_we_p5,
    tp_repl_we_p5,
    tp_tag_set_p5,
    tp_repl_word_p5,
    tp_gt_alloc_p5,
    tp_gidx_p5,
    tp_way_p5,
    tp_gdrop_p5,
    tp_pf_p5,
    tp_ms_cancel_valid,
    tp_ms_cancel_idx,
    tp_ms_cancel_addr,
    tp_pf_drop,
    tp_pf_drop_reason,
    tp_pf_late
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
  `include "isl_tag_fields.vh"

  integer w;
  genvar s;

  input clk;
  input rst_n;
  input [P_GRANTS-1:0] tp_gt_free;
  input [P_MSHRS-1:0] ms_mergeable;
  input [P_MSHRS-1:0] ms_free;
  input [P_SNPS-1:0] sn_free;
  input [P_WBS-1:0] wb_free;
  input wc_win_wake;
  input [P_GRANTS-1:0] tp_gt_freed;
  input tp_rel_line_p4;
  input tp_rel_line_p5;
  input tp_rel_set_p4;
  input tp_rel_set_p5;
  input [REPL_WORD_W-1:0] tp_repl_init;
  input tp_valid_p4;
  input [PAY_W-1:0] tp_pay_p4;
  input [TAG_SET_W-1:0] tp_tag_set_p4;
  input [REPL_WORD_W-1:0] tp_repl_p4;
  input tp_rperr_p4;
  input [P_WAYS-1:0] tp_hit_onehot_p4;
  input [WAY_W-1:0] tp_hit_way_p4;
  input [P_WAYS-1:0] tp_victim_onehot_p4;
  input [WAY_W-1:0] tp_victim_way_p4;
  input [WAY_WORD_W-1:0] tp_victim_word_p4;
  input tp_victim_pinned_p4;
  input [P_WAYS-1:0] tp_age_mask_p4;
  input [RRPV_W-1:0] tp_gap_p4;
  input [MSHR_W-1:0] tp_ms_idx_p4;
  input tp_ms_stale_p4;
  input tp_line_seen_p4;
  input tp_set_seen_p4;
  input tp_gnt_seen_p4;
  input tp_park_p4;
  input [PK_W-1:0] tp_park_reason_p4;
  input tp_miss_p4;
  input tp_need_ms_p4;
  input [MSK_W-1:0] tp_ms_kind_p4;
  input tp_ms_low_p4;
  input tp_merge_p4;
  input tp_need_gnt_p4;
  input [GNT_W-1:0] tp_grant_p4;
  input tp_hsnp_p4;
  input tp_rsnp_p4;
  input [SNP_OP_W-1:0] tp_snp_op_p4;
  input [P_CORES-1:0] tp_snp_tgt_p4;
  input tp_writego_p4;
  input tp_dc_valid_p4;
  input [DC_OP_W-1:0] tp_dc_op_p4;
  input tp_rs_valid_p4;
  input [RSP_OP_W-1:0] tp_rs_op_p4;
  input tp_sa_now_p4;
  input tp_sa_err_p4;
  input tp_tag_wr_p4;
  input [WAY_WORD_W-1:0] tp_new_word_p4;
  input tp_repl_hit_p4;
  input tp_occ_inc_p4;
  input tp_gdrop_p4;
  input tp_done_p4;
  input [1:0] tp_unresv_p4;
  input tp_mt_done_p4;
  input tp_init_p4;
  input tp_win_seen_p4;
  input [P_WAYS-1:0] tp_perr_p4;
  input [MNT_OP_W-1:0] tp_mnt_p4;
  input tp_scan_p4;
  input [P_WAYS-1:0] tp_scan_in_p4;
  input tp_mt_clean_p4;
  input tp_mt_recall_p4;
  input tp_mt_evict_p4;
  input tp_mt_sweep_p4;
  input tp_mt_retry_p4;
  input tp_mt_err_p4;
  input tp_pf_p4;
  input tp_pf_fill_p4;
  input tp_pf_drop_p4;
  input [PFD_W-1:0] tp_pf_reason_p4;
  input tp_pf_cancel_p4;
  output reg tp_pk_valid;
  output reg [WAIT_W-1:0] tp_pk_slot;
  output reg [PK_W-1:0] tp_pk_reason;
  output reg tp_pk_wake;
  output reg tp_dn_valid;
  output reg [WAIT_W-1:0] tp_dn_slot;
  output reg tp_rel_valid;
  output reg [LINE_W-1:0] tp_rel_addr;
  output reg [1:0] tp_rs_unresv;
  output reg tp_mt_done;
  output reg [SET_W-1:0] tp_mt_set;
  output reg tp_mt_scan;
  output reg [P_WAYS-1:0] tp_mt_ways;
  output reg tp_mt_retry;
  output reg tp_mt_err;
  output reg tp_ms_alloc_valid;
  output reg [MSHR_W-1:0] tp_ms_alloc_idx;
  output [LINE_W-1:0] tp_ms_alloc_addr;
  output reg [WAY_W-1:0] tp_ms_alloc_way;
  output reg [MSK_W-1:0] tp_ms_alloc_kind;
  output [CORE_W-1:0] tp_ms_alloc_core;
  output [TXID_W-1:0] tp_ms_alloc_txid;
  output tp_ms_alloc_beat;
  output reg [GNT_W-1:0] tp_ms_alloc_grant;
  output reg [GRANT_W-1:0] tp_ms_alloc_gidx;
  output [PART_W-1:0] tp_ms_alloc_part;
  output tp_ms_alloc_none;
  output tp_ms_alloc_debit;
  output [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  output [LINE_BITS-1:0] tp_ms_alloc_data;
  output [LINE_BYTES-1:0] tp_ms_alloc_mask;
  output reg tp_ms_merge_valid;
  output reg [MSHR_W-1:0] tp_ms_merge_idx;
  output [CORE_W-1:0] tp_ms_merge_core;
  output [TXID_W-1:0] tp_ms_merge_txid;
  output [GRANT_W-1:0] tp_ms_merge_gidx;
  output reg tp_sn_alloc_valid;
  output reg [SNP_W-1:0] tp_sn_alloc_idx;
  output reg [SNP_OP_W-1:0] tp_sn_alloc_op;
  output reg [P_CORES-1:0] tp_sn_alloc_tgt;
  output reg [LINE_W-1:0] tp_sn_alloc_addr;
  output reg [WAY_W-1:0] tp_sn_alloc_way;
  output reg tp_sn_alloc_victim;
  output reg tp_sn_alloc_wb_valid;
  output [WB_W-1:0] tp_sn_alloc_wb_idx;
  output reg tp_sn_alloc_stash;
  output [STASH_TAG_W-1:0] tp_sn_alloc_stag;
  output reg tp_wb_alloc_valid;
  output reg [WB_W-1:0] tp_wb_alloc_idx;
  output reg [WBK_W-1:0] tp_wb_alloc_kind;
  output reg [LINE_W-1:0] tp_wb_alloc_addr;
  output reg [WAY_W-1:0] tp_wb_alloc_way;
  output [CORE_W-1:0] tp_wb_alloc_core;
  output reg tp_wb_alloc_need_data;
  output reg tp_wb_alloc_need_snoop;
  output [PART_W-1:0] tp_wb_alloc_part;
  output tp_wb_alloc_none;
  output tp_wb_alloc_debit;
  output reg tp_dc_valid;
  output reg [DC_OP_W-1:0] tp_dc_op;
  output [SET_W-1:0] tp_dc_set;
  output reg [WAY_W-1:0] tp_dc_way;
  output reg [LINE_W-1:0] tp_dc_addr;
  output [LINE_BITS-1:0] tp_dc_wdata;
  output [1:0] tp_dc_wpoison;
  output [LINE_BYTES-1:0] tp_dc_wmask;
  output [WB_W-1:0] tp_dc_wb_idx;
  output [CORE_W-1:0] tp_dc_core;
  output [TXID_W-1:0] tp_dc_txid;
  output reg [GNT_W-1:0] tp_dc_grant;
  output reg [HOME_LOCAL_W-1:0] tp_dc_home;
  output tp_dc_beat;
  output reg tp_rs_valid;
  output [CORE_W-1:0] tp_rs_core;
  output reg [RSP_OP_W-1:0] tp_rs_op;
  output [TXID_W-1:0] tp_rs_txid;
  output reg [GNT_W-1:0] tp_rs_grant;
  output reg [HOME_LOCAL_W-1:0] tp_rs_home;
  output reg tp_sa_valid;
  output reg [STASH_TAG_W-1:0] tp_sa_tag;
  output reg tp_sa_err;
  output reg [LINE_W-1:0] tp_sa_addr;
  input sn_sa_valid;
  output reg sn_sa_ready;
  input [STASH_TAG_W-1:0] sn_sa_tag;
  input [LINE_W-1:0] sn_sa_addr;
  output reg [PARTS-1:0] tp_occ_inc;
  output reg [PARTS-1:0] tp_occ_dec;
  output reg tp_valid_p5;
  output [LINE_W-1:0] tp_addr_p5;
  output [OPK_W-1:0] tp_kind_p5;
  output [P_GRANTS-1:0] tp_gdrop_vec_p5;
  output reg tp_tag_we_p5;
  output reg tp_repl_we_p5;
  output reg [TAG_SET_W-1:0] tp_tag_set_p5;
  output reg [REPL_WORD_W-1:0] tp_repl_word_p5;
  output reg tp_gt_alloc_p5;
  output reg [GRANT_W-1:0] tp_gidx_p5;
  output reg [WAY_W-1:0] tp_way_p5;
  output reg tp_gdrop_p5;
  output reg tp_pf_p5;
  output tp_ms_cancel_valid;
  output [MSHR_W-1:0] tp_ms_cancel_idx;
  output [LINE_W-1:0] tp_ms_cancel_addr;
  output tp_pf_drop;
  output [PFD_W-1:0] tp_pf_drop_reason;
  output tp_pf_late;

  wire [OPK_W-1:0] tp_kind_p4 = tp_pay_p4[OFS_KIND+:OPK_W];
  wire [LINE_W-1:0] tp_addr_p4 = tp_pay_p4[OFS_ADDR+:LINE_W];
  wire [PART_W-1:0] tp_part_p4 = tp_pay_p4[OFS_PART+:PART_W];
  wire tp_full_p4 = &tp_pay_p4[OFS_MASK+:LINE_BYTES];
  wire tp_stash_p4 = (tp_kind_p4 == OPK_STASH);
  wire tp_maint_p4 = (tp_kind_p4 == OPK_MAINT);
  wire tp_own_snp_p4 = tp_hsnp_p4 || tp_rsnp_p4;

  // Classify the memory charges of an allocation
  wire [REQ_OP_W-1:0] tp_req_p4 = tp_pay_p4[OFS_REQ+:REQ_OP_W];
  wire tp_core_read_p4 = (tp_kind_p4 == OPK_CORE) && !tp_pay_p4[OFS_PULL] &&
      ((tp_req_p4 == REQ_READ_SHARED) || (tp_req_p4 == REQ_READ_UNIQUE));
  wire tp_alloc_op_p4 = (tp_kind_p4 == OPK_CORE) || tp_stash_p4;

  // Find a demand read on its first pass, for the late prefetch count
  wire tp_first_read_p4 = (tp_kind_p4 == OPK_CORE) && !tp_pf_p4 && !tp_pay_p4[OFS_PULL] &&
      !tp_pay_p4[OFS_REPLAY] && ((tp_req_p4 == REQ_READ_SHARED) || (tp_req_p4 == REQ_READ_UNIQUE));

  // Find the ways a scan reports or a window sweep clears
  reg [P_WAYS-1:0] tp_scan_need_p4;
  wire [P_WAYS-1:0] tp_scan_elig_p4;
  wire [P_WAYS-1:0] tp_scan_ways_p4;
  wire [P_WAYS-1:0] tp_sweep_mask_p4;

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_scan_elig
      assign tp_scan_elig_p4[s] = tp_tag_set_p4[s*WAY_CELL_W+WAY_VALID] &&
          !tp_tag_set_p4[s*WAY_CELL_W+WAY_PENDING] && !tp_perr_p4[s] && tp_scan_in_p4[s];
    end
  endgenerate

  always @* begin
    for (w = 0; w < P_WAYS; w = w + 1) begin
      case (tp_mnt_p4)
        MNT_CLEAN: tp_scan_need_p4[w] = tp_tag_set_p4[w*WAY_CELL_W+WAY_DIRTY];
        MNT_RECALL: tp_scan_need_p4[w] = |tp_tag_set_p4[w*WAY_CELL_W+WAY_PRES+:P_CORES];
        MNT_INVALIDATE: tp_scan_need_p4[w] = 1'b1;
        default: tp_scan_need_p4[w] = 1'b0;
      endcase
    end
  end

  assign tp_scan_ways_p4 = (tp_maint_p4 && tp_scan_p4) ? (tp_scan_elig_p4 & tp_scan_need_p4) : {P_WAYS{1'b0}};
  assign tp_sweep_mask_p4 = tp_mt_sweep_p4 ? tp_scan_elig_p4 : {P_WAYS{1'b0}};

  // Mask the entries taken at P5
  reg tp_ms_take_p5;
  reg [MSHR_W-1:0] tp_ms_idx_p5;
  reg tp_wb_take_p5;
  reg [WB_W-1:0] tp_wb_idx_p5;
  reg tp_sn_take_p5;
  reg [SNP_W-1:0] tp_sn_idx_p5;
  reg [P_MSHRS-1:0] tp_ms_taken_p5;
  reg [P_WBS-1:0] tp_wb_taken_p5;
  reg [P_SNPS-1:0] tp_sn_taken_p5;
  reg [P_GRANTS-1:0] tp_gt_taken_p5;

  wire [P_MSHRS-1:0] tp_ms_avail_p4 = ms_free & ~(tp_valid_p5 ? tp_ms_taken_p5 : {P_MSHRS{1'b0}}) &
      (tp_ms_low_p4 ? MS_MERGE_OPEN : {P_MSHRS{1'b1}});

  // Let maintenance ops take the kept entries, which core ops never see
  wire [P_WBS-1:0] tp_wb_avail_p4 = wb_free & (tp_maint_p4 ? {P_WBS{1'b1}} : WB_OPEN) &
      ~(tp_valid_p5 ? tp_wb_taken_p5 : {P_WBS{1'b0}});
  wire [P_SNPS-1:0] tp_sn_avail_p4 = sn_free & (tp_maint_p4 ? {P_SNPS{1'b1}} : SN_OPEN) &
      ~(tp_valid_p5 ? tp_sn_taken_p5 : {P_SNPS{1'b0}});
  wire [P_GRANTS-1:0] tp_gt_avail_p4 = tp_gt_free & ~(tp_valid_p5 ? tp_gt_taken_p5 : {P_GRANTS{1'b0}});

  wire tp_stop_p4;
  wire tp_go_p4;
  wire [PK_W-1:0] tp_reason_p4;
  wire [MSHR_W-1:0] tp_ms_pick_p4;
  wire [P_MSHRS-1:0] tp_ms_onehot_p4;
  wire [WB_W-1:0] tp_wb_pick_p4;
  wire [P_WBS-1:0] tp_wb_onehot_p4;
  wire [SNP_W-1:0] tp_sn_pick_p4;
  wire [P_SNPS-1:0] tp_sn_onehot_p4;
  wire [GRANT_W-1:0] tp_gt_pick_p4;
  wire [P_GRANTS-1:0] tp_gt_onehot_p4;
  wire tp_need_wb_p4;
  wire tp_need_sn_p4;
  wire tp_vwb_p4;
  wire tp_v_live_p4;
  wire tp_v_dirty_p4;
  wire tp_v_excl_p4;
  wire [P_CORES-1:0] tp_v_pres_p4;
  wire [PART_W-1:0] tp_v_part_p4;
  wire tp_dc_valid_n4;
  wire [DC_OP_W-1:0] tp_dc_op_n4;
  wire tp_tag_we_n4;
  wire [TAG_SET_W-1:0] tp_tag_set_n4;
  wire tp_repl_we_n4;
  wire [REPL_WORD_W-1:0] tp_repl_n4;

  isl_tag_resolve #(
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
  ) u_resolve (
      .tr_stash(tp_stash_p4),
      .tr_full(tp_full_p4),
      .tr_part(tp_part_p4),
      .tr_tag(tp_addr_p4[LINE_W-1:SET_W]),
      .tr_init(tp_init_p4),
      .tr_park(tp_park_p4),
      .tr_park_reason(tp_park_reason_p4),
      .tr_miss(tp_miss_p4),
      .tr_need_ms(tp_need_ms_p4),
      .tr_merge(tp_merge_p4),
      .tr_merge_ok(ms_mergeable[tp_ms_idx_p4] && !tp_ms_stale_p4 && !ms_free[tp_ms_idx_p4]),
      .tr_mt_clean(tp_mt_clean_p4),
      .tr_mt_recall(tp_mt_recall_p4),
      .tr_mt_evict(tp_mt_evict_p4),
      .tr_sweep_mask(tp_sweep_mask_p4),
      .tr_need_gnt(tp_need_gnt_p4),
      .tr_hsnp(tp_hsnp_p4),
      .tr_rsnp(tp_rsnp_p4),
      .tr_writego(tp_writego_p4),
      .tr_dc_valid(tp_dc_valid_p4),
      .tr_dc_op(tp_dc_op_p4),
      .tr_tag_wr(tp_tag_wr_p4),
      .tr_new_word(tp_new_word_p4),
      .tr_repl_hit(tp_repl_hit_p4),
      .tr_tag_set(tp_tag_set_p4),
      .tr_repl(tp_repl_p4),
      .tr_repl_init(tp_repl_init),
      .tr_hit_onehot(tp_hit_onehot_p4),
      .tr_victim_onehot(tp_victim_onehot_p4),
      .tr_victim_word(tp_victim_word_p4),
      .tr_victim_pinned(tp_victim_pinned_p4),
      .tr_age_mask(tp_age_mask_p4),
      .tr_gap(tp_gap_p4),
      .tr_ms_avail(tp_ms_avail_p4),
      .tr_wb_avail(tp_wb_avail_p4),
      .tr_sn_avail(tp_sn_avail_p4),
      .tr_gt_avail(tp_gt_avail_p4),
      .tr_stop(tp_stop_p4),
      .tr_go(tp_go_p4),
      .tr_reason(tp_reason_p4),
      .tr_ms_pick(tp_ms_pick_p4),
      .tr_ms_onehot(tp_ms_onehot_p4),
      .tr_wb_pick(tp_wb_pick_p4),
      .tr_wb_onehot(tp_wb_onehot_p4),
      .tr_sn_pick(tp_sn_pick_p4),
      .tr_sn_onehot(tp_sn_onehot_p4),
      .tr_gt_pick(tp_gt_pick_p4),
      .tr_gt_onehot(tp_gt_onehot_p4),
      .tr_need_wb(tp_need_wb_p4),
      .tr_need_sn(tp_need_sn_p4),
      .tr_vwb(tp_vwb_p4),
      .tr_v_live(tp_v_live_p4),
      .tr_v_dirty(tp_v_dirty_p4),
      .tr_v_excl(tp_v_excl_p4),
      .tr_v_pres(tp_v_pres_p4),
      .tr_v_part(tp_v_part_p4),
      .tr_dc_valid_next(tp_dc_valid_n4),
      .tr_dc_op_next(tp_dc_op_n4),
      .tr_tag_we(tp_tag_we_n4),
      .tr_tag_set_next(tp_tag_set_n4),
      .tr_repl_we(tp_repl_we_n4),
      .tr_repl_next(tp_repl_n4)
  );

  // Register P4
  reg [PAY_W-1:0] tp_pay_p5;
  reg tp_park_p5;
  reg [PK_W-1:0] tp_reason_p5;
  reg tp_early_park_p5;
  reg tp_ms_low_p5;
  reg tp_line_seen_p5;
  reg tp_set_seen_p5;
  reg tp_gnt_seen_p5;
  reg tp_done_p5;
  reg [1:0] tp_unresv_p5;
  reg tp_mt_done_p5;
  reg tp_ms_merge_p5;
  reg tp_dc_valid_p5;
  reg [DC_OP_W-1:0] tp_dc_op_p5;
  reg [GNT_W-1:0] tp_grant_p5;
  reg tp_rs_valid_p5;
  reg [RSP_OP_W-1:0] tp_rs_op_p5;
  reg tp_sa_now_p5;
  reg tp_sa_err_p5;
  reg tp_occ_inc_p5;
  reg tp_occ_dec_p5;
  reg [PART_W-1:0] tp_inc_part_p5;
  reg [PART_W-1:0] tp_v_part_p5;
  reg [LINE_W-1:0] tp_victim_addr_p5;
  reg [MSK_W-1:0] tp_ms_kind_p5;
  reg [SNP_OP_W-1:0] tp_snp_op_p5;
  reg [P_CORES-1:0] tp_snp_tgt_p5;
  reg tp_snp_victim_p5;
  reg tp_snp_stash_p5;
  reg tp_vwb_p5;
  reg tp_writego_p5;
  reg tp_v_dirty_p5;
  reg tp_v_excl_p5;
  reg tp_win_seen_p5;
  reg tp_snp_line_p5;
  reg tp_mt_clean_p5;
  reg tp_act_p5;
  reg tp_scan_p5;
  reg [P_WAYS-1:0] tp_mt_ways_p5;
  reg tp_mt_retry_p5;
  reg tp_mt_err_p5;
  reg tp_charge_none_p5;
  reg tp_charge_debit_p5;
  reg tp_pf_drop_p5;
  reg [PFD_W-1:0] tp_pf_reason_p5;
  reg tp_cancel_p5;
  reg tp_late_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p5 <= 1'b0;
      tp_line_seen_p5 <= 1'b0;
      tp_set_seen_p5 <= 1'b0;
      tp_gnt_seen_p5 <= 1'b0;
      tp_win_seen_p5 <= 1'b0;
    end else begin
      tp_valid_p5 <= tp_valid_p4;
      tp_win_seen_p5 <= tp_win_seen_p4 || wc_win_wake;
      tp_line_seen_p5 <= tp_line_seen_p4 || tp_rel_line_p4;
      tp_set_seen_p5 <= tp_set_seen_p4 || tp_rel_set_p4;
      tp_gnt_seen_p5 <= tp_gnt_seen_p4 || (|tp_gt_freed);
    end
  end

  always @(posedge clk) begin
    if (tp_valid_p4) begin
      tp_pay_p5 <= tp_pay_p4;
      tp_park_p5 <= tp_stop_p4 || tp_hsnp_p4;
      tp_reason_p5 <= tp_reason_p4;
      tp_early_park_p5 <= tp_park_p4;
      tp_ms_low_p5 <= tp_ms_low_p4;
      tp_done_p5 <= tp_done_p4 && tp_go_p4;
      tp_unresv_p5 <= tp_unresv_p4;
      tp_mt_done_p5 <= tp_mt_done_p4;
      tp_tag_we_p5 <= tp_tag_we_n4;
      tp_repl_we_p5 <= tp_repl_we_n4 || tp_rperr_p4;
      tp_tag_set_p5 <= tp_tag_set_n4;
      tp_repl_word_p5 <= tp_repl_n4;
      tp_way_p5 <= tp_miss_p4 ? tp_victim_way_p4 : tp_hit_way_p4;
      tp_ms_take_p5 <= tp_go_p4 && tp_need_ms_p4;
      tp_ms_taken_p5 <= (tp_go_p4 && tp_need_ms_p4) ? tp_ms_onehot_p4 : {P_MSHRS{1'b0}};
      tp_wb_taken_p5 <= (tp_go_p4 && tp_need_wb_p4) ? tp_wb_onehot_p4 : {P_WBS{1'b0}};
      tp_sn_taken_p5 <= (!tp_stop_p4 && tp_need_sn_p4) ? tp_sn_onehot_p4 : {P_SNPS{1'b0}};
      tp_gt_taken_p5 <= (tp_go_p4 && tp_need_gnt_p4) ? tp_gt_onehot_p4 : {P_GRANTS{1'b0}};
      tp_ms_idx_p5 <= (tp_merge_p4 || tp_pf_cancel_p4) ? tp_ms_idx_p4 : tp_ms_pick_p4;
      tp_ms_merge_p5 <= tp_go_p4 && tp_merge_p4;
      tp_ms_kind_p5 <= tp_ms_kind_p4;
      tp_wb_take_p5 <= tp_go_p4 && tp_need_wb_p4;
      tp_wb_idx_p5 <= tp_wb_pick_p4;
      tp_writego_p5 <= tp_writego_p4;
      tp_vwb_p5 <= tp_vwb_p4;
      tp_v_dirty_p5 <= tp_v_dirty_p4;
      tp_v_excl_p5 <= tp_v_excl_p4;
      tp_sn_take_p5 <= !tp_stop_p4 && tp_need_sn_p4;
      tp_sn_idx_p5 <= tp_sn_pick_p4;
      tp_snp_op_p5 <= tp_own_snp_p4 ? tp_snp_op_p4 : SNP_INV;
      tp_snp_tgt_p5 <= tp_own_snp_p4 ? tp_snp_tgt_p4 : tp_v_pres_p4;
      tp_snp_victim_p5 <= !tp_own_snp_p4 && !tp_mt_recall_p4;
      tp_snp_stash_p5 <= tp_rsnp_p4;
      tp_snp_line_p5 <= !tp_own_snp_p4;
      tp_gt_alloc_p5 <= tp_go_p4 && tp_need_gnt_p4;
      tp_gidx_p5 <= tp_gt_pick_p4;
      tp_gdrop_p5 <= tp_go_p4 && tp_gdrop_p4;
      tp_grant_p5 <= tp_grant_p4;
      tp_dc_valid_p5 <= tp_go_p4 && tp_dc_valid_n4;
      tp_dc_op_p5 <= tp_dc_op_n4;
      tp_rs_valid_p5 <= tp_go_p4 && tp_rs_valid_p4;
      tp_rs_op_p5 <= tp_rs_op_p4;
      tp_sa_now_p5 <= tp_go_p4 && tp_sa_now_p4;
      tp_sa_err_p5 <= tp_sa_err_p4;
      tp_occ_inc_p5 <= tp_go_p4 && (tp_occ_inc_p4 || (tp_miss_p4 && tp_stash_p4 && tp_full_p4));
      tp_inc_part_p5 <= tp_miss_p4 ? tp_part_p4 : tp_new_word_p4[WAY_PART+:PART_W];
      tp_occ_dec_p5 <= tp_go_p4 && (tp_miss_p4 || tp_mt_evict_p4) && tp_v_live_p4;
      tp_v_part_p5 <= tp_v_part_p4;
      tp_victim_addr_p5 <= {tp_victim_word_p4[WAY_TAG+:TAG_W], tp_addr_p4[SET_W-1:0]};
      tp_mt_clean_p5 <= tp_mt_clean_p4;
      tp_act_p5 <= tp_maint_p4 && !tp_scan_p4;
      tp_scan_p5 <= tp_scan_p4;
      tp_mt_ways_p5 <= tp_scan_ways_p4;
      tp_mt_retry_p5 <= tp_mt_retry_p4 || (tp_maint_p4 && tp_stop_p4);
      tp_mt_err_p5 <= tp_mt_err_p4;
      tp_charge_none_p5 <= !tp_alloc_op_p4 || tp_writego_p4;
      tp_charge_debit_p5 <= tp_core_read_p4;
      tp_pf_p5 <= tp_pf_p4;

      // Drop a prefetch that lacks an MSHR or a writeback entry instead of parking it
      tp_pf_drop_p5 <= tp_pf_p4 && (tp_pf_drop_p4 || tp_stop_p4);
      tp_pf_reason_p5 <= tp_pf_drop_p4 ? tp_pf_reason_p4 :
          ((tp_reason_p4 == PK_MSHR) ? PFD_MSHR : PFD_WB);
      tp_cancel_p5 <= tp_go_p4 && tp_pf_cancel_p4;
      tp_late_p5 <= tp_first_read_p4 && tp_pf_fill_p4 &&
          ((tp_go_p4 && tp_merge_p4) || tp_stop_p4 || tp_hsnp_p4);
    end
  end

  // Write arrays and issue commands (P5)

  assign tp_kind_p5 = tp_pay_p5[OFS_KIND+:OPK_W];
  assign tp_addr_p5 = tp_pay_p5[OFS_ADDR+:LINE_W];
  assign tp_gdrop_vec_p5 = tp_pay_p5[OFS_GDROP+:P_GRANTS];
  wire tp_op_p5 = tp_valid_p5 && !tp_pf_p5 &&
      ((tp_kind_p5 == OPK_CORE) || (tp_kind_p5 == OPK_STASH));
  reg [HOME_IDX_W-1:0] tp_gidx_home_p5;
  reg [HOME_IDX_W-1:0] tp_wb_home_p5;

  // Widen indices into home tags
  always @* begin
    tp_gidx_home_p5 = {HOME_IDX_W{1'b0}};
    tp_gidx_home_p5[GRANT_W-1:0] = tp_gidx_p5;
    tp_wb_home_p5 = {HOME_IDX_W{1'b0}};
    tp_wb_home_p5[WB_W-1:0] = tp_wb_idx_p5;
  end

  // Allocate or merge an MSHR
  always @* begin
    tp_ms_alloc_valid = tp_valid_p5 && tp_ms_take_p5;
    tp_ms_alloc_idx   = tp_ms_idx_p5;
    tp_ms_alloc_way   = tp_way_p5;
    tp_ms_alloc_kind  = tp_ms_kind_p5;
    tp_ms_alloc_grant = tp_grant_p5;
    tp_ms_alloc_gidx  = tp_gidx_p5;
    tp_ms_merge_valid = tp_valid_p5 && tp_ms_merge_p5;
    tp_ms_merge_idx   = tp_ms_idx_p5;
  end

  assign tp_ms_alloc_addr  = tp_addr_p5;
  assign tp_ms_alloc_core  = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_ms_alloc_txid  = tp_pay_p5[OFS_TXID+:TXID_W];
  assign tp_ms_alloc_beat  = tp_pay_p5[OFS_BEAT];
  assign tp_ms_alloc_part  = tp_pay_p5[OFS_PART+:PART_W];
  assign tp_ms_alloc_none  = tp_charge_none_p5;
  assign tp_ms_alloc_debit = tp_charge_debit_p5;
  assign tp_ms_alloc_stag  = tp_pay_p5[OFS_STAG+:STASH_TAG_W];
  assign tp_ms_alloc_data  = tp_pay_p5[OFS_DATA+:LINE_BITS];
  assign tp_ms_alloc_mask  = tp_pay_p5[OFS_MASK+:LINE_BYTES];
  assign tp_ms_merge_core  = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_ms_merge_txid  = tp_pay_p5[OFS_TXID+:TXID_W];
  assign tp_ms_merge_gidx  = tp_gidx_p5;

  // Allocate snoop and writeback entries
  always @* begin
    tp_sn_alloc_valid = tp_valid_p5 && tp_sn_take_p5;
    tp_sn_alloc_idx = tp_sn_idx_p5;
    tp_sn_alloc_op = tp_snp_op_p5;
    tp_sn_alloc_tgt = tp_snp_tgt_p5;
    tp_sn_alloc_addr = tp_snp_line_p5 ? tp_victim_addr_p5 : tp_addr_p5;
    tp_sn_alloc_way = tp_way_p5;
    tp_sn_alloc_victim = tp_snp_victim_p5;
    tp_sn_alloc_wb_valid = tp_snp_victim_p5 && tp_vwb_p5 && tp_v_excl_p5;
    tp_sn_alloc_stash = tp_snp_stash_p5;
    tp_wb_alloc_valid = tp_valid_p5 && tp_wb_take_p5;
    tp_wb_alloc_idx = tp_wb_idx_p5;
    tp_wb_alloc_kind = tp_writego_p5 ? WBK_WRITEGO : WBK_VICTIM;
    tp_wb_alloc_addr = tp_writego_p5 ? tp_addr_p5 : tp_victim_addr_p5;
    tp_wb_alloc_way = tp_way_p5;
    tp_wb_alloc_need_data = !tp_writego_p5 && tp_v_dirty_p5;
    tp_wb_alloc_need_snoop = !tp_writego_p5 && !tp_mt_clean_p5 && tp_v_excl_p5;
  end

  assign tp_sn_alloc_wb_idx = tp_wb_idx_p5;
  assign tp_sn_alloc_stag   = tp_pay_p5[OFS_STAG+:STASH_TAG_W];
  assign tp_wb_alloc_core   = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_wb_alloc_part   = tp_pay_p5[OFS_PART+:PART_W];
  assign tp_wb_alloc_none   = tp_charge_none_p5;
  assign tp_wb_alloc_debit  = tp_charge_debit_p5;

  // Issue data array command
  always @* begin
    tp_dc_valid = tp_valid_p5 && tp_dc_valid_p5;
    tp_dc_op = tp_dc_op_p5;
    tp_dc_way = tp_way_p5;
    tp_dc_addr = ((tp_dc_op_p5 == DC_RD_WB) || (tp_dc_op_p5 == DC_RD_WB_WR)) ? tp_victim_addr_p5 : tp_addr_p5;
    tp_dc_grant = tp_grant_p5;
    tp_dc_home = (tp_grant_p5 == GNT_RO) ? {HOME_LOCAL_W{1'b0}} : {HOME_GRANT, tp_gidx_home_p5};
  end

  assign tp_dc_set = tp_addr_p5[SET_W-1:0];
  assign tp_dc_wdata = tp_pay_p5[OFS_DATA+:LINE_BITS];
  assign tp_dc_wpoison = tp_pay_p5[OFS_POISON+:2];
  assign tp_dc_wmask = tp_pay_p5[OFS_MASK+:LINE_BYTES];
  assign tp_dc_wb_idx = tp_wb_idx_p5;
  assign tp_dc_core = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_dc_txid = tp_pay_p5[OFS_TXID+:TXID_W];
  assign tp_dc_beat = tp_pay_p5[OFS_BEAT];

  // Send dataless response
  always @* begin
    tp_rs_valid = tp_valid_p5 && tp_rs_valid_p5;
    tp_rs_op = tp_rs_op_p5;
    tp_rs_grant = (tp_rs_op_p5 == RSP_GRANT) ? tp_grant_p5 : GNT_NONE;
    if (tp_rs_op_p5 == RSP_GRANT) tp_rs_home = {HOME_GRANT, tp_gidx_home_p5};
    else if (tp_rs_op_p5 == RSP_WRITE_GO) tp_rs_home = {HOME_WBUF, tp_wb_home_p5};
    else tp_rs_home = {HOME_LOCAL_W{1'b0}};
  end

  assign tp_rs_core = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_rs_txid = tp_pay_p5[OFS_TXID+:TXID_W];

  // Acknowledge stash line
  // The port takes one acknowledgment per cycle, so a recall that ends in the snoop engine
  // waits for a cycle in which P5 acknowledges nothing.
  always @* begin
    sn_sa_ready = !(tp_valid_p5 && tp_sa_now_p5);
    tp_sa_valid = (tp_valid_p5 && tp_sa_now_p5) || sn_sa_valid;
    tp_sa_err   = sn_sa_ready ? 1'b0 : tp_sa_err_p5;
    tp_sa_tag   = sn_sa_ready ? sn_sa_tag : tp_pay_p5[OFS_STAG+:STASH_TAG_W];
    tp_sa_addr  = sn_sa_ready ? sn_sa_addr : tp_addr_p5;
  end

  // Report park, done, release and occupancy
  wire tp_ms_usable_p5 = |(ms_free & (tp_ms_low_p5 ? MS_MERGE_OPEN : {P_MSHRS{1'b1}}));
  wire tp_wb_usable_p5 = |(wb_free & WB_OPEN);
  wire tp_sn_usable_p5 = |(sn_free & SN_OPEN);
  wire tp_line_wake_p5 = tp_line_seen_p5 || tp_rel_line_p5;
  wire tp_set_wake_p5 = tp_set_seen_p5 || tp_rel_set_p5;
  wire tp_gnt_wake_p5 = tp_gnt_seen_p5 || (|tp_gt_freed);
  wire tp_win_wake_p5 = tp_win_seen_p5 || wc_win_wake;

  always @* begin
    tp_pk_valid  = tp_op_p5 && tp_park_p5;
    tp_pk_slot   = tp_pay_p5[OFS_SLOT+:WAIT_W];
    tp_pk_reason = tp_reason_p5;
    case (tp_reason_p5)
      PK_LINE: tp_pk_wake = tp_line_wake_p5;
      PK_MSHR: tp_pk_wake = tp_early_park_p5 ? tp_line_wake_p5 : tp_ms_usable_p5;
      PK_WB: tp_pk_wake = tp_wb_usable_p5;
      PK_SNP: tp_pk_wake = tp_sn_usable_p5;
      PK_GRANT: tp_pk_wake = tp_early_park_p5 ? tp_gnt_wake_p5 : (|tp_gt_free);
      PK_WAY: tp_pk_wake = tp_set_wake_p5 || tp_gnt_wake_p5;
      PK_WIN: tp_pk_wake = tp_win_wake_p5;
      default: tp_pk_wake = 1'b0;
    endcase
    tp_dn_valid = tp_op_p5 && tp_done_p5;
    tp_dn_slot = tp_pay_p5[OFS_SLOT+:WAIT_W];
    tp_rel_valid = tp_valid_p5 && tp_tag_we_p5 && (tp_kind_p5 != OPK_INIT);
    tp_rel_addr = tp_act_p5 ? tp_victim_addr_p5 : tp_addr_p5;
    tp_rs_unresv = (tp_valid_p5 && !tp_pf_p5 && (tp_kind_p5 == OPK_CORE)) ?
        (tp_park_p5 ? 2'd2 : tp_unresv_p5) : 2'd0;
    tp_mt_done = tp_valid_p5 && tp_mt_done_p5;
    tp_mt_set = tp_addr_p5[SET_W-1:0];
    tp_mt_scan = tp_scan_p5;
    tp_mt_ways = tp_mt_ways_p5;
    tp_mt_retry = tp_mt_retry_p5;
    tp_mt_err = tp_mt_err_p5;
    tp_occ_inc = (tp_valid_p5 && tp_occ_inc_p5) ? (PART_ONE << tp_inc_part_p5) : {PARTS{1'b0}};
    tp_occ_dec = (tp_valid_p5 && tp_occ_dec_p5) ? (PART_ONE << tp_v_part_p5) : {PARTS{1'b0}};
  end

  // Cancel a prefetch fill, report prefetch drops and late reads
  assign tp_ms_cancel_valid = tp_valid_p5 && tp_cancel_p5;
  assign tp_ms_cancel_idx = tp_ms_idx_p5;
  assign tp_ms_cancel_addr = tp_addr_p5;
  assign tp_pf_drop = tp_valid_p5 && tp_pf_drop_p5;
  assign tp_pf_drop_reason = tp_pf_reason_p5;
  assign tp_pf_late = tp_valid_p5 && tp_late_p5;

endmodule
