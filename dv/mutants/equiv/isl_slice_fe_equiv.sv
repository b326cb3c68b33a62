// Front end reset equivalence

module isl_slice_fe_equiv (
    clk,
    rst_n,
    xb_rq_valid,
    xb_rq_core,
    xb_rq_op,
    xb_rq_addr,
    xb_rq_beat,
    xb_rq_txid,
    xb_rq_part,
    xb_rq_pull,
    st_sw_valid,
    st_sw_addr,
    st_sw_data,
    st_sw_mask,
    st_sw_pin,
    st_sw_part,
    st_sw_tag,
    mt_slice_busy,
    mt_op_valid,
    mt_op,
    mt_set,
    mt_way,
    mt_by_range,
    mt_base,
    mt_limit,
    ms_in_valid,
    ms_in_addr,
    ms_in_data,
    ms_in_poison,
    ms_in_tgt,
    ms_in_grant,
    ms_in_dirty,
    ms_in_err,
    ms_in_sack,
    ms_in_stag,
    ms_in_part,
    ms_in_gdrop,
    sn_cp_valid,
    sn_cp_addr,
    sn_cp_op,
    sn_cp_tgt,
    sn_cp_hasdata,
    sn_cp_data,
    sn_cp_poison,
    sn_sa_wait,
    wb_wd_valid,
    wb_wd_addr,
    wb_wd_core,
    wb_wd_data,
    wb_wd_poison,
    dc_sc_valid,
    dc_sc_addr,
    dc_sc_data,
    dc_sc_poison,
    rs_room,
    tp_pk_valid,
    tp_pk_slot,
    tp_pk_reason,
    tp_pk_wake,
    tp_dn_valid,
    tp_dn_slot,
    tp_rel_valid,
    tp_rel_addr,
    ms_rel_valid,
    ms_rel_addr,
    sn_rel_valid,
    sn_rel_addr,
    wb_rel_valid,
    wb_rel_addr,
    wat_rel_valid,
    wat_rel_addr,
    dc_rel_valid,
    dc_rel_addr,
    ms_free,
    sn_free,
    wb_free,
    tp_gt_free,
    wc_win_wake,
    wc_win_state,
    pf_pq_valid,
    pf_pq_addr,
    pf_pq_part,
    ms_pf_open,
    tp_pf_alloc,
    tp_ms_cancel_valid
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

  // Match the front end room width
  localparam ROOM_W = 6;

  input wire clk;
  input wire rst_n;
  input wire xb_rq_valid;
  input wire [CORE_W-1:0] xb_rq_core;
  input wire [REQ_OP_W-1:0] xb_rq_op;
  input wire [LINE_W-1:0] xb_rq_addr;
  input wire xb_rq_beat;
  input wire [TXID_W-1:0] xb_rq_txid;
  input wire [PART_W-1:0] xb_rq_part;
  input wire xb_rq_pull;
  input wire st_sw_valid;
  input wire [LINE_W-1:0] st_sw_addr;
  input wire [LINE_BITS-1:0] st_sw_data;
  input wire [LINE_BYTES-1:0] st_sw_mask;
  input wire st_sw_pin;
  input wire [PART_W-1:0] st_sw_part;
  input wire [STASH_TAG_W-1:0] st_sw_tag;
  input wire mt_slice_busy;
  input wire mt_op_valid;
  input wire [MNT_OP_W-1:0] mt_op;
  input wire [SET_W-1:0] mt_set;
  input wire [WAY_W-1:0] mt_way;
  input wire mt_by_range;
  input wire [PAGE_W-1:0] mt_base;
  input wire [PAGE_W-1:0] mt_limit;
  input wire ms_in_valid;
  input wire [LINE_W-1:0] ms_in_addr;
  input wire [LINE_BITS-1:0] ms_in_data;
  input wire [1:0] ms_in_poison;
  input wire [P_CORES-1:0] ms_in_tgt;
  input wire [GNT_W-1:0] ms_in_grant;
  input wire ms_in_dirty;
  input wire ms_in_err;
  input wire ms_in_sack;
  input wire [STASH_TAG_W-1:0] ms_in_stag;
  input wire [PART_W-1:0] ms_in_part;
  input wire [P_GRANTS-1:0] ms_in_gdrop;
  input wire sn_cp_valid;
  input wire [LINE_W-1:0] sn_cp_addr;
  input wire [SNP_OP_W-1:0] sn_cp_op;
  input wire [P_CORES-1:0] sn_cp_tgt;
  input wire sn_cp_hasdata;
  input wire [LINE_BITS-1:0] sn_cp_data;
  input wire [1:0] sn_cp_poison;
  input wire sn_sa_wait;
  input wire wb_wd_valid;
  input wire [LINE_W-1:0] wb_wd_addr;
  input wire [CORE_W-1:0] wb_wd_core;
  input wire [LINE_BITS-1:0] wb_wd_data;
  input wire [1:0] wb_wd_poison;
  input wire dc_sc_valid;
  input wire [LINE_W-1:0] dc_sc_addr;
  input wire [LINE_BITS-1:0] dc_sc_data;
  input wire [1:0] dc_sc_poison;
  input wire [ROOM_W-1:0] rs_room;
  input wire tp_pk_valid;
  input wire [WAIT_W-1:0] tp_pk_slot;
  input wire [PK_W-1:0] tp_pk_reason;
  input wire tp_pk_wake;
  input wire tp_dn_valid;
  input wire [WAIT_W-1:0] tp_dn_slot;
  input wire tp_rel_valid;
  input wire [LINE_W-1:0] tp_rel_addr;
  input wire ms_rel_valid;
  input wire [LINE_W-1:0] ms_rel_addr;
  input wire sn_rel_valid;
  input wire [LINE_W-1:0] sn_rel_addr;
  input wire wb_rel_valid;
  input wire [LINE_W-1:0] wb_rel_addr;
  input wire wat_rel_valid;
  input wire [LINE_W-1:0] wat_rel_addr;
  input wire dc_rel_valid;
  input wire [LINE_W-1:0] dc_rel_addr;
  input wire [P_MSHRS-1:0] ms_free;
  input wire [P_SNPS-1:0] sn_free;
  input wire [P_WBS-1:0] wb_free;
  input wire [P_GRANTS-1:0] tp_gt_free;
  input wire wc_win_wake;
  input wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  input wire pf_pq_valid;
  input wire [LINE_W-1:0] pf_pq_addr;
  input wire [PART_W-1:0] pf_pq_part;
  input wire [MSHR_W:0] ms_pf_open;
  input wire tp_pf_alloc;
  input wire tp_ms_cancel_valid;

  // Collect the outputs of each copy
  wire original_xb_rq_ready;
  wire original_st_sw_ready;
  wire original_fe_mt_ready;
  wire original_fe_in_ready;
  wire original_fe_cp_ready;
  wire original_fe_wd_ready;
  wire original_fe_sc_ready;
  wire original_fe_pq_ready;
  wire original_fe_op_pf_p1;
  wire original_fe_pf_drop;
  wire original_fe_op_valid_p1;
  wire [OPK_W-1:0] original_fe_op_kind_p1;
  wire [WAIT_W-1:0] original_fe_op_slot_p1;
  wire original_fe_op_replay_p1;
  wire [LINE_W-1:0] original_fe_op_addr_p1;
  wire [CORE_W-1:0] original_fe_op_core_p1;
  wire [REQ_OP_W-1:0] original_fe_op_req_p1;
  wire original_fe_op_beat_p1;
  wire [TXID_W-1:0] original_fe_op_txid_p1;
  wire [PART_W-1:0] original_fe_op_part_p1;
  wire original_fe_op_pin_p1;
  wire [STASH_TAG_W-1:0] original_fe_op_stag_p1;
  wire [LINE_BYTES-1:0] original_fe_op_mask_p1;
  wire [LINE_BITS-1:0] original_fe_op_data_p1;
  wire [1:0] original_fe_op_poison_p1;
  wire [P_CORES-1:0] original_fe_op_tgt_p1;
  wire [GNT_W-1:0] original_fe_op_grant_p1;
  wire original_fe_op_dirty_p1;
  wire original_fe_op_err_p1;
  wire original_fe_op_sack_p1;
  wire [SNP_OP_W-1:0] original_fe_op_snp_p1;
  wire original_fe_op_hasdata_p1;
  wire [P_GRANTS-1:0] original_fe_op_gdrop_p1;
  wire [MNT_OP_W-1:0] original_fe_op_mnt_p1;
  wire [WAY_W-1:0] original_fe_op_way_p1;
  wire original_fe_op_range_p1;
  wire [PAGE_W-1:0] original_fe_op_base_p1;
  wire [PAGE_W-1:0] original_fe_op_limit_p1;
  wire original_fe_rs_resv;

  wire mutant_xb_rq_ready;
  wire mutant_st_sw_ready;
  wire mutant_fe_mt_ready;
  wire mutant_fe_in_ready;
  wire mutant_fe_cp_ready;
  wire mutant_fe_wd_ready;
  wire mutant_fe_sc_ready;
  wire mutant_fe_pq_ready;
  wire mutant_fe_op_pf_p1;
  wire mutant_fe_pf_drop;
  wire mutant_fe_op_valid_p1;
  wire [OPK_W-1:0] mutant_fe_op_kind_p1;
  wire [WAIT_W-1:0] mutant_fe_op_slot_p1;
  wire mutant_fe_op_replay_p1;
  wire [LINE_W-1:0] mutant_fe_op_addr_p1;
  wire [CORE_W-1:0] mutant_fe_op_core_p1;
  wire [REQ_OP_W-1:0] mutant_fe_op_req_p1;
  wire mutant_fe_op_beat_p1;
  wire [TXID_W-1:0] mutant_fe_op_txid_p1;
  wire [PART_W-1:0] mutant_fe_op_part_p1;
  wire mutant_fe_op_pin_p1;
  wire [STASH_TAG_W-1:0] mutant_fe_op_stag_p1;
  wire [LINE_BYTES-1:0] mutant_fe_op_mask_p1;
  wire [LINE_BITS-1:0] mutant_fe_op_data_p1;
  wire [1:0] mutant_fe_op_poison_p1;
  wire [P_CORES-1:0] mutant_fe_op_tgt_p1;
  wire [GNT_W-1:0] mutant_fe_op_grant_p1;
  wire mutant_fe_op_dirty_p1;
  wire mutant_fe_op_err_p1;
  wire mutant_fe_op_sack_p1;
  wire [SNP_OP_W-1:0] mutant_fe_op_snp_p1;
  wire mutant_fe_op_hasdata_p1;
  wire [P_GRANTS-1:0] mutant_fe_op_gdrop_p1;
  wire [MNT_OP_W-1:0] mutant_fe_op_mnt_p1;
  wire [WAY_W-1:0] mutant_fe_op_way_p1;
  wire mutant_fe_op_range_p1;
  wire [PAGE_W-1:0] mutant_fe_op_base_p1;
  wire [PAGE_W-1:0] mutant_fe_op_limit_p1;
  wire mutant_fe_rs_resv;

  // Instantiate the original and the mutant
  isl_slice_fe #(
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
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .xb_rq_valid(xb_rq_valid),
      .xb_rq_core(xb_rq_core),
      .xb_rq_op(xb_rq_op),
      .xb_rq_addr(xb_rq_addr),
      .xb_rq_beat(xb_rq_beat),
      .xb_rq_txid(xb_rq_txid),
      .xb_rq_part(xb_rq_part),
      .xb_rq_pull(xb_rq_pull),
      .st_sw_valid(st_sw_valid),
      .st_sw_addr(st_sw_addr),
      .st_sw_data(st_sw_data),
      .st_sw_mask(st_sw_mask),
      .st_sw_pin(st_sw_pin),
      .st_sw_part(st_sw_part),
      .st_sw_tag(st_sw_tag),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid(mt_op_valid),
      .mt_op(mt_op),
      .mt_set(mt_set),
      .mt_way(mt_way),
      .mt_by_range(mt_by_range),
      .mt_base(mt_base),
      .mt_limit(mt_limit),
      .ms_in_valid(ms_in_valid),
      .ms_in_addr(ms_in_addr),
      .ms_in_data(ms_in_data),
      .ms_in_poison(ms_in_poison),
      .ms_in_tgt(ms_in_tgt),
      .ms_in_grant(ms_in_grant),
      .ms_in_dirty(ms_in_dirty),
      .ms_in_err(ms_in_err),
      .ms_in_sack(ms_in_sack),
      .ms_in_stag(ms_in_stag),
      .ms_in_part(ms_in_part),
      .ms_in_gdrop(ms_in_gdrop),
      .sn_cp_valid(sn_cp_valid),
      .sn_cp_addr(sn_cp_addr),
      .sn_cp_op(sn_cp_op),
      .sn_cp_tgt(sn_cp_tgt),
      .sn_cp_hasdata(sn_cp_hasdata),
      .sn_cp_data(sn_cp_data),
      .sn_cp_poison(sn_cp_poison),
      .sn_sa_wait(sn_sa_wait),
      .wb_wd_valid(wb_wd_valid),
      .wb_wd_addr(wb_wd_addr),
      .wb_wd_core(wb_wd_core),
      .wb_wd_data(wb_wd_data),
      .wb_wd_poison(wb_wd_poison),
      .dc_sc_valid(dc_sc_valid),
      .dc_sc_addr(dc_sc_addr),
      .dc_sc_data(dc_sc_data),
      .dc_sc_poison(dc_sc_poison),
      .rs_room(rs_room),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
      .tp_gt_free(tp_gt_free),
      .wc_win_wake(wc_win_wake),
      .wc_win_state(wc_win_state),
      .pf_pq_valid(pf_pq_valid),
      .fe_pq_ready(original_fe_pq_ready),
      .pf_pq_addr(pf_pq_addr),
      .pf_pq_part(pf_pq_part),
      .ms_pf_open(ms_pf_open),
      .tp_pf_alloc(tp_pf_alloc),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .fe_op_pf_p1(original_fe_op_pf_p1),
      .fe_pf_drop(original_fe_pf_drop),
      .xb_rq_ready(original_xb_rq_ready),
      .st_sw_ready(original_st_sw_ready),
      .fe_mt_ready(original_fe_mt_ready),
      .fe_in_ready(original_fe_in_ready),
      .fe_cp_ready(original_fe_cp_ready),
      .fe_wd_ready(original_fe_wd_ready),
      .fe_sc_ready(original_fe_sc_ready),
      .fe_op_valid_p1(original_fe_op_valid_p1),
      .fe_op_kind_p1(original_fe_op_kind_p1),
      .fe_op_slot_p1(original_fe_op_slot_p1),
      .fe_op_replay_p1(original_fe_op_replay_p1),
      .fe_op_addr_p1(original_fe_op_addr_p1),
      .fe_op_core_p1(original_fe_op_core_p1),
      .fe_op_req_p1(original_fe_op_req_p1),
      .fe_op_beat_p1(original_fe_op_beat_p1),
      .fe_op_txid_p1(original_fe_op_txid_p1),
      .fe_op_part_p1(original_fe_op_part_p1),
      .fe_op_pin_p1(original_fe_op_pin_p1),
      .fe_op_stag_p1(original_fe_op_stag_p1),
      .fe_op_mask_p1(original_fe_op_mask_p1),
      .fe_op_data_p1(original_fe_op_data_p1),
      .fe_op_poison_p1(original_fe_op_poison_p1),
      .fe_op_tgt_p1(original_fe_op_tgt_p1),
      .fe_op_grant_p1(original_fe_op_grant_p1),
      .fe_op_dirty_p1(original_fe_op_dirty_p1),
      .fe_op_err_p1(original_fe_op_err_p1),
      .fe_op_sack_p1(original_fe_op_sack_p1),
      .fe_op_snp_p1(original_fe_op_snp_p1),
      .fe_op_hasdata_p1(original_fe_op_hasdata_p1),
      .fe_op_gdrop_p1(original_fe_op_gdrop_p1),
      .fe_op_mnt_p1(original_fe_op_mnt_p1),
      .fe_op_way_p1(original_fe_op_way_p1),
      .fe_op_range_p1(original_fe_op_range_p1),
      .fe_op_base_p1(original_fe_op_base_p1),
      .fe_op_limit_p1(original_fe_op_limit_p1),
      .fe_rs_resv(original_fe_rs_resv)
  );

  isl_slice_fe_mutant #(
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
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .xb_rq_valid(xb_rq_valid),
      .xb_rq_core(xb_rq_core),
      .xb_rq_op(xb_rq_op),
      .xb_rq_addr(xb_rq_addr),
      .xb_rq_beat(xb_rq_beat),
      .xb_rq_txid(xb_rq_txid),
      .xb_rq_part(xb_rq_part),
      .xb_rq_pull(xb_rq_pull),
      .st_sw_valid(st_sw_valid),
      .st_sw_addr(st_sw_addr),
      .st_sw_data(st_sw_data),
      .st_sw_mask(st_sw_mask),
      .st_sw_pin(st_sw_pin),
      .st_sw_part(st_sw_part),
      .st_sw_tag(st_sw_tag),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid(mt_op_valid),
      .mt_op(mt_op),
      .mt_set(mt_set),
      .mt_way(mt_way),
      .mt_by_range(mt_by_range),
      .mt_base(mt_base),
      .mt_limit(mt_limit),
      .ms_in_valid(ms_in_valid),
      .ms_in_addr(ms_in_addr),
      .ms_in_data(ms_in_data),
      .ms_in_poison(ms_in_poison),
      .ms_in_tgt(ms_in_tgt),
      .ms_in_grant(ms_in_grant),
      .ms_in_dirty(ms_in_dirty),
      .ms_in_err(ms_in_err),
      .ms_in_sack(ms_in_sack),
      .ms_in_stag(ms_in_stag),
      .ms_in_part(ms_in_part),
      .ms_in_gdrop(ms_in_gdrop),
      .sn_cp_valid(sn_cp_valid),
      .sn_cp_addr(sn_cp_addr),
      .sn_cp_op(sn_cp_op),
      .sn_cp_tgt(sn_cp_tgt),
      .sn_cp_hasdata(sn_cp_hasdata),
      .sn_cp_data(sn_cp_data),
      .sn_cp_poison(sn_cp_poison),
      .sn_sa_wait(sn_sa_wait),
      .wb_wd_valid(wb_wd_valid),
      .wb_wd_addr(wb_wd_addr),
      .wb_wd_core(wb_wd_core),
      .wb_wd_data(wb_wd_data),
      .wb_wd_poison(wb_wd_poison),
      .dc_sc_valid(dc_sc_valid),
      .dc_sc_addr(dc_sc_addr),
      .dc_sc_data(dc_sc_data),
      .dc_sc_poison(dc_sc_poison),
      .rs_room(rs_room),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
      .tp_gt_free(tp_gt_free),
      .wc_win_wake(wc_win_wake),
      .wc_win_state(wc_win_state),
      .pf_pq_valid(pf_pq_valid),
      .fe_pq_ready(mutant_fe_pq_ready),
      .pf_pq_addr(pf_pq_addr),
      .pf_pq_part(pf_pq_part),
      .ms_pf_open(ms_pf_open),
      .tp_pf_alloc(tp_pf_alloc),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .fe_op_pf_p1(mutant_fe_op_pf_p1),
      .fe_pf_drop(mutant_fe_pf_drop),
      .xb_rq_ready(mutant_xb_rq_ready),
      .st_sw_ready(mutant_st_sw_ready),
      .fe_mt_ready(mutant_fe_mt_ready),
      .fe_in_ready(mutant_fe_in_ready),
      .fe_cp_ready(mutant_fe_cp_ready),
      .fe_wd_ready(mutant_fe_wd_ready),
      .fe_sc_ready(mutant_fe_sc_ready),
      .fe_op_valid_p1(mutant_fe_op_valid_p1),
      .fe_op_kind_p1(mutant_fe_op_kind_p1),
      .fe_op_slot_p1(mutant_fe_op_slot_p1),
      .fe_op_replay_p1(mutant_fe_op_replay_p1),
      .fe_op_addr_p1(mutant_fe_op_addr_p1),
      .fe_op_core_p1(mutant_fe_op_core_p1),
      .fe_op_req_p1(mutant_fe_op_req_p1),
      .fe_op_beat_p1(mutant_fe_op_beat_p1),
      .fe_op_txid_p1(mutant_fe_op_txid_p1),
      .fe_op_part_p1(mutant_fe_op_part_p1),
      .fe_op_pin_p1(mutant_fe_op_pin_p1),
      .fe_op_stag_p1(mutant_fe_op_stag_p1),
      .fe_op_mask_p1(mutant_fe_op_mask_p1),
      .fe_op_data_p1(mutant_fe_op_data_p1),
      .fe_op_poison_p1(mutant_fe_op_poison_p1),
      .fe_op_tgt_p1(mutant_fe_op_tgt_p1),
      .fe_op_grant_p1(mutant_fe_op_grant_p1),
      .fe_op_dirty_p1(mutant_fe_op_dirty_p1),
      .fe_op_err_p1(mutant_fe_op_err_p1),
      .fe_op_sack_p1(mutant_fe_op_sack_p1),
      .fe_op_snp_p1(mutant_fe_op_snp_p1),
      .fe_op_hasdata_p1(mutant_fe_op_hasdata_p1),
      .fe_op_gdrop_p1(mutant_fe_op_gdrop_p1),
      .fe_op_mnt_p1(mutant_fe_op_mnt_p1),
      .fe_op_way_p1(mutant_fe_op_way_p1),
      .fe_op_range_p1(mutant_fe_op_range_p1),
      .fe_op_base_p1(mutant_fe_op_base_p1),
      .fe_op_limit_p1(mutant_fe_op_limit_p1),
      .fe_rs_resv(mutant_fe_rs_resv)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // The op fields are a payload that the tag pipeline reads only while
  // fe_op_valid_p1 is asserted, so they are compared only then.
  always @* begin
    assert (original_xb_rq_ready == mutant_xb_rq_ready);
    assert (original_st_sw_ready == mutant_st_sw_ready);
    assert (original_fe_mt_ready == mutant_fe_mt_ready);
    assert (original_fe_in_ready == mutant_fe_in_ready);
    assert (original_fe_cp_ready == mutant_fe_cp_ready);
    assert (original_fe_wd_ready == mutant_fe_wd_ready);
    assert (original_fe_sc_ready == mutant_fe_sc_ready);
    assert (original_fe_pq_ready == mutant_fe_pq_ready);
    assert (original_fe_pf_drop == mutant_fe_pf_drop);
    if (original_fe_op_valid_p1) assert (original_fe_op_pf_p1 == mutant_fe_op_pf_p1);
    assert (original_fe_op_valid_p1 == mutant_fe_op_valid_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_kind_p1 == mutant_fe_op_kind_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_slot_p1 == mutant_fe_op_slot_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_replay_p1 == mutant_fe_op_replay_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_addr_p1 == mutant_fe_op_addr_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_core_p1 == mutant_fe_op_core_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_req_p1 == mutant_fe_op_req_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_beat_p1 == mutant_fe_op_beat_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_txid_p1 == mutant_fe_op_txid_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_part_p1 == mutant_fe_op_part_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_pin_p1 == mutant_fe_op_pin_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_stag_p1 == mutant_fe_op_stag_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_mask_p1 == mutant_fe_op_mask_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_data_p1 == mutant_fe_op_data_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_poison_p1 == mutant_fe_op_poison_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_tgt_p1 == mutant_fe_op_tgt_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_grant_p1 == mutant_fe_op_grant_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_dirty_p1 == mutant_fe_op_dirty_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_err_p1 == mutant_fe_op_err_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_sack_p1 == mutant_fe_op_sack_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_snp_p1 == mutant_fe_op_snp_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_hasdata_p1 == mutant_fe_op_hasdata_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_gdrop_p1 == mutant_fe_op_gdrop_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_mnt_p1 == mutant_fe_op_mnt_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_way_p1 == mutant_fe_op_way_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_range_p1 == mutant_fe_op_range_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_base_p1 == mutant_fe_op_base_p1);
    if (original_fe_op_valid_p1) assert (original_fe_op_limit_p1 == mutant_fe_op_limit_p1);
    assert (original_fe_rs_resv == mutant_fe_rs_resv);
  end

endmodule
