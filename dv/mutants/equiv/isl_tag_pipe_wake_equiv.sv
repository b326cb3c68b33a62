// Tag pipeline equivalence with the park wake read only with its valid

module isl_tag_pipe_wake_equiv (
    clk,
    rst_n
);

  parameter P_CORES = 2;
  parameter P_SLICES = 1;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"
  `include "isl_tag_fields.vh"

  input wire clk;
  input wire rst_n;

  // Collect both copies of each output
  wire gold_tp_pk_valid;
  wire gate_tp_pk_valid;
  wire [WAIT_W-1:0] gold_tp_pk_slot;
  wire [WAIT_W-1:0] gate_tp_pk_slot;
  wire [PK_W-1:0] gold_tp_pk_reason;
  wire [PK_W-1:0] gate_tp_pk_reason;
  wire gold_tp_pk_wake;
  wire gate_tp_pk_wake;
  wire gold_tp_dn_valid;
  wire gate_tp_dn_valid;
  wire [WAIT_W-1:0] gold_tp_dn_slot;
  wire [WAIT_W-1:0] gate_tp_dn_slot;
  wire gold_tp_rel_valid;
  wire gate_tp_rel_valid;
  wire [LINE_W-1:0] gold_tp_rel_addr;
  wire [LINE_W-1:0] gate_tp_rel_addr;
  wire [1:0] gold_tp_rs_unresv;
  wire [1:0] gate_tp_rs_unresv;
  wire [P_GRANTS-1:0] gold_tp_gt_free;
  wire [P_GRANTS-1:0] gate_tp_gt_free;
  wire gold_tp_mt_done;
  wire gate_tp_mt_done;
  wire [SET_W-1:0] gold_tp_mt_set;
  wire [SET_W-1:0] gate_tp_mt_set;
  wire gold_tp_mt_scan;
  wire gate_tp_mt_scan;
  wire [P_WAYS-1:0] gold_tp_mt_ways;
  wire [P_WAYS-1:0] gate_tp_mt_ways;
  wire gold_tp_mt_retry;
  wire gate_tp_mt_retry;
  wire gold_tp_mt_err;
  wire gate_tp_mt_err;
  wire [LINE_W-1:0] gold_tp_lk_addr_p1;
  wire [LINE_W-1:0] gate_tp_lk_addr_p1;
  wire gold_tp_ms_alloc_valid;
  wire gate_tp_ms_alloc_valid;
  wire [MSHR_W-1:0] gold_tp_ms_alloc_idx;
  wire [MSHR_W-1:0] gate_tp_ms_alloc_idx;
  wire [LINE_W-1:0] gold_tp_ms_alloc_addr;
  wire [LINE_W-1:0] gate_tp_ms_alloc_addr;
  wire [WAY_W-1:0] gold_tp_ms_alloc_way;
  wire [WAY_W-1:0] gate_tp_ms_alloc_way;
  wire [MSK_W-1:0] gold_tp_ms_alloc_kind;
  wire [MSK_W-1:0] gate_tp_ms_alloc_kind;
  wire [CORE_W-1:0] gold_tp_ms_alloc_core;
  wire [CORE_W-1:0] gate_tp_ms_alloc_core;
  wire [TXID_W-1:0] gold_tp_ms_alloc_txid;
  wire [TXID_W-1:0] gate_tp_ms_alloc_txid;
  wire gold_tp_ms_alloc_beat;
  wire gate_tp_ms_alloc_beat;
  wire [GNT_W-1:0] gold_tp_ms_alloc_grant;
  wire [GNT_W-1:0] gate_tp_ms_alloc_grant;
  wire [GRANT_W-1:0] gold_tp_ms_alloc_gidx;
  wire [GRANT_W-1:0] gate_tp_ms_alloc_gidx;
  wire [PART_W-1:0] gold_tp_ms_alloc_part;
  wire [PART_W-1:0] gate_tp_ms_alloc_part;
  wire [STASH_TAG_W-1:0] gold_tp_ms_alloc_stag;
  wire [STASH_TAG_W-1:0] gate_tp_ms_alloc_stag;
  wire [LINE_BITS-1:0] gold_tp_ms_alloc_data;
  wire [LINE_BITS-1:0] gate_tp_ms_alloc_data;
  wire [LINE_BYTES-1:0] gold_tp_ms_alloc_mask;
  wire [LINE_BYTES-1:0] gate_tp_ms_alloc_mask;
  wire gold_tp_ms_merge_valid;
  wire gate_tp_ms_merge_valid;
  wire [MSHR_W-1:0] gold_tp_ms_merge_idx;
  wire [MSHR_W-1:0] gate_tp_ms_merge_idx;
  wire [CORE_W-1:0] gold_tp_ms_merge_core;
  wire [CORE_W-1:0] gate_tp_ms_merge_core;
  wire [TXID_W-1:0] gold_tp_ms_merge_txid;
  wire [TXID_W-1:0] gate_tp_ms_merge_txid;
  wire [GRANT_W-1:0] gold_tp_ms_merge_gidx;
  wire [GRANT_W-1:0] gate_tp_ms_merge_gidx;
  wire gold_tp_sn_alloc_valid;
  wire gate_tp_sn_alloc_valid;
  wire [SNP_W-1:0] gold_tp_sn_alloc_idx;
  wire [SNP_W-1:0] gate_tp_sn_alloc_idx;
  wire [SNP_OP_W-1:0] gold_tp_sn_alloc_op;
  wire [SNP_OP_W-1:0] gate_tp_sn_alloc_op;
  wire [P_CORES-1:0] gold_tp_sn_alloc_tgt;
  wire [P_CORES-1:0] gate_tp_sn_alloc_tgt;
  wire [LINE_W-1:0] gold_tp_sn_alloc_addr;
  wire [LINE_W-1:0] gate_tp_sn_alloc_addr;
  wire [WAY_W-1:0] gold_tp_sn_alloc_way;
  wire [WAY_W-1:0] gate_tp_sn_alloc_way;
  wire gold_tp_sn_alloc_victim;
  wire gate_tp_sn_alloc_victim;
  wire gold_tp_sn_alloc_wb_valid;
  wire gate_tp_sn_alloc_wb_valid;
  wire [WB_W-1:0] gold_tp_sn_alloc_wb_idx;
  wire [WB_W-1:0] gate_tp_sn_alloc_wb_idx;
  wire gold_tp_wb_alloc_valid;
  wire gate_tp_wb_alloc_valid;
  wire [WB_W-1:0] gold_tp_wb_alloc_idx;
  wire [WB_W-1:0] gate_tp_wb_alloc_idx;
  wire [WBK_W-1:0] gold_tp_wb_alloc_kind;
  wire [WBK_W-1:0] gate_tp_wb_alloc_kind;
  wire [LINE_W-1:0] gold_tp_wb_alloc_addr;
  wire [LINE_W-1:0] gate_tp_wb_alloc_addr;
  wire [WAY_W-1:0] gold_tp_wb_alloc_way;
  wire [WAY_W-1:0] gate_tp_wb_alloc_way;
  wire [CORE_W-1:0] gold_tp_wb_alloc_core;
  wire [CORE_W-1:0] gate_tp_wb_alloc_core;
  wire gold_tp_wb_alloc_need_data;
  wire gate_tp_wb_alloc_need_data;
  wire gold_tp_wb_alloc_need_snoop;
  wire gate_tp_wb_alloc_need_snoop;
  wire gold_tp_dc_valid;
  wire gate_tp_dc_valid;
  wire [DC_OP_W-1:0] gold_tp_dc_op;
  wire [DC_OP_W-1:0] gate_tp_dc_op;
  wire [SET_W-1:0] gold_tp_dc_set;
  wire [SET_W-1:0] gate_tp_dc_set;
  wire [WAY_W-1:0] gold_tp_dc_way;
  wire [WAY_W-1:0] gate_tp_dc_way;
  wire [LINE_W-1:0] gold_tp_dc_addr;
  wire [LINE_W-1:0] gate_tp_dc_addr;
  wire [LINE_BITS-1:0] gold_tp_dc_wdata;
  wire [LINE_BITS-1:0] gate_tp_dc_wdata;
  wire [1:0] gold_tp_dc_wpoison;
  wire [1:0] gate_tp_dc_wpoison;
  wire [LINE_BYTES-1:0] gold_tp_dc_wmask;
  wire [LINE_BYTES-1:0] gate_tp_dc_wmask;
  wire [WB_W-1:0] gold_tp_dc_wb_idx;
  wire [WB_W-1:0] gate_tp_dc_wb_idx;
  wire [CORE_W-1:0] gold_tp_dc_core;
  wire [CORE_W-1:0] gate_tp_dc_core;
  wire [TXID_W-1:0] gold_tp_dc_txid;
  wire [TXID_W-1:0] gate_tp_dc_txid;
  wire [GNT_W-1:0] gold_tp_dc_grant;
  wire [GNT_W-1:0] gate_tp_dc_grant;
  wire [HOME_LOCAL_W-1:0] gold_tp_dc_home;
  wire [HOME_LOCAL_W-1:0] gate_tp_dc_home;
  wire gold_tp_dc_beat;
  wire gate_tp_dc_beat;
  wire gold_tp_rs_valid;
  wire gate_tp_rs_valid;
  wire [CORE_W-1:0] gold_tp_rs_core;
  wire [CORE_W-1:0] gate_tp_rs_core;
  wire [RSP_OP_W-1:0] gold_tp_rs_op;
  wire [RSP_OP_W-1:0] gate_tp_rs_op;
  wire [TXID_W-1:0] gold_tp_rs_txid;
  wire [TXID_W-1:0] gate_tp_rs_txid;
  wire [GNT_W-1:0] gold_tp_rs_grant;
  wire [GNT_W-1:0] gate_tp_rs_grant;
  wire [HOME_LOCAL_W-1:0] gold_tp_rs_home;
  wire [HOME_LOCAL_W-1:0] gate_tp_rs_home;
  wire gold_tp_sa_valid;
  wire gate_tp_sa_valid;
  wire [STASH_TAG_W-1:0] gold_tp_sa_tag;
  wire [STASH_TAG_W-1:0] gate_tp_sa_tag;
  wire [LINE_W-1:0] gold_tp_sa_addr;
  wire [LINE_W-1:0] gate_tp_sa_addr;
  wire gold_tp_sa_err;
  wire gate_tp_sa_err;
  wire [GEN_W-1:0] gold_tp_gen;
  wire [GEN_W-1:0] gate_tp_gen;
  wire [WINDOWS*PAGE_W-1:0] gold_tp_act_win_base;
  wire [WINDOWS*PAGE_W-1:0] gate_tp_act_win_base;
  wire [WINDOWS*PAGE_W-1:0] gold_tp_act_win_limit;
  wire [WINDOWS*PAGE_W-1:0] gate_tp_act_win_limit;
  wire [WINDOWS-1:0] gold_tp_act_win_en;
  wire [WINDOWS-1:0] gate_tp_act_win_en;
  wire gold_tp_err_valid;
  wire gate_tp_err_valid;
  wire [2:0] gold_tp_err_kind;
  wire [2:0] gate_tp_err_kind;
  wire [LINE_W-1:0] gold_tp_err_addr;
  wire [LINE_W-1:0] gate_tp_err_addr;
  wire [INFO_W-1:0] gold_tp_err_info;
  wire [INFO_W-1:0] gate_tp_err_info;
  wire gold_tp_err_more;
  wire gate_tp_err_more;
  wire [PARTS-1:0] gold_tp_occ_inc;
  wire [PARTS-1:0] gate_tp_occ_inc;
  wire [PARTS-1:0] gold_tp_occ_dec;
  wire [PARTS-1:0] gate_tp_occ_dec;

  // Compare the copies through the miter of the script, which adds both outputs of each port
  // Every input not named here is left open and becomes a free input shared by both copies.
  isl_tag_pipe_miter u_miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .gold_tp_pk_valid(gold_tp_pk_valid),
      .gate_tp_pk_valid(gate_tp_pk_valid),
      .gold_tp_pk_slot(gold_tp_pk_slot),
      .gate_tp_pk_slot(gate_tp_pk_slot),
      .gold_tp_pk_reason(gold_tp_pk_reason),
      .gate_tp_pk_reason(gate_tp_pk_reason),
      .gold_tp_pk_wake(gold_tp_pk_wake),
      .gate_tp_pk_wake(gate_tp_pk_wake),
      .gold_tp_dn_valid(gold_tp_dn_valid),
      .gate_tp_dn_valid(gate_tp_dn_valid),
      .gold_tp_dn_slot(gold_tp_dn_slot),
      .gate_tp_dn_slot(gate_tp_dn_slot),
      .gold_tp_rel_valid(gold_tp_rel_valid),
      .gate_tp_rel_valid(gate_tp_rel_valid),
      .gold_tp_rel_addr(gold_tp_rel_addr),
      .gate_tp_rel_addr(gate_tp_rel_addr),
      .gold_tp_rs_unresv(gold_tp_rs_unresv),
      .gate_tp_rs_unresv(gate_tp_rs_unresv),
      .gold_tp_gt_free(gold_tp_gt_free),
      .gate_tp_gt_free(gate_tp_gt_free),
      .gold_tp_mt_done(gold_tp_mt_done),
      .gate_tp_mt_done(gate_tp_mt_done),
      .gold_tp_mt_set(gold_tp_mt_set),
      .gate_tp_mt_set(gate_tp_mt_set),
      .gold_tp_mt_scan(gold_tp_mt_scan),
      .gate_tp_mt_scan(gate_tp_mt_scan),
      .gold_tp_mt_ways(gold_tp_mt_ways),
      .gate_tp_mt_ways(gate_tp_mt_ways),
      .gold_tp_mt_retry(gold_tp_mt_retry),
      .gate_tp_mt_retry(gate_tp_mt_retry),
      .gold_tp_mt_err(gold_tp_mt_err),
      .gate_tp_mt_err(gate_tp_mt_err),
      .gold_tp_lk_addr_p1(gold_tp_lk_addr_p1),
      .gate_tp_lk_addr_p1(gate_tp_lk_addr_p1),
      .gold_tp_ms_alloc_valid(gold_tp_ms_alloc_valid),
      .gate_tp_ms_alloc_valid(gate_tp_ms_alloc_valid),
      .gold_tp_ms_alloc_idx(gold_tp_ms_alloc_idx),
      .gate_tp_ms_alloc_idx(gate_tp_ms_alloc_idx),
      .gold_tp_ms_alloc_addr(gold_tp_ms_alloc_addr),
      .gate_tp_ms_alloc_addr(gate_tp_ms_alloc_addr),
      .gold_tp_ms_alloc_way(gold_tp_ms_alloc_way),
      .gate_tp_ms_alloc_way(gate_tp_ms_alloc_way),
      .gold_tp_ms_alloc_kind(gold_tp_ms_alloc_kind),
      .gate_tp_ms_alloc_kind(gate_tp_ms_alloc_kind),
      .gold_tp_ms_alloc_core(gold_tp_ms_alloc_core),
      .gate_tp_ms_alloc_core(gate_tp_ms_alloc_core),
      .gold_tp_ms_alloc_txid(gold_tp_ms_alloc_txid),
      .gate_tp_ms_alloc_txid(gate_tp_ms_alloc_txid),
      .gold_tp_ms_alloc_beat(gold_tp_ms_alloc_beat),
      .gate_tp_ms_alloc_beat(gate_tp_ms_alloc_beat),
      .gold_tp_ms_alloc_grant(gold_tp_ms_alloc_grant),
      .gate_tp_ms_alloc_grant(gate_tp_ms_alloc_grant),
      .gold_tp_ms_alloc_gidx(gold_tp_ms_alloc_gidx),
      .gate_tp_ms_alloc_gidx(gate_tp_ms_alloc_gidx),
      .gold_tp_ms_alloc_part(gold_tp_ms_alloc_part),
      .gate_tp_ms_alloc_part(gate_tp_ms_alloc_part),
      .gold_tp_ms_alloc_stag(gold_tp_ms_alloc_stag),
      .gate_tp_ms_alloc_stag(gate_tp_ms_alloc_stag),
      .gold_tp_ms_alloc_data(gold_tp_ms_alloc_data),
      .gate_tp_ms_alloc_data(gate_tp_ms_alloc_data),
      .gold_tp_ms_alloc_mask(gold_tp_ms_alloc_mask),
      .gate_tp_ms_alloc_mask(gate_tp_ms_alloc_mask),
      .gold_tp_ms_merge_valid(gold_tp_ms_merge_valid),
      .gate_tp_ms_merge_valid(gate_tp_ms_merge_valid),
      .gold_tp_ms_merge_idx(gold_tp_ms_merge_idx),
      .gate_tp_ms_merge_idx(gate_tp_ms_merge_idx),
      .gold_tp_ms_merge_core(gold_tp_ms_merge_core),
      .gate_tp_ms_merge_core(gate_tp_ms_merge_core),
      .gold_tp_ms_merge_txid(gold_tp_ms_merge_txid),
      .gate_tp_ms_merge_txid(gate_tp_ms_merge_txid),
      .gold_tp_ms_merge_gidx(gold_tp_ms_merge_gidx),
      .gate_tp_ms_merge_gidx(gate_tp_ms_merge_gidx),
      .gold_tp_sn_alloc_valid(gold_tp_sn_alloc_valid),
      .gate_tp_sn_alloc_valid(gate_tp_sn_alloc_valid),
      .gold_tp_sn_alloc_idx(gold_tp_sn_alloc_idx),
      .gate_tp_sn_alloc_idx(gate_tp_sn_alloc_idx),
      .gold_tp_sn_alloc_op(gold_tp_sn_alloc_op),
      .gate_tp_sn_alloc_op(gate_tp_sn_alloc_op),
      .gold_tp_sn_alloc_tgt(gold_tp_sn_alloc_tgt),
      .gate_tp_sn_alloc_tgt(gate_tp_sn_alloc_tgt),
      .gold_tp_sn_alloc_addr(gold_tp_sn_alloc_addr),
      .gate_tp_sn_alloc_addr(gate_tp_sn_alloc_addr),
      .gold_tp_sn_alloc_way(gold_tp_sn_alloc_way),
      .gate_tp_sn_alloc_way(gate_tp_sn_alloc_way),
      .gold_tp_sn_alloc_victim(gold_tp_sn_alloc_victim),
      .gate_tp_sn_alloc_victim(gate_tp_sn_alloc_victim),
      .gold_tp_sn_alloc_wb_valid(gold_tp_sn_alloc_wb_valid),
      .gate_tp_sn_alloc_wb_valid(gate_tp_sn_alloc_wb_valid),
      .gold_tp_sn_alloc_wb_idx(gold_tp_sn_alloc_wb_idx),
      .gate_tp_sn_alloc_wb_idx(gate_tp_sn_alloc_wb_idx),
      .gold_tp_wb_alloc_valid(gold_tp_wb_alloc_valid),
      .gate_tp_wb_alloc_valid(gate_tp_wb_alloc_valid),
      .gold_tp_wb_alloc_idx(gold_tp_wb_alloc_idx),
      .gate_tp_wb_alloc_idx(gate_tp_wb_alloc_idx),
      .gold_tp_wb_alloc_kind(gold_tp_wb_alloc_kind),
      .gate_tp_wb_alloc_kind(gate_tp_wb_alloc_kind),
      .gold_tp_wb_alloc_addr(gold_tp_wb_alloc_addr),
      .gate_tp_wb_alloc_addr(gate_tp_wb_alloc_addr),
      .gold_tp_wb_alloc_way(gold_tp_wb_alloc_way),
      .gate_tp_wb_alloc_way(gate_tp_wb_alloc_way),
      .gold_tp_wb_alloc_core(gold_tp_wb_alloc_core),
      .gate_tp_wb_alloc_core(gate_tp_wb_alloc_core),
      .gold_tp_wb_alloc_need_data(gold_tp_wb_alloc_need_data),
      .gate_tp_wb_alloc_need_data(gate_tp_wb_alloc_need_data),
      .gold_tp_wb_alloc_need_snoop(gold_tp_wb_alloc_need_snoop),
      .gate_tp_wb_alloc_need_snoop(gate_tp_wb_alloc_need_snoop),
      .gold_tp_dc_valid(gold_tp_dc_valid),
      .gate_tp_dc_valid(gate_tp_dc_valid),
      .gold_tp_dc_op(gold_tp_dc_op),
      .gate_tp_dc_op(gate_tp_dc_op),
      .gold_tp_dc_set(gold_tp_dc_set),
      .gate_tp_dc_set(gate_tp_dc_set),
      .gold_tp_dc_way(gold_tp_dc_way),
      .gate_tp_dc_way(gate_tp_dc_way),
      .gold_tp_dc_addr(gold_tp_dc_addr),
      .gate_tp_dc_addr(gate_tp_dc_addr),
      .gold_tp_dc_wdata(gold_tp_dc_wdata),
      .gate_tp_dc_wdata(gate_tp_dc_wdata),
      .gold_tp_dc_wpoison(gold_tp_dc_wpoison),
      .gate_tp_dc_wpoison(gate_tp_dc_wpoison),
      .gold_tp_dc_wmask(gold_tp_dc_wmask),
      .gate_tp_dc_wmask(gate_tp_dc_wmask),
      .gold_tp_dc_wb_idx(gold_tp_dc_wb_idx),
      .gate_tp_dc_wb_idx(gate_tp_dc_wb_idx),
      .gold_tp_dc_core(gold_tp_dc_core),
      .gate_tp_dc_core(gate_tp_dc_core),
      .gold_tp_dc_txid(gold_tp_dc_txid),
      .gate_tp_dc_txid(gate_tp_dc_txid),
      .gold_tp_dc_grant(gold_tp_dc_grant),
      .gate_tp_dc_grant(gate_tp_dc_grant),
      .gold_tp_dc_home(gold_tp_dc_home),
      .gate_tp_dc_home(gate_tp_dc_home),
      .gold_tp_dc_beat(gold_tp_dc_beat),
      .gate_tp_dc_beat(gate_tp_dc_beat),
      .gold_tp_rs_valid(gold_tp_rs_valid),
      .gate_tp_rs_valid(gate_tp_rs_valid),
      .gold_tp_rs_core(gold_tp_rs_core),
      .gate_tp_rs_core(gate_tp_rs_core),
      .gold_tp_rs_op(gold_tp_rs_op),
      .gate_tp_rs_op(gate_tp_rs_op),
      .gold_tp_rs_txid(gold_tp_rs_txid),
      .gate_tp_rs_txid(gate_tp_rs_txid),
      .gold_tp_rs_grant(gold_tp_rs_grant),
      .gate_tp_rs_grant(gate_tp_rs_grant),
      .gold_tp_rs_home(gold_tp_rs_home),
      .gate_tp_rs_home(gate_tp_rs_home),
      .gold_tp_sa_valid(gold_tp_sa_valid),
      .gate_tp_sa_valid(gate_tp_sa_valid),
      .gold_tp_sa_tag(gold_tp_sa_tag),
      .gate_tp_sa_tag(gate_tp_sa_tag),
      .gold_tp_sa_addr(gold_tp_sa_addr),
      .gate_tp_sa_addr(gate_tp_sa_addr),
      .gold_tp_sa_err(gold_tp_sa_err),
      .gate_tp_sa_err(gate_tp_sa_err),
      .gold_tp_gen(gold_tp_gen),
      .gate_tp_gen(gate_tp_gen),
      .gold_tp_act_win_base(gold_tp_act_win_base),
      .gate_tp_act_win_base(gate_tp_act_win_base),
      .gold_tp_act_win_limit(gold_tp_act_win_limit),
      .gate_tp_act_win_limit(gate_tp_act_win_limit),
      .gold_tp_act_win_en(gold_tp_act_win_en),
      .gate_tp_act_win_en(gate_tp_act_win_en),
      .gold_tp_err_valid(gold_tp_err_valid),
      .gate_tp_err_valid(gate_tp_err_valid),
      .gold_tp_err_kind(gold_tp_err_kind),
      .gate_tp_err_kind(gate_tp_err_kind),
      .gold_tp_err_addr(gold_tp_err_addr),
      .gate_tp_err_addr(gate_tp_err_addr),
      .gold_tp_err_info(gold_tp_err_info),
      .gate_tp_err_info(gate_tp_err_info),
      .gold_tp_err_more(gold_tp_err_more),
      .gate_tp_err_more(gate_tp_err_more),
      .gold_tp_occ_inc(gold_tp_occ_inc),
      .gate_tp_occ_inc(gate_tp_occ_inc),
      .gold_tp_occ_dec(gold_tp_occ_dec),
      .gate_tp_occ_dec(gate_tp_occ_dec)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // The front end reads the wake flag of a park only together with tp_pk_valid.
  always @* begin
    assert (gold_tp_pk_valid == gate_tp_pk_valid);
    assert (gold_tp_pk_slot == gate_tp_pk_slot);
    assert (gold_tp_pk_reason == gate_tp_pk_reason);
    if (gold_tp_pk_valid) assert (gold_tp_pk_wake == gate_tp_pk_wake);
    assert (gold_tp_dn_valid == gate_tp_dn_valid);
    assert (gold_tp_dn_slot == gate_tp_dn_slot);
    assert (gold_tp_rel_valid == gate_tp_rel_valid);
    assert (gold_tp_rel_addr == gate_tp_rel_addr);
    assert (gold_tp_rs_unresv == gate_tp_rs_unresv);
    assert (gold_tp_gt_free == gate_tp_gt_free);
    assert (gold_tp_mt_done == gate_tp_mt_done);
    assert (gold_tp_mt_set == gate_tp_mt_set);
    assert (gold_tp_mt_scan == gate_tp_mt_scan);
    assert (gold_tp_mt_ways == gate_tp_mt_ways);
    assert (gold_tp_mt_retry == gate_tp_mt_retry);
    assert (gold_tp_mt_err == gate_tp_mt_err);
    assert (gold_tp_lk_addr_p1 == gate_tp_lk_addr_p1);
    assert (gold_tp_ms_alloc_valid == gate_tp_ms_alloc_valid);
    assert (gold_tp_ms_alloc_idx == gate_tp_ms_alloc_idx);
    assert (gold_tp_ms_alloc_addr == gate_tp_ms_alloc_addr);
    assert (gold_tp_ms_alloc_way == gate_tp_ms_alloc_way);
    assert (gold_tp_ms_alloc_kind == gate_tp_ms_alloc_kind);
    assert (gold_tp_ms_alloc_core == gate_tp_ms_alloc_core);
    assert (gold_tp_ms_alloc_txid == gate_tp_ms_alloc_txid);
    assert (gold_tp_ms_alloc_beat == gate_tp_ms_alloc_beat);
    assert (gold_tp_ms_alloc_grant == gate_tp_ms_alloc_grant);
    assert (gold_tp_ms_alloc_gidx == gate_tp_ms_alloc_gidx);
    assert (gold_tp_ms_alloc_part == gate_tp_ms_alloc_part);
    assert (gold_tp_ms_alloc_stag == gate_tp_ms_alloc_stag);
    assert (gold_tp_ms_alloc_data == gate_tp_ms_alloc_data);
    assert (gold_tp_ms_alloc_mask == gate_tp_ms_alloc_mask);
    assert (gold_tp_ms_merge_valid == gate_tp_ms_merge_valid);
    assert (gold_tp_ms_merge_idx == gate_tp_ms_merge_idx);
    assert (gold_tp_ms_merge_core == gate_tp_ms_merge_core);
    assert (gold_tp_ms_merge_txid == gate_tp_ms_merge_txid);
    assert (gold_tp_ms_merge_gidx == gate_tp_ms_merge_gidx);
    assert (gold_tp_sn_alloc_valid == gate_tp_sn_alloc_valid);
    assert (gold_tp_sn_alloc_idx == gate_tp_sn_alloc_idx);
    assert (gold_tp_sn_alloc_op == gate_tp_sn_alloc_op);
    assert (gold_tp_sn_alloc_tgt == gate_tp_sn_alloc_tgt);
    assert (gold_tp_sn_alloc_addr == gate_tp_sn_alloc_addr);
    assert (gold_tp_sn_alloc_way == gate_tp_sn_alloc_way);
    assert (gold_tp_sn_alloc_victim == gate_tp_sn_alloc_victim);
    assert (gold_tp_sn_alloc_wb_valid == gate_tp_sn_alloc_wb_valid);
    assert (gold_tp_sn_alloc_wb_idx == gate_tp_sn_alloc_wb_idx);
    assert (gold_tp_wb_alloc_valid == gate_tp_wb_alloc_valid);
    assert (gold_tp_wb_alloc_idx == gate_tp_wb_alloc_idx);
    assert (gold_tp_wb_alloc_kind == gate_tp_wb_alloc_kind);
    assert (gold_tp_wb_alloc_addr == gate_tp_wb_alloc_addr);
    assert (gold_tp_wb_alloc_way == gate_tp_wb_alloc_way);
    assert (gold_tp_wb_alloc_core == gate_tp_wb_alloc_core);
    assert (gold_tp_wb_alloc_need_data == gate_tp_wb_alloc_need_data);
    assert (gold_tp_wb_alloc_need_snoop == gate_tp_wb_alloc_need_snoop);
    assert (gold_tp_dc_valid == gate_tp_dc_valid);
    assert (gold_tp_dc_op == gate_tp_dc_op);
    assert (gold_tp_dc_set == gate_tp_dc_set);
    assert (gold_tp_dc_way == gate_tp_dc_way);
    assert (gold_tp_dc_addr == gate_tp_dc_addr);
    assert (gold_tp_dc_wdata == gate_tp_dc_wdata);
    assert (gold_tp_dc_wpoison == gate_tp_dc_wpoison);
    assert (gold_tp_dc_wmask == gate_tp_dc_wmask);
    assert (gold_tp_dc_wb_idx == gate_tp_dc_wb_idx);
    assert (gold_tp_dc_core == gate_tp_dc_core);
    assert (gold_tp_dc_txid == gate_tp_dc_txid);
    assert (gold_tp_dc_grant == gate_tp_dc_grant);
    assert (gold_tp_dc_home == gate_tp_dc_home);
    assert (gold_tp_dc_beat == gate_tp_dc_beat);
    assert (gold_tp_rs_valid == gate_tp_rs_valid);
    assert (gold_tp_rs_core == gate_tp_rs_core);
    assert (gold_tp_rs_op == gate_tp_rs_op);
    assert (gold_tp_rs_txid == gate_tp_rs_txid);
    assert (gold_tp_rs_grant == gate_tp_rs_grant);
    assert (gold_tp_rs_home == gate_tp_rs_home);
    assert (gold_tp_sa_valid == gate_tp_sa_valid);
    assert (gold_tp_sa_tag == gate_tp_sa_tag);
    assert (gold_tp_sa_addr == gate_tp_sa_addr);
    assert (gold_tp_sa_err == gate_tp_sa_err);
    assert (gold_tp_gen == gate_tp_gen);
    assert (gold_tp_act_win_base == gate_tp_act_win_base);
    assert (gold_tp_act_win_limit == gate_tp_act_win_limit);
    assert (gold_tp_act_win_en == gate_tp_act_win_en);
    assert (gold_tp_err_valid == gate_tp_err_valid);
    assert (gold_tp_err_kind == gate_tp_err_kind);
    assert (gold_tp_err_addr == gate_tp_err_addr);
    assert (gold_tp_err_info == gate_tp_err_info);
    assert (gold_tp_err_more == gate_tp_err_more);
    assert (gold_tp_occ_inc == gate_tp_occ_inc);
    assert (gold_tp_occ_dec == gate_tp_occ_dec);
  end

endmodule
