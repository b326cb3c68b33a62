// Tag pipeline

module isl_tag_pipe (
    clk,
    rst_n,
    fe_op_valid_p1,
    fe_op_kind_p1,
    fe_op_slot_p1,
    fe_op_replay_p1,
    fe_op_addr_p1,
    fe_op_core_p1,
    fe_op_req_p1,
    fe_op_beat_p1,
    fe_op_txid_p1,
    fe_op_part_p1,
    fe_op_pin_p1,
    fe_op_stag_p1,
    fe_op_mask_p1,
    fe_op_data_p1,
    fe_op_poison_p1,
    fe_op_tgt_p1,
    fe_op_grant_p1,
    fe_op_dirty_p1,
    fe_op_err_p1,
    fe_op_sack_p1,
    fe_op_snp_p1,
    fe_op_hasdata_p1,
    fe_op_gdrop_p1,
    fe_op_mnt_p1,
    fe_op_way_p1,
    fe_op_range_p1,
    fe_op_base_p1,
    fe_op_limit_p1,
    fe_op_pf_p1,
    tp_pk_valid,
    tp_pk_slot,
    tp_pk_reason,
    tp_pk_wake,
    tp_dn_valid,
    tp_dn_slot,
    tp_rel_valid,
    tp_rel_addr,
    tp_rs_unresv,
    tp_gt_free,
    tp_mt_done,
    tp_mt_set,
    tp_mt_scan,
    tp_mt_ways,
    tp_mt_retry,
    tp_mt_err,
    tp_lk_addr_p1,
    ms_lk_hit_p2,
    ms_lk_idx_p2,
    ms_lk_ib_hit_p2,
    ms_lk_wmask_p2,
    ms_lk_ib_pf_p2,
    ms_pf,
    ms_pf_tgt,
    ms_cancel,
    sn_lk_hit_p2,
    sn_lk_wmask_p2,
    wb_lk_block_p2,
    wb_lk_fwd_p2,
    wb_lk_wmask_p2,
    ms_mergeable,
    ms_class,
    ms_rel_valid,
    ms_rel_addr,
    sn_rel_valid,
    sn_rel_addr,
    wb_rel_valid,
    wb_rel_addr,
    wat_rel_valid,
    wat_rel_addr,
    ms_free,
    sn_free,
    wb_free,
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
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    cf_gen,
    cf_masks,
    cf_pinned,
    cf_win_base,
    cf_win_limit,
    cf_win_en,
    tp_gen,
    tp_act_win_base,
    tp_act_win_limit,
    tp_act_win_en,
    wc_win_state,
    wc_win_recalled,
    wc_win_wake,
    tp_err_valid,
    tp_err_kind,
    tp_err_addr,
    tp_err_info,
    tp_err_more,
    tp_occ_inc,
    tp_occ_dec,
    bw_hold,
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
  `include "isl_regs.vh"
  `include "isl_tag_fields.vh"

  input clk;
  input rst_n;
  input fe_op_valid_p1;
  input [OPK_W-1:0] fe_op_kind_p1;
  input [WAIT_W-1:0] fe_op_slot_p1;
  input fe_op_replay_p1;
  input [LINE_W-1:0] fe_op_addr_p1;
  input [CORE_W-1:0] fe_op_core_p1;
  input [REQ_OP_W-1:0] fe_op_req_p1;
  input fe_op_beat_p1;
  input [TXID_W-1:0] fe_op_txid_p1;
  input [PART_W-1:0] fe_op_part_p1;
  input fe_op_pin_p1;
  input [STASH_TAG_W-1:0] fe_op_stag_p1;
  input [LINE_BYTES-1:0] fe_op_mask_p1;
  input [LINE_BITS-1:0] fe_op_data_p1;
  input [1:0] fe_op_poison_p1;
  input [P_CORES-1:0] fe_op_tgt_p1;
  input [GNT_W-1:0] fe_op_grant_p1;
  input fe_op_dirty_p1;
  input fe_op_err_p1;
  input fe_op_sack_p1;
  input [SNP_OP_W-1:0] fe_op_snp_p1;
  input fe_op_hasdata_p1;
  input [P_GRANTS-1:0] fe_op_gdrop_p1;
  input [MNT_OP_W-1:0] fe_op_mnt_p1;
  input [WAY_W-1:0] fe_op_way_p1;
  input fe_op_range_p1;
  input [PAGE_W-1:0] fe_op_base_p1;
  input [PAGE_W-1:0] fe_op_limit_p1;
  input fe_op_pf_p1;
  output tp_pk_valid;
  output [WAIT_W-1:0] tp_pk_slot;
  output [PK_W-1:0] tp_pk_reason;
  output tp_pk_wake;
  output tp_dn_valid;
  output [WAIT_W-1:0] tp_dn_slot;
  output tp_rel_valid;
  output [LINE_W-1:0] tp_rel_addr;
  output [1:0] tp_rs_unresv;
  output [P_GRANTS-1:0] tp_gt_free;
  output tp_mt_done;
  output [SET_W-1:0] tp_mt_set;
  output tp_mt_scan;
  output [P_WAYS-1:0] tp_mt_ways;
  output tp_mt_retry;
  output tp_mt_err;
  output [LINE_W-1:0] tp_lk_addr_p1;
  input ms_lk_hit_p2;
  input [MSHR_W-1:0] ms_lk_idx_p2;
  input ms_lk_ib_hit_p2;
  input [P_WAYS-1:0] ms_lk_wmask_p2;
  input ms_lk_ib_pf_p2;
  input [P_MSHRS-1:0] ms_pf;
  input [P_MSHRS-1:0] ms_pf_tgt;
  input [P_MSHRS-1:0] ms_cancel;
  input sn_lk_hit_p2;
  input [P_WAYS-1:0] sn_lk_wmask_p2;
  input wb_lk_block_p2;
  input wb_lk_fwd_p2;
  input [P_WAYS-1:0] wb_lk_wmask_p2;
  input [P_MSHRS-1:0] ms_mergeable;
  input [P_MSHRS*GNT_W-1:0] ms_class;
  input ms_rel_valid;
  input [LINE_W-1:0] ms_rel_addr;
  input sn_rel_valid;
  input [LINE_W-1:0] sn_rel_addr;
  input wb_rel_valid;
  input [LINE_W-1:0] wb_rel_addr;
  input wat_rel_valid;
  input [LINE_W-1:0] wat_rel_addr;
  input [P_MSHRS-1:0] ms_free;
  input [P_SNPS-1:0] sn_free;
  input [P_WBS-1:0] wb_free;
  output tp_ms_alloc_valid;
  output [MSHR_W-1:0] tp_ms_alloc_idx;
  output [LINE_W-1:0] tp_ms_alloc_addr;
  output [WAY_W-1:0] tp_ms_alloc_way;
  output [MSK_W-1:0] tp_ms_alloc_kind;
  output [CORE_W-1:0] tp_ms_alloc_core;
  output [TXID_W-1:0] tp_ms_alloc_txid;
  output tp_ms_alloc_beat;
  output [GNT_W-1:0] tp_ms_alloc_grant;
  output [GRANT_W-1:0] tp_ms_alloc_gidx;
  output [PART_W-1:0] tp_ms_alloc_part;
  output tp_ms_alloc_none;
  output tp_ms_alloc_debit;
  output [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  output [LINE_BITS-1:0] tp_ms_alloc_data;
  output [LINE_BYTES-1:0] tp_ms_alloc_mask;
  output tp_ms_merge_valid;
  output [MSHR_W-1:0] tp_ms_merge_idx;
  output [CORE_W-1:0] tp_ms_merge_core;
  output [TXID_W-1:0] tp_ms_merge_txid;
  output [GRANT_W-1:0] tp_ms_merge_gidx;
  output tp_sn_alloc_valid;
  output [SNP_W-1:0] tp_sn_alloc_idx;
  output [SNP_OP_W-1:0] tp_sn_alloc_op;
  output [P_CORES-1:0] tp_sn_alloc_tgt;
  output [LINE_W-1:0] tp_sn_alloc_addr;
  output [WAY_W-1:0] tp_sn_alloc_way;
  output tp_sn_alloc_victim;
  output tp_sn_alloc_wb_valid;
  output [WB_W-1:0] tp_sn_alloc_wb_idx;
  output tp_sn_alloc_stash;
  output [STASH_TAG_W-1:0] tp_sn_alloc_stag;
  output tp_wb_alloc_valid;
  output [WB_W-1:0] tp_wb_alloc_idx;
  output [WBK_W-1:0] tp_wb_alloc_kind;
  output [LINE_W-1:0] tp_wb_alloc_addr;
  output [WAY_W-1:0] tp_wb_alloc_way;
  output [CORE_W-1:0] tp_wb_alloc_core;
  output tp_wb_alloc_need_data;
  output tp_wb_alloc_need_snoop;
  output [PART_W-1:0] tp_wb_alloc_part;
  output tp_wb_alloc_none;
  output tp_wb_alloc_debit;
  output tp_dc_valid;
  output [DC_OP_W-1:0] tp_dc_op;
  output [SET_W-1:0] tp_dc_set;
  output [WAY_W-1:0] tp_dc_way;
  output [LINE_W-1:0] tp_dc_addr;
  output [LINE_BITS-1:0] tp_dc_wdata;
  output [1:0] tp_dc_wpoison;
  output [LINE_BYTES-1:0] tp_dc_wmask;
  output [WB_W-1:0] tp_dc_wb_idx;
  output [CORE_W-1:0] tp_dc_core;
  output [TXID_W-1:0] tp_dc_txid;
  output [GNT_W-1:0] tp_dc_grant;
  output [HOME_LOCAL_W-1:0] tp_dc_home;
  output tp_dc_beat;
  output tp_rs_valid;
  output [CORE_W-1:0] tp_rs_core;
  output [RSP_OP_W-1:0] tp_rs_op;
  output [TXID_W-1:0] tp_rs_txid;
  output [GNT_W-1:0] tp_rs_grant;
  output [HOME_LOCAL_W-1:0] tp_rs_home;
  output tp_sa_valid;
  output [STASH_TAG_W-1:0] tp_sa_tag;
  output tp_sa_err;
  output [LINE_W-1:0] tp_sa_addr;
  input sn_sa_valid;
  output sn_sa_ready;
  input [STASH_TAG_W-1:0] sn_sa_tag;
  input [LINE_W-1:0] sn_sa_addr;
  input [P_CORES-1:0] xb_sr_valid;
  input [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  input [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  input [GEN_W-1:0] cf_gen;
  input [PARTS*P_WAYS-1:0] cf_masks;
  input [P_WAYS-1:0] cf_pinned;
  input [WINDOWS*PAGE_W-1:0] cf_win_base;
  input [WINDOWS*PAGE_W-1:0] cf_win_limit;
  input [WINDOWS-1:0] cf_win_en;
  output [GEN_W-1:0] tp_gen;
  output reg [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  output reg [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  output reg [WINDOWS-1:0] tp_act_win_en;
  input [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  input [WINDOWS-1:0] wc_win_recalled;
  input wc_win_wake;
  output tp_err_valid;
  output [2:0] tp_err_kind;
  output [LINE_W-1:0] tp_err_addr;
  output [INFO_W-1:0] tp_err_info;
  output tp_err_more;
  output [PARTS-1:0] tp_occ_inc;
  output [PARTS-1:0] tp_occ_dec;
  input [PARTS-1:0] bw_hold;
  output tp_ms_cancel_valid;
  output [MSHR_W-1:0] tp_ms_cancel_idx;
  output [LINE_W-1:0] tp_ms_cancel_addr;
  output tp_pf_drop;
  output [PFD_W-1:0] tp_pf_drop_reason;
  output tp_pf_late;

  integer w;

  // Hold the active configuration

  reg tp_act_loaded;
  reg [GEN_W-1:0] tp_act_gen;
  reg [PARTS*P_WAYS-1:0] tp_act_masks;
  reg [P_WAYS-1:0] tp_act_pinned;

  // Adopt committed set between slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_act_loaded <= 1'b0;
      tp_act_gen <= {GEN_W{1'b0}};
      tp_act_masks <= {PARTS * P_WAYS{1'b0}};
      tp_act_pinned <= {P_WAYS{1'b0}};
      tp_act_win_base <= {WINDOWS * PAGE_W{1'b0}};
      tp_act_win_limit <= {WINDOWS * PAGE_W{1'b0}};
      tp_act_win_en <= {WINDOWS{1'b0}};
    end else if (!tp_act_loaded || (cf_gen != tp_act_gen)) begin
      tp_act_loaded <= 1'b1;
      tp_act_gen <= cf_gen;
      tp_act_masks <= cf_masks;
      tp_act_pinned <= cf_pinned;
      tp_act_win_base <= cf_win_base;
      tp_act_win_limit <= cf_win_limit;
      tp_act_win_en <= cf_win_en;
    end
  end

  assign tp_gen = tp_act_gen;

  // Read arrays and start lookups (P1)

  wire [PAY_W-1:0] tp_pay_p1;
  wire [TAG_SET_W-1:0] tp_rd_tag_p2;
  wire [REPL_CELL_W-1:0] tp_rd_repl_p2;
  reg tp_valid_p2;
  reg [PAY_W-1:0] tp_pay_p2;

  // Pack op fields
  assign tp_pay_p1 = {
    fe_op_replay_p1,
    fe_op_pf_p1,
    fe_op_gdrop_p1,
    fe_op_hasdata_p1,
    fe_op_snp_p1,
    fe_op_sack_p1,
    fe_op_err_p1,
    fe_op_dirty_p1,
    fe_op_grant_p1,
    fe_op_tgt_p1,
    fe_op_poison_p1,
    fe_op_data_p1,
    fe_op_mask_p1,
    fe_op_stag_p1,
    fe_op_pin_p1,
    fe_op_part_p1,
    fe_op_txid_p1,
    fe_op_beat_p1,
    fe_op_req_p1,
    fe_op_core_p1,
    fe_op_addr_p1,
    fe_op_slot_p1,
    fe_op_kind_p1
  };

  assign tp_lk_addr_p1 = fe_op_addr_p1;

  // Declare the stage outputs ahead of their users
  wire tp_valid_p5;
  wire [LINE_W-1:0] tp_addr_p5;
  wire [OPK_W-1:0] tp_kind_p5;
  wire [P_GRANTS-1:0] tp_gdrop_vec_p5;
  wire tp_tag_we_p5;
  wire tp_repl_we_p5;
  wire [TAG_SET_W-1:0] tp_tag_set_p5;
  wire [REPL_WORD_W-1:0] tp_repl_word_p5;
  wire tp_gt_alloc_p5;
  wire [GRANT_W-1:0] tp_gidx_p5;
  wire [WAY_W-1:0] tp_way_p5;
  wire tp_gdrop_p5;
  wire tp_valid_p4;
  wire [PAY_W-1:0] tp_pay_p4;
  wire [TAG_SET_W-1:0] tp_tag_set_p4;
  wire [REPL_WORD_W-1:0] tp_repl_p4;
  wire tp_rperr_p4;
  wire [P_WAYS-1:0] tp_hit_onehot_p4;
  wire [WAY_W-1:0] tp_hit_way_p4;
  wire [P_WAYS-1:0] tp_victim_onehot_p4;
  wire [WAY_W-1:0] tp_victim_way_p4;
  wire [WAY_WORD_W-1:0] tp_victim_word_p4;
  wire tp_victim_pinned_p4;
  wire [P_WAYS-1:0] tp_age_mask_p4;
  wire [RRPV_W-1:0] tp_gap_p4;
  wire [MSHR_W-1:0] tp_ms_idx_p4;
  wire tp_ms_stale_p4;
  wire tp_line_seen_p4;
  wire tp_set_seen_p4;
  wire tp_gnt_seen_p4;
  wire tp_park_p4;
  wire [PK_W-1:0] tp_park_reason_p4;
  wire tp_miss_p4;
  wire tp_need_ms_p4;
  wire [MSK_W-1:0] tp_ms_kind_p4;
  wire tp_ms_low_p4;
  wire tp_merge_p4;
  wire tp_need_gnt_p4;
  wire [GNT_W-1:0] tp_grant_p4;
  wire tp_hsnp_p4;
  wire tp_rsnp_p4;
  wire [SNP_OP_W-1:0] tp_snp_op_p4;
  wire [P_CORES-1:0] tp_snp_tgt_p4;
  wire tp_writego_p4;
  wire tp_dc_valid_p4;
  wire [DC_OP_W-1:0] tp_dc_op_p4;
  wire tp_rs_valid_p4;
  wire [RSP_OP_W-1:0] tp_rs_op_p4;
  wire tp_sa_now_p4;
  wire tp_sa_err_p4;
  wire tp_tag_wr_p4;
  wire [WAY_WORD_W-1:0] tp_new_word_p4;
  wire tp_repl_hit_p4;
  wire tp_occ_inc_p4;
  wire tp_gdrop_p4;
  wire tp_done_p4;
  wire [1:0] tp_unresv_p4;
  wire tp_mt_done_p4;
  wire tp_init_p4;
  wire tp_win_seen_p4;
  wire [P_WAYS-1:0] tp_perr_p4;
  wire [MNT_OP_W-1:0] tp_mnt_p4;
  wire tp_scan_p4;
  wire [P_WAYS-1:0] tp_scan_in_p4;
  wire tp_mt_clean_p4;
  wire tp_mt_recall_p4;
  wire tp_mt_evict_p4;
  wire tp_mt_sweep_p4;
  wire tp_mt_retry_p4;
  wire tp_mt_err_p4;
  wire tp_pf_p4;
  wire tp_pf_fill_p4;
  wire tp_pf_drop_p4;
  wire [PFD_W-1:0] tp_pf_reason_p4;
  wire tp_pf_cancel_p4;
  wire tp_pf_p5;

  // Add the replacement parity bit in P5
  // The new word settles late in P4, so its parity tree waits for the register.
  wire [REPL_CELL_W-1:0] tp_repl_p5 = {^tp_repl_word_p5, tp_repl_word_p5};

  isl_tag_arrays #(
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
  ) u_arrays (
      .clk(clk),
      .rst_n(rst_n),
      .ta_rd_valid_p1(fe_op_valid_p1),
      .ta_rd_set_p1(fe_op_addr_p1[SET_W-1:0]),
      .ta_rd_tag_p2(tp_rd_tag_p2),
      .ta_rd_repl_p2(tp_rd_repl_p2),
      .ta_wr_tag_p5(tp_valid_p5 && tp_tag_we_p5),
      .ta_wr_repl_p5(tp_valid_p5 && tp_repl_we_p5),
      .ta_wr_set_p5(tp_addr_p5[SET_W-1:0]),
      .ta_wr_tag_word_p5(tp_tag_set_p5),
      .ta_wr_repl_word_p5(tp_repl_p5)
  );

  // Track grants awaiting CompAck
  wire [P_GRANTS-1:0] tp_gt_match_p2;
  wire [P_GRANTS-1:0] tp_gt_smatch_p2;
  wire [P_GRANTS*CORE_W-1:0] tp_gt_core;
  wire [P_GRANTS*WAY_W-1:0] tp_gt_way;
  wire [P_GRANTS-1:0] tp_gt_freed;
  wire tp_gt_proto_valid;
  wire [INFO_W-1:0] tp_gt_proto_info;
  wire tp_gt_proto_more;

  isl_grant_tab #(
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
  ) u_grants (
      .clk(clk),
      .rst_n(rst_n),
      .gt_lk_valid_p1(fe_op_valid_p1),
      .gt_lk_addr_p1(fe_op_addr_p1),
      .gt_lk_match_p2(tp_gt_match_p2),
      .gt_lk_smatch_p2(tp_gt_smatch_p2),
      .gt_ent_core(tp_gt_core),
      .gt_ent_way(tp_gt_way),
      .gt_free(tp_gt_free),
      .gt_freed(tp_gt_freed),
      .gt_alloc_valid(tp_valid_p5 && tp_gt_alloc_p5),
      .gt_alloc_idx(tp_gidx_p5),
      .gt_alloc_addr(tp_addr_p5),
      .gt_alloc_core(tp_ms_alloc_core),
      .gt_alloc_way(tp_way_p5),
      .gt_drop_valid(tp_valid_p5 && tp_gdrop_p5),
      .gt_drop(tp_gdrop_vec_p5),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .gt_proto_valid(tp_gt_proto_valid),
      .gt_proto_info(tp_gt_proto_info),
      .gt_proto_more(tp_gt_proto_more)
  );

  // Watch releases in every stage for the wake race
  reg tp_line_seen_p2;
  reg tp_set_seen_p2;
  wire [5*LINE_W-1:0] tp_stage_addr;
  wire [4:0] tp_rel_line;
  wire [4:0] tp_rel_set;
  wire [LINE_W-1:0] tp_addr_p2 = tp_pay_p2[OFS_ADDR+:LINE_W];
  wire [LINE_W-1:0] tp_addr_p3;
  wire [LINE_W-1:0] tp_addr_p4;

  assign tp_addr_p4 = tp_pay_p4[OFS_ADDR+:LINE_W];

  assign tp_stage_addr = {tp_addr_p5, tp_addr_p4, tp_addr_p3, tp_addr_p2, fe_op_addr_p1};

  genvar s;
  generate
    for (s = 0; s < 5; s = s + 1) begin : g_rel
      wire [LINE_W-1:0] stage_addr = tp_stage_addr[s*LINE_W+:LINE_W];
      assign tp_rel_line[s] = (ms_rel_valid && (ms_rel_addr == stage_addr)) ||
          (sn_rel_valid && (sn_rel_addr == stage_addr)) ||
          (wb_rel_valid && (wb_rel_addr == stage_addr)) ||
          (wat_rel_valid && (wat_rel_addr == stage_addr));
      assign tp_rel_set[s] = (ms_rel_valid && (ms_rel_addr[SET_W-1:0] == stage_addr[SET_W-1:0])) ||
          (sn_rel_valid && (sn_rel_addr[SET_W-1:0] == stage_addr[SET_W-1:0])) ||
          (wb_rel_valid && (wb_rel_addr[SET_W-1:0] == stage_addr[SET_W-1:0])) ||
          (wat_rel_valid && (wat_rel_addr[SET_W-1:0] == stage_addr[SET_W-1:0])) ||
          (tp_rel_valid && (tp_rel_addr[SET_W-1:0] == stage_addr[SET_W-1:0]));
    end
  endgenerate

  // Register P1
  reg tp_win_seen_p2;
  reg [MNT_OP_W-1:0] tp_mnt_p2;
  reg [WAY_W-1:0] tp_mway_p2;
  reg tp_scan_p2;
  reg [PAGE_W-1:0] tp_base_p2;
  reg [PAGE_W-1:0] tp_limit_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p2 <= 1'b0;
      tp_line_seen_p2 <= 1'b0;
      tp_set_seen_p2 <= 1'b0;
      tp_win_seen_p2 <= 1'b0;
    end else begin
      tp_valid_p2 <= fe_op_valid_p1;
      tp_line_seen_p2 <= tp_rel_line[0];
      tp_set_seen_p2 <= tp_rel_set[0];
      tp_win_seen_p2 <= wc_win_wake;
    end
  end

  always @(posedge clk) begin
    if (fe_op_valid_p1) begin
      tp_pay_p2   <= tp_pay_p1;
      tp_mnt_p2   <= fe_op_mnt_p1;
      tp_mway_p2  <= fe_op_way_p1;
      tp_scan_p2  <= fe_op_range_p1;
      tp_base_p2  <= fe_op_base_p1;
      tp_limit_p2 <= fe_op_limit_p1;
    end
  end

  // Compare tags and check parity (P2)

  wire [OPK_W-1:0] tp_kind_p2 = tp_pay_p2[OFS_KIND+:OPK_W];
  wire [TAG_W-1:0] tp_optag_p2 = tp_addr_p2[LINE_W-1:SET_W];
  wire tp_check_p2 = tp_valid_p2 && (tp_kind_p2 != OPK_INIT);
  wire [P_WAYS-1:0] tp_hit_p2;
  wire [P_WAYS-1:0] tp_perr_p2;
  wire tp_rperr_p2 = tp_check_p2 && (^tp_rd_repl_p2);
  reg [P_WAYS-1:0] tp_gt_wmask_p2;
  wire [REPL_WORD_W-1:0] tp_repl_init;

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_cmp
      wire [WAY_CELL_W-1:0] way_cell = tp_rd_tag_p2[s*WAY_CELL_W+:WAY_CELL_W];
      assign tp_perr_p2[s] = tp_check_p2 && (^way_cell);
      assign tp_hit_p2[s] = way_cell[WAY_VALID] && !tp_perr_p2[s] &&
          (way_cell[WAY_TAG+:TAG_W] == tp_optag_p2);
    end
  endgenerate

  // Map grant entries of this set to ways
  always @* begin
    tp_gt_wmask_p2 = {P_WAYS{1'b0}};
    for (w = 0; w < P_GRANTS; w = w + 1) begin
      if (tp_gt_smatch_p2[w]) tp_gt_wmask_p2[tp_gt_way[w*WAY_W+:WAY_W]] = 1'b1;
    end
  end

  // Reset replacement word, ranks as way indices
  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_repl_init
      localparam [RANK_W-1:0] RANK_VALUE = s;
      assign tp_repl_init[s*RRPV_W+:RRPV_W] = RRPV_MAX;
      assign tp_repl_init[RRPV_SET_W+s*RANK_W+:RANK_W] = RANK_VALUE;
    end
  endgenerate

  // Compare the line's page with the active windows
  wire tp_maint_p2 = (tp_kind_p2 == OPK_MAINT);
  wire [PAGE_W-1:0] tp_page_p2 = tp_addr_p2[LINE_W-1:LINE_W-PAGE_W];
  reg tp_win_ro_p2;
  reg tp_win_recalled_p2;
  reg tp_win_closing_p2;

  always @* begin
    tp_win_ro_p2 = 1'b0;
    tp_win_recalled_p2 = 1'b0;
    tp_win_closing_p2 = 1'b0;
    for (w = 0; w < WINDOWS; w = w + 1) begin
      if ((tp_page_p2 >= tp_act_win_base[w*PAGE_W+:PAGE_W]) &&
          (tp_page_p2 <= tp_act_win_limit[w*PAGE_W+:PAGE_W])) begin
        case (wc_win_state[w*WIN_ST_W+:WIN_ST_W])
          WIN_OPENING: begin
            tp_win_ro_p2 = 1'b1;
            if (wc_win_recalled[w]) tp_win_recalled_p2 = 1'b1;
          end
          WIN_OPEN: begin
            tp_win_ro_p2 = 1'b1;
            tp_win_recalled_p2 = 1'b1;
          end
          WIN_CLOSING: tp_win_closing_p2 = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Note a prefetch fill on the line, and whether a stash may take it
  wire tp_ms_pf_p2 = ms_lk_hit_p2 && ms_pf[ms_lk_idx_p2] && !ms_cancel[ms_lk_idx_p2];
  wire tp_pf_fill_p2 = tp_ms_pf_p2 || (ms_lk_ib_hit_p2 && ms_lk_ib_pf_p2);
  wire tp_pf_free_p2 = (tp_ms_pf_p2 && !ms_pf_tgt[ms_lk_idx_p2]) ||
      (ms_lk_ib_hit_p2 && ms_lk_ib_pf_p2);

  // Find the ways whose line has a holder, ahead of the P3 victim choice
  wire [P_WAYS-1:0] tp_holder_p2;

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_holder
      assign tp_holder_p2[s] = tp_rd_tag_p2[s*WAY_CELL_W+WAY_EXCL] ||
          (|tp_rd_tag_p2[s*WAY_CELL_W+WAY_PRES+:P_CORES]);
    end
  endgenerate

  // Select the way a maintenance op acts on
  wire [WAY_WORD_W-1:0] tp_mt_word_p2 = tp_rd_tag_p2[tp_mway_p2*WAY_CELL_W+:WAY_WORD_W];

  reg tp_valid_p3;
  reg [PAY_W-1:0] tp_pay_p3;
  reg [TAG_SET_W-1:0] tp_tag_set_p3;
  reg [REPL_WORD_W-1:0] tp_repl_p3;
  reg tp_rperr_p3;
  reg [P_WAYS-1:0] tp_hit_p3;
  reg [P_WAYS-1:0] tp_perr_p3;
  reg tp_ms_hit_p3;
  reg [MSHR_W-1:0] tp_ms_idx_p3;

  // Note an MSHR that was free at any point after its lookup
  // It may have been given to another line, so a merge into it must not go ahead.
  reg tp_ms_stale_p3;
  reg tp_ib_hit_p3;
  reg tp_sn_hit_p3;
  reg tp_wb_block_p3;
  reg [P_WAYS-1:0] tp_busy_wmask_p3;
  reg [P_GRANTS-1:0] tp_gmatch_p3;
  reg tp_line_seen_p3;
  reg tp_set_seen_p3;
  reg tp_gnt_seen_p3;
  reg [P_WAYS-1:0] tp_part_mask_p3;
  reg [P_WAYS-1:0] tp_pinned_p3;
  reg tp_win_seen_p3;
  reg tp_win_ro_p3;
  reg tp_win_recalled_p3;
  reg tp_win_closing_p3;
  reg [MNT_OP_W-1:0] tp_mnt_p3;
  reg [WAY_W-1:0] tp_mway_p3;
  reg tp_scan_p3;
  reg [PAGE_W-1:0] tp_base_p3;
  reg [PAGE_W-1:0] tp_limit_p3;
  reg [WAY_WORD_W-1:0] tp_mt_word_p3;
  reg tp_pf_fill_p3;
  reg tp_pf_free_p3;
  reg tp_wb_any_p3;
  reg [P_WAYS-1:0] tp_holder_p3;

  // Register P2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p3 <= 1'b0;
      tp_line_seen_p3 <= 1'b0;
      tp_set_seen_p3 <= 1'b0;
      tp_gnt_seen_p3 <= 1'b0;
      tp_win_seen_p3 <= 1'b0;
    end else begin
      tp_valid_p3 <= tp_valid_p2;
      tp_line_seen_p3 <= tp_line_seen_p2 || tp_rel_line[1];
      tp_set_seen_p3 <= tp_set_seen_p2 || tp_rel_set[1];
      tp_win_seen_p3 <= tp_win_seen_p2 || wc_win_wake;

      // Note a grant freed in P2, which the grant lookup registered in P1 still shows as held
      tp_gnt_seen_p3 <= |tp_gt_freed;
    end
  end

  always @(posedge clk) begin
    if (tp_valid_p2) begin
      tp_pay_p3 <= tp_pay_p2;
      tp_tag_set_p3 <= tp_rd_tag_p2;
      tp_repl_p3 <= tp_rperr_p2 ? tp_repl_init : tp_rd_repl_p2[REPL_WORD_W-1:0];
      tp_rperr_p3 <= tp_rperr_p2;
      tp_hit_p3 <= tp_maint_p2 ? {P_WAYS{1'b0}} : tp_hit_p2;
      tp_perr_p3 <= tp_perr_p2;
      tp_win_ro_p3 <= tp_win_ro_p2;
      tp_win_recalled_p3 <= tp_win_recalled_p2;
      tp_win_closing_p3 <= tp_win_closing_p2;
      tp_mnt_p3 <= tp_mnt_p2;
      tp_mway_p3 <= tp_mway_p2;
      tp_scan_p3 <= tp_scan_p2;
      tp_base_p3 <= tp_base_p2;
      tp_limit_p3 <= tp_limit_p2;
      tp_mt_word_p3 <= tp_mt_word_p2;
      tp_ms_hit_p3 <= ms_lk_hit_p2;
      tp_ms_idx_p3 <= ms_lk_idx_p2;
      tp_ms_stale_p3 <= ms_free[ms_lk_idx_p2];
      tp_ib_hit_p3 <= ms_lk_ib_hit_p2;
      tp_sn_hit_p3 <= sn_lk_hit_p2;
      tp_wb_block_p3 <= wb_lk_block_p2;
      tp_busy_wmask_p3 <= ms_lk_wmask_p2 | sn_lk_wmask_p2 | wb_lk_wmask_p2 | tp_gt_wmask_p2;
      tp_gmatch_p3 <= tp_gt_match_p2 & ~tp_gt_freed;
      tp_pf_fill_p3 <= tp_pf_fill_p2;
      tp_pf_free_p3 <= tp_pf_free_p2;
      tp_wb_any_p3 <= wb_lk_block_p2 || wb_lk_fwd_p2;
      tp_holder_p3 <= tp_holder_p2;
    end
  end

  assign tp_addr_p3 = tp_pay_p3[OFS_ADDR+:LINE_W];

  // Read the active set once per op, at the end of P2, so every allocation sees one generation
  always @(posedge clk) begin
    if (tp_valid_p2) begin
      tp_part_mask_p3 <= tp_act_masks[tp_pay_p2[OFS_PART+:PART_W]*P_WAYS+:P_WAYS];
      tp_pinned_p3 <= tp_act_pinned;
    end
  end

  // Decide coherence and choose victim (P3)
  isl_tag_choose #(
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
  ) u_choose (
      .clk(clk),
      .rst_n(rst_n),
      .ms_class(ms_class),
      .ms_free(ms_free),
      .tp_ms_alloc_valid(tp_ms_alloc_valid),
      .tp_ms_alloc_idx(tp_ms_alloc_idx),
      .tp_ms_alloc_beat(tp_ms_alloc_beat),
      .wc_win_wake(wc_win_wake),
      .tp_gt_core(tp_gt_core),
      .tp_gt_freed(tp_gt_freed),
      .tp_gt_proto_valid(tp_gt_proto_valid),
      .tp_gt_proto_info(tp_gt_proto_info),
      .tp_gt_proto_more(tp_gt_proto_more),
      .tp_rel_line_p3(tp_rel_line[2]),
      .tp_rel_set_p3(tp_rel_set[2]),
      .tp_valid_p3(tp_valid_p3),
      .tp_pay_p3(tp_pay_p3),
      .tp_tag_set_p3(tp_tag_set_p3),
      .tp_repl_p3(tp_repl_p3),
      .tp_rperr_p3(tp_rperr_p3),
      .tp_hit_p3(tp_hit_p3),
      .tp_perr_p3(tp_perr_p3),
      .tp_ms_hit_p3(tp_ms_hit_p3),
      .tp_ms_idx_p3(tp_ms_idx_p3),
      .tp_ms_stale_p3(tp_ms_stale_p3),
      .tp_ib_hit_p3(tp_ib_hit_p3),
      .tp_sn_hit_p3(tp_sn_hit_p3),
      .tp_wb_block_p3(tp_wb_block_p3),
      .tp_busy_wmask_p3(tp_busy_wmask_p3),
      .tp_gmatch_p3(tp_gmatch_p3),
      .tp_line_seen_p3(tp_line_seen_p3),
      .tp_set_seen_p3(tp_set_seen_p3),
      .tp_gnt_seen_p3(tp_gnt_seen_p3),
      .tp_part_mask_p3(tp_part_mask_p3),
      .tp_pinned_p3(tp_pinned_p3),
      .tp_win_seen_p3(tp_win_seen_p3),
      .tp_win_ro_p3(tp_win_ro_p3),
      .tp_win_recalled_p3(tp_win_recalled_p3),
      .tp_win_closing_p3(tp_win_closing_p3),
      .tp_mnt_p3(tp_mnt_p3),
      .tp_mway_p3(tp_mway_p3),
      .tp_scan_p3(tp_scan_p3),
      .tp_base_p3(tp_base_p3),
      .tp_limit_p3(tp_limit_p3),
      .tp_mt_word_p3(tp_mt_word_p3),
      .tp_pf_fill_p3(tp_pf_fill_p3),
      .tp_pf_free_p3(tp_pf_free_p3),
      .tp_wb_any_p3(tp_wb_any_p3),
      .tp_holder_p3(tp_holder_p3),
      .bw_hold(bw_hold),
      .tp_err_valid(tp_err_valid),
      .tp_err_kind(tp_err_kind),
      .tp_err_addr(tp_err_addr),
      .tp_err_info(tp_err_info),
      .tp_err_more(tp_err_more),
      .tp_valid_p4(tp_valid_p4),
      .tp_pay_p4(tp_pay_p4),
      .tp_tag_set_p4(tp_tag_set_p4),
      .tp_repl_p4(tp_repl_p4),
      .tp_rperr_p4(tp_rperr_p4),
      .tp_hit_onehot_p4(tp_hit_onehot_p4),
      .tp_hit_way_p4(tp_hit_way_p4),
      .tp_victim_onehot_p4(tp_victim_onehot_p4),
      .tp_victim_way_p4(tp_victim_way_p4),
      .tp_victim_word_p4(tp_victim_word_p4),
      .tp_victim_pinned_p4(tp_victim_pinned_p4),
      .tp_age_mask_p4(tp_age_mask_p4),
      .tp_gap_p4(tp_gap_p4),
      .tp_ms_idx_p4(tp_ms_idx_p4),
      .tp_ms_stale_p4(tp_ms_stale_p4),
      .tp_line_seen_p4(tp_line_seen_p4),
      .tp_set_seen_p4(tp_set_seen_p4),
      .tp_gnt_seen_p4(tp_gnt_seen_p4),
      .tp_park_p4(tp_park_p4),
      .tp_park_reason_p4(tp_park_reason_p4),
      .tp_miss_p4(tp_miss_p4),
      .tp_need_ms_p4(tp_need_ms_p4),
      .tp_ms_kind_p4(tp_ms_kind_p4),
      .tp_ms_low_p4(tp_ms_low_p4),
      .tp_merge_p4(tp_merge_p4),
      .tp_need_gnt_p4(tp_need_gnt_p4),
      .tp_grant_p4(tp_grant_p4),
      .tp_hsnp_p4(tp_hsnp_p4),
      .tp_rsnp_p4(tp_rsnp_p4),
      .tp_snp_op_p4(tp_snp_op_p4),
      .tp_snp_tgt_p4(tp_snp_tgt_p4),
      .tp_writego_p4(tp_writego_p4),
      .tp_dc_valid_p4(tp_dc_valid_p4),
      .tp_dc_op_p4(tp_dc_op_p4),
      .tp_rs_valid_p4(tp_rs_valid_p4),
      .tp_rs_op_p4(tp_rs_op_p4),
      .tp_sa_now_p4(tp_sa_now_p4),
      .tp_sa_err_p4(tp_sa_err_p4),
      .tp_tag_wr_p4(tp_tag_wr_p4),
      .tp_new_word_p4(tp_new_word_p4),
      .tp_repl_hit_p4(tp_repl_hit_p4),
      .tp_occ_inc_p4(tp_occ_inc_p4),
      .tp_gdrop_p4(tp_gdrop_p4),
      .tp_done_p4(tp_done_p4),
      .tp_unresv_p4(tp_unresv_p4),
      .tp_mt_done_p4(tp_mt_done_p4),
      .tp_init_p4(tp_init_p4),
      .tp_win_seen_p4(tp_win_seen_p4),
      .tp_perr_p4(tp_perr_p4),
      .tp_mnt_p4(tp_mnt_p4),
      .tp_scan_p4(tp_scan_p4),
      .tp_scan_in_p4(tp_scan_in_p4),
      .tp_mt_clean_p4(tp_mt_clean_p4),
      .tp_mt_recall_p4(tp_mt_recall_p4),
      .tp_mt_evict_p4(tp_mt_evict_p4),
      .tp_mt_sweep_p4(tp_mt_sweep_p4),
      .tp_mt_retry_p4(tp_mt_retry_p4),
      .tp_mt_err_p4(tp_mt_err_p4),
      .tp_pf_p4(tp_pf_p4),
      .tp_pf_fill_p4(tp_pf_fill_p4),
      .tp_pf_drop_p4(tp_pf_drop_p4),
      .tp_pf_reason_p4(tp_pf_reason_p4),
      .tp_pf_cancel_p4(tp_pf_cancel_p4)
  );

  // Grant resources, write arrays and issue commands (P4, P5)
  isl_tag_issue #(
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
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .tp_gt_free(tp_gt_free),
      .ms_mergeable(ms_mergeable),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
      .wc_win_wake(wc_win_wake),
      .tp_gt_freed(tp_gt_freed),
      .tp_rel_line_p4(tp_rel_line[3]),
      .tp_rel_line_p5(tp_rel_line[4]),
      .tp_rel_set_p4(tp_rel_set[3]),
      .tp_rel_set_p5(tp_rel_set[4]),
      .tp_repl_init(tp_repl_init),
      .tp_valid_p4(tp_valid_p4),
      .tp_pay_p4(tp_pay_p4),
      .tp_tag_set_p4(tp_tag_set_p4),
      .tp_repl_p4(tp_repl_p4),
      .tp_rperr_p4(tp_rperr_p4),
      .tp_hit_onehot_p4(tp_hit_onehot_p4),
      .tp_hit_way_p4(tp_hit_way_p4),
      .tp_victim_onehot_p4(tp_victim_onehot_p4),
      .tp_victim_way_p4(tp_victim_way_p4),
      .tp_victim_word_p4(tp_victim_word_p4),
      .tp_victim_pinned_p4(tp_victim_pinned_p4),
      .tp_age_mask_p4(tp_age_mask_p4),
      .tp_gap_p4(tp_gap_p4),
      .tp_ms_idx_p4(tp_ms_idx_p4),
      .tp_ms_stale_p4(tp_ms_stale_p4),
      .tp_line_seen_p4(tp_line_seen_p4),
      .tp_set_seen_p4(tp_set_seen_p4),
      .tp_gnt_seen_p4(tp_gnt_seen_p4),
      .tp_park_p4(tp_park_p4),
      .tp_park_reason_p4(tp_park_reason_p4),
      .tp_miss_p4(tp_miss_p4),
      .tp_need_ms_p4(tp_need_ms_p4),
      .tp_ms_kind_p4(tp_ms_kind_p4),
      .tp_ms_low_p4(tp_ms_low_p4),
      .tp_merge_p4(tp_merge_p4),
      .tp_need_gnt_p4(tp_need_gnt_p4),
      .tp_grant_p4(tp_grant_p4),
      .tp_hsnp_p4(tp_hsnp_p4),
      .tp_rsnp_p4(tp_rsnp_p4),
      .tp_snp_op_p4(tp_snp_op_p4),
      .tp_snp_tgt_p4(tp_snp_tgt_p4),
      .tp_writego_p4(tp_writego_p4),
      .tp_dc_valid_p4(tp_dc_valid_p4),
      .tp_dc_op_p4(tp_dc_op_p4),
      .tp_rs_valid_p4(tp_rs_valid_p4),
      .tp_rs_op_p4(tp_rs_op_p4),
      .tp_sa_now_p4(tp_sa_now_p4),
      .tp_sa_err_p4(tp_sa_err_p4),
      .tp_tag_wr_p4(tp_tag_wr_p4),
      .tp_new_word_p4(tp_new_word_p4),
      .tp_repl_hit_p4(tp_repl_hit_p4),
      .tp_occ_inc_p4(tp_occ_inc_p4),
      .tp_gdrop_p4(tp_gdrop_p4),
      .tp_done_p4(tp_done_p4),
      .tp_unresv_p4(tp_unresv_p4),
      .tp_mt_done_p4(tp_mt_done_p4),
      .tp_init_p4(tp_init_p4),
      .tp_win_seen_p4(tp_win_seen_p4),
      .tp_perr_p4(tp_perr_p4),
      .tp_mnt_p4(tp_mnt_p4),
      .tp_scan_p4(tp_scan_p4),
      .tp_scan_in_p4(tp_scan_in_p4),
      .tp_mt_clean_p4(tp_mt_clean_p4),
      .tp_mt_recall_p4(tp_mt_recall_p4),
      .tp_mt_evict_p4(tp_mt_evict_p4),
      .tp_mt_sweep_p4(tp_mt_sweep_p4),
      .tp_mt_retry_p4(tp_mt_retry_p4),
      .tp_mt_err_p4(tp_mt_err_p4),
      .tp_pf_p4(tp_pf_p4),
      .tp_pf_fill_p4(tp_pf_fill_p4),
      .tp_pf_drop_p4(tp_pf_drop_p4),
      .tp_pf_reason_p4(tp_pf_reason_p4),
      .tp_pf_cancel_p4(tp_pf_cancel_p4),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .tp_rs_unresv(tp_rs_unresv),
      .tp_mt_done(tp_mt_done),
      .tp_mt_set(tp_mt_set),
      .tp_mt_scan(tp_mt_scan),
      .tp_mt_ways(tp_mt_ways),
      .tp_mt_retry(tp_mt_retry),
      .tp_mt_err(tp_mt_err),
      .tp_ms_alloc_valid(tp_ms_alloc_valid),
      .tp_ms_alloc_idx(tp_ms_alloc_idx),
      .tp_ms_alloc_addr(tp_ms_alloc_addr),
      .tp_ms_alloc_way(tp_ms_alloc_way),
      .tp_ms_alloc_kind(tp_ms_alloc_kind),
      .tp_ms_alloc_core(tp_ms_alloc_core),
      .tp_ms_alloc_txid(tp_ms_alloc_txid),
      .tp_ms_alloc_beat(tp_ms_alloc_beat),
      .tp_ms_alloc_grant(tp_ms_alloc_grant),
      .tp_ms_alloc_gidx(tp_ms_alloc_gidx),
      .tp_ms_alloc_part(tp_ms_alloc_part),
      .tp_ms_alloc_none(tp_ms_alloc_none),
      .tp_ms_alloc_debit(tp_ms_alloc_debit),
      .tp_ms_alloc_stag(tp_ms_alloc_stag),
      .tp_ms_alloc_data(tp_ms_alloc_data),
      .tp_ms_alloc_mask(tp_ms_alloc_mask),
      .tp_ms_merge_valid(tp_ms_merge_valid),
      .tp_ms_merge_idx(tp_ms_merge_idx),
      .tp_ms_merge_core(tp_ms_merge_core),
      .tp_ms_merge_txid(tp_ms_merge_txid),
      .tp_ms_merge_gidx(tp_ms_merge_gidx),
      .tp_sn_alloc_valid(tp_sn_alloc_valid),
      .tp_sn_alloc_idx(tp_sn_alloc_idx),
      .tp_sn_alloc_op(tp_sn_alloc_op),
      .tp_sn_alloc_tgt(tp_sn_alloc_tgt),
      .tp_sn_alloc_addr(tp_sn_alloc_addr),
      .tp_sn_alloc_way(tp_sn_alloc_way),
      .tp_sn_alloc_victim(tp_sn_alloc_victim),
      .tp_sn_alloc_wb_valid(tp_sn_alloc_wb_valid),
      .tp_sn_alloc_wb_idx(tp_sn_alloc_wb_idx),
      .tp_sn_alloc_stash(tp_sn_alloc_stash),
      .tp_sn_alloc_stag(tp_sn_alloc_stag),
      .tp_wb_alloc_valid(tp_wb_alloc_valid),
      .tp_wb_alloc_idx(tp_wb_alloc_idx),
      .tp_wb_alloc_kind(tp_wb_alloc_kind),
      .tp_wb_alloc_addr(tp_wb_alloc_addr),
      .tp_wb_alloc_way(tp_wb_alloc_way),
      .tp_wb_alloc_core(tp_wb_alloc_core),
      .tp_wb_alloc_need_data(tp_wb_alloc_need_data),
      .tp_wb_alloc_need_snoop(tp_wb_alloc_need_snoop),
      .tp_wb_alloc_part(tp_wb_alloc_part),
      .tp_wb_alloc_none(tp_wb_alloc_none),
      .tp_wb_alloc_debit(tp_wb_alloc_debit),
      .tp_dc_valid(tp_dc_valid),
      .tp_dc_op(tp_dc_op),
      .tp_dc_set(tp_dc_set),
      .tp_dc_way(tp_dc_way),
      .tp_dc_addr(tp_dc_addr),
      .tp_dc_wdata(tp_dc_wdata),
      .tp_dc_wpoison(tp_dc_wpoison),
      .tp_dc_wmask(tp_dc_wmask),
      .tp_dc_wb_idx(tp_dc_wb_idx),
      .tp_dc_core(tp_dc_core),
      .tp_dc_txid(tp_dc_txid),
      .tp_dc_grant(tp_dc_grant),
      .tp_dc_home(tp_dc_home),
      .tp_dc_beat(tp_dc_beat),
      .tp_rs_valid(tp_rs_valid),
      .tp_rs_core(tp_rs_core),
      .tp_rs_op(tp_rs_op),
      .tp_rs_txid(tp_rs_txid),
      .tp_rs_grant(tp_rs_grant),
      .tp_rs_home(tp_rs_home),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag(tp_sa_tag),
      .tp_sa_err(tp_sa_err),
      .tp_sa_addr(tp_sa_addr),
      .sn_sa_valid(sn_sa_valid),
      .sn_sa_ready(sn_sa_ready),
      .sn_sa_tag(sn_sa_tag),
      .sn_sa_addr(sn_sa_addr),
      .tp_occ_inc(tp_occ_inc),
      .tp_occ_dec(tp_occ_dec),
      .tp_valid_p5(tp_valid_p5),
      .tp_addr_p5(tp_addr_p5),
      .tp_kind_p5(tp_kind_p5),
      .tp_gdrop_vec_p5(tp_gdrop_vec_p5),
      .tp_tag_we_p5(tp_tag_we_p5),
      .tp_repl_we_p5(tp_repl_we_p5),
      .tp_tag_set_p5(tp_tag_set_p5),
      .tp_repl_word_p5(tp_repl_word_p5),
      .tp_gt_alloc_p5(tp_gt_alloc_p5),
      .tp_gidx_p5(tp_gidx_p5),
      .tp_way_p5(tp_way_p5),
      .tp_gdrop_p5(tp_gdrop_p5),
      .tp_pf_p5(tp_pf_p5),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .tp_ms_cancel_idx(tp_ms_cancel_idx),
      .tp_ms_cancel_addr(tp_ms_cancel_addr),
      .tp_pf_drop(tp_pf_drop),
      .tp_pf_drop_reason(tp_pf_drop_reason),
      .tp_pf_late(tp_pf_late)
  );

  // Keep the P5 kind visible to the bound checkers
  wire _unused_ok = &{1'b0, tp_kind_p5, tp_pf_p5};

endmodule
