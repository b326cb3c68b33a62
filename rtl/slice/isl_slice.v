// Cache slice

module isl_slice (
    clk,
    rst_n,
    xb_rq_valid,
    xb_rq_ready,
    xb_rq_core,
    xb_rq_op,
    xb_rq_addr,
    xb_rq_beat,
    xb_rq_txid,
    xb_rq_part,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    xb_sr_txid,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_home,
    xb_wd_beat,
    xb_wd_last,
    xb_wd_poison,
    xb_wd_data,
    sn_snp_tgt,
    xb_snp_acc,
    sn_snp_op,
    sn_snp_addr,
    sn_snp_limit,
    sn_snp_home,
    ms_rc_tgt,
    xb_rc_acc,
    ms_rc_op,
    ms_rc_txid,
    ms_rc_grant,
    ms_rc_beat,
    ms_rc_last,
    ms_rc_poison,
    ms_rc_home,
    ms_rc_data,
    ms_rf_tgt,
    xb_rf_acc,
    ms_rf_op,
    ms_rf_txid,
    ms_rf_grant,
    ms_rf_beat,
    ms_rf_last,
    ms_rf_poison,
    ms_rf_home,
    ms_rf_data,
    rs_ro_tgt,
    xb_ro_acc,
    rs_ro_op,
    rs_ro_txid,
    rs_ro_grant,
    rs_ro_beat,
    rs_ro_last,
    rs_ro_poison,
    rs_ro_home,
    rs_ro_data,
    st_sw_valid,
    st_sw_ready,
    st_sw_addr,
    st_sw_data,
    st_sw_mask,
    st_sw_pin,
    st_sw_part,
    st_sw_tag,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err,
    cf_gen,
    cf_masks,
    cf_pinned,
    cf_win_base,
    cf_win_limit,
    cf_win_en,
    cf_bw_en,
    cf_bw_rate,
    cf_bw_burst,
    tp_gen,
    wc_win_state,
    wc_open_ready,
    mt_open_go,
    wc_sweep_req,
    mt_sweep_done,
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info,
    sl_err_more,
    sl_err_drops,
    tp_occ_inc,
    tp_occ_dec,
    mt_slice_busy,
    mt_op_valid,
    fe_mt_ready,
    mt_op,
    mt_set,
    mt_way,
    mt_by_range,
    mt_base,
    mt_limit,
    tp_mt_done,
    tp_mt_set,
    tp_mt_scan,
    tp_mt_ways,
    tp_mt_retry,
    tp_mt_err,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    m_ruser,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_wuser,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    of_cnt_offer,
    of_cnt_accept,
    of_cnt_skip,
    bw_hold,
    bw_mon_part,
    bw_mon_none,
    pf_pq_valid,
    fe_pq_ready,
    pf_pq_addr,
    pf_pq_part,
    sl_pf_drop,
    sl_pf_read,
    sl_pf_late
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
  parameter P_OFFERS = 8;
  parameter P_PF_QUEUE = 4;
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  // Widths of the units' own fields
  localparam RS_ROOM_W = 6;
  localparam ERR_KIND_W = 3;
  localparam ERR_INFO_W = 16;
  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  input wire clk;
  input wire rst_n;

  // Core requests
  input wire xb_rq_valid;
  output wire xb_rq_ready;
  input wire [CORE_W-1:0] xb_rq_core;
  input wire [REQ_OP_W-1:0] xb_rq_op;
  input wire [LINE_W-1:0] xb_rq_addr;
  input wire xb_rq_beat;
  input wire [TXID_W-1:0] xb_rq_txid;
  input wire [PART_W-1:0] xb_rq_part;

  // Snoop responses
  input wire [P_CORES-1:0] xb_sr_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  input wire [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  input wire [P_CORES*TXID_W-1:0] xb_sr_txid;

  // Write data
  input wire xb_wd_valid;
  input wire [CORE_W-1:0] xb_wd_core;
  input wire [HOME_LOCAL_W-1:0] xb_wd_home;
  input wire xb_wd_beat;
  input wire xb_wd_last;
  input wire xb_wd_poison;
  input wire [BEAT_BITS-1:0] xb_wd_data;

  // Snoops
  output wire [P_CORES-1:0] sn_snp_tgt;
  input wire [P_CORES-1:0] xb_snp_acc;
  output wire [SNP_OP_W-1:0] sn_snp_op;
  output wire [LINE_W-1:0] sn_snp_addr;
  output wire [LINE_W-1:0] sn_snp_limit;
  output wire [HOME_LOCAL_W-1:0] sn_snp_home;

  // Critical fill lane
  output wire [P_CORES-1:0] ms_rc_tgt;
  input wire [P_CORES-1:0] xb_rc_acc;
  output wire [RSP_OP_W-1:0] ms_rc_op;
  output wire [P_CORES*TXID_W-1:0] ms_rc_txid;
  output wire [GNT_W-1:0] ms_rc_grant;
  output wire ms_rc_beat;
  output wire ms_rc_last;
  output wire ms_rc_poison;
  output wire [P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  output wire [BEAT_BITS-1:0] ms_rc_data;

  // Fill lane
  output wire [P_CORES-1:0] ms_rf_tgt;
  input wire [P_CORES-1:0] xb_rf_acc;
  output wire [RSP_OP_W-1:0] ms_rf_op;
  output wire [P_CORES*TXID_W-1:0] ms_rf_txid;
  output wire [GNT_W-1:0] ms_rf_grant;
  output wire ms_rf_beat;
  output wire ms_rf_last;
  output wire ms_rf_poison;
  output wire [P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  output wire [BEAT_BITS-1:0] ms_rf_data;

  // Response lane
  output wire [P_CORES-1:0] rs_ro_tgt;
  input wire [P_CORES-1:0] xb_ro_acc;
  output wire [RSP_OP_W-1:0] rs_ro_op;
  output wire [P_CORES*TXID_W-1:0] rs_ro_txid;
  output wire [GNT_W-1:0] rs_ro_grant;
  output wire rs_ro_beat;
  output wire rs_ro_last;
  output wire rs_ro_poison;
  output wire [HOME_LOCAL_W-1:0] rs_ro_home;
  output wire [BEAT_BITS-1:0] rs_ro_data;

  // Stash line writes
  input wire st_sw_valid;
  output wire st_sw_ready;
  input wire [LINE_W-1:0] st_sw_addr;
  input wire [LINE_BITS-1:0] st_sw_data;
  input wire [LINE_BYTES-1:0] st_sw_mask;
  input wire st_sw_pin;
  input wire [PART_W-1:0] st_sw_part;
  input wire [STASH_TAG_W-1:0] st_sw_tag;
  output wire tp_sa_valid;
  output wire [STASH_TAG_W-1:0] tp_sa_tag;
  output wire tp_sa_err;

  // Configuration
  input wire [GEN_W-1:0] cf_gen;
  input wire [PARTS*P_WAYS-1:0] cf_masks;
  input wire [P_WAYS-1:0] cf_pinned;
  input wire [WINDOWS*PAGE_W-1:0] cf_win_base;
  input wire [WINDOWS*PAGE_W-1:0] cf_win_limit;
  input wire [WINDOWS-1:0] cf_win_en;
  input wire [PARTS-1:0] cf_bw_en;
  input wire [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input wire [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  output wire [GEN_W-1:0] tp_gen;
  output wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  output wire [WINDOWS-1:0] wc_open_ready;
  input wire [WINDOWS-1:0] mt_open_go;
  output wire [WINDOWS-1:0] wc_sweep_req;
  input wire [WINDOWS-1:0] mt_sweep_done;
  output wire sl_err_valid;
  output wire [ERR_KIND_W-1:0] sl_err_kind;
  output wire [LINE_W-1:0] sl_err_addr;
  output wire [ERR_INFO_W-1:0] sl_err_info;
  output wire [ERR_MORE_W-1:0] sl_err_more;
  output wire [ERR_MORE_W-1:0] sl_err_drops;
  output wire [PARTS-1:0] tp_occ_inc;
  output wire [PARTS-1:0] tp_occ_dec;

  // Maintenance
  input wire mt_slice_busy;
  input wire mt_op_valid;
  output wire fe_mt_ready;
  input wire [MNT_OP_W-1:0] mt_op;
  input wire [SET_W-1:0] mt_set;
  input wire [WAY_W-1:0] mt_way;
  input wire mt_by_range;
  input wire [PAGE_W-1:0] mt_base;
  input wire [PAGE_W-1:0] mt_limit;
  output wire tp_mt_done;
  output wire [SET_W-1:0] tp_mt_set;
  output wire tp_mt_scan;
  output wire [P_WAYS-1:0] tp_mt_ways;
  output wire tp_mt_retry;
  output wire tp_mt_err;

  // Memory master
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [P_PA-1:0] m_araddr;
  output wire [MEM_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [MEM_DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;
  input wire m_ruser;
  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [P_PA-1:0] m_awaddr;
  output wire [MEM_LEN_W-1:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire m_wvalid;
  input wire m_wready;
  output wire [MEM_DATA_W-1:0] m_wdata;
  output wire [MEM_DATA_W/8-1:0] m_wstrb;
  output wire m_wlast;
  output wire m_wuser;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;

  // L2 stash offer counts
  output wire of_cnt_offer;
  output wire of_cnt_accept;
  output wire of_cnt_skip;

  // Bandwidth regulation
  output wire [PARTS-1:0] bw_hold;
  output wire [PARTS*BW_MON_W-1:0] bw_mon_part;
  output wire [BW_MON_W-1:0] bw_mon_none;

  // Prefetches and their events
  input wire pf_pq_valid;
  output wire fe_pq_ready;
  input wire [LINE_W-1:0] pf_pq_addr;
  input wire [PART_W-1:0] pf_pq_part;
  output wire [PF_DROP_W-1:0] sl_pf_drop;
  output wire sl_pf_read;
  output wire sl_pf_late;

  // Prefetch signals between the units
  wire fe_op_pf_p1;
  wire fe_pf_drop;
  wire tp_pf_drop;
  wire tp_pf_late;
  wire tp_ms_cancel_valid;
  wire [MSHR_W-1:0] tp_ms_cancel_idx;
  wire [LINE_W-1:0] tp_ms_cancel_addr;
  wire [P_MSHRS-1:0] ms_pf;
  wire [P_MSHRS-1:0] ms_pf_tgt;
  wire [P_MSHRS-1:0] ms_cancel;
  wire [MSHR_W:0] ms_pf_open;
  wire ms_lk_ib_pf_p2;
  wire ms_ar_pf;
  wire tp_pf_alloc;

  // The drop reason and the arrival vector serve the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PFD_W-1:0] tp_pf_drop_reason;
  wire [P_MSHRS-1:0] ms_arrived;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count prefetch drops of the front end and the tag pipeline
  assign sl_pf_drop = {{(PF_DROP_W - 1) {1'b0}}, fe_pf_drop} +
      {{(PF_DROP_W - 1) {1'b0}}, tp_pf_drop};
  assign sl_pf_late = tp_pf_late;

  // Front end outputs
  wire fe_in_ready;
  wire fe_cp_ready;
  wire fe_wd_ready;
  wire fe_sc_ready;
  wire fe_op_valid_p1;
  wire [OPK_W-1:0] fe_op_kind_p1;
  wire [WAIT_W-1:0] fe_op_slot_p1;
  wire fe_op_replay_p1;
  wire [LINE_W-1:0] fe_op_addr_p1;
  wire [CORE_W-1:0] fe_op_core_p1;
  wire [REQ_OP_W-1:0] fe_op_req_p1;
  wire fe_op_beat_p1;
  wire [TXID_W-1:0] fe_op_txid_p1;
  wire [PART_W-1:0] fe_op_part_p1;
  wire fe_op_pin_p1;
  wire [STASH_TAG_W-1:0] fe_op_stag_p1;
  wire [LINE_BYTES-1:0] fe_op_mask_p1;
  wire [LINE_BITS-1:0] fe_op_data_p1;
  wire [1:0] fe_op_poison_p1;
  wire [P_CORES-1:0] fe_op_tgt_p1;
  wire [GNT_W-1:0] fe_op_grant_p1;
  wire fe_op_dirty_p1;
  wire fe_op_err_p1;
  wire fe_op_sack_p1;
  wire [SNP_OP_W-1:0] fe_op_snp_p1;
  wire fe_op_hasdata_p1;
  wire [P_GRANTS-1:0] fe_op_gdrop_p1;
  wire [MNT_OP_W-1:0] fe_op_mnt_p1;
  wire [WAY_W-1:0] fe_op_way_p1;
  wire fe_op_range_p1;
  wire [PAGE_W-1:0] fe_op_base_p1;
  wire [PAGE_W-1:0] fe_op_limit_p1;
  wire fe_rs_resv;

  // Tag pipeline outputs
  wire tp_pk_valid;
  wire [WAIT_W-1:0] tp_pk_slot;
  wire [PK_W-1:0] tp_pk_reason;
  wire tp_pk_wake;
  wire tp_dn_valid;
  wire [WAIT_W-1:0] tp_dn_slot;
  wire tp_rel_valid;
  wire [LINE_W-1:0] tp_rel_addr;
  wire [1:0] tp_rs_unresv;
  wire [P_GRANTS-1:0] tp_gt_free;
  wire [LINE_W-1:0] tp_lk_addr_p1;
  wire [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  wire [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  wire [WINDOWS-1:0] tp_act_win_en;
  wire tp_ms_alloc_valid;
  wire [MSHR_W-1:0] tp_ms_alloc_idx;
  wire [LINE_W-1:0] tp_ms_alloc_addr;
  wire [WAY_W-1:0] tp_ms_alloc_way;
  wire [MSK_W-1:0] tp_ms_alloc_kind;
  wire [CORE_W-1:0] tp_ms_alloc_core;
  wire [TXID_W-1:0] tp_ms_alloc_txid;
  wire tp_ms_alloc_beat;
  wire [GNT_W-1:0] tp_ms_alloc_grant;
  wire [GRANT_W-1:0] tp_ms_alloc_gidx;
  wire [PART_W-1:0] tp_ms_alloc_part;
  wire tp_ms_alloc_none;
  wire tp_ms_alloc_debit;
  wire [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  wire [LINE_BITS-1:0] tp_ms_alloc_data;
  wire [LINE_BYTES-1:0] tp_ms_alloc_mask;
  wire tp_ms_merge_valid;
  wire [MSHR_W-1:0] tp_ms_merge_idx;
  wire [CORE_W-1:0] tp_ms_merge_core;
  wire [TXID_W-1:0] tp_ms_merge_txid;
  wire [GRANT_W-1:0] tp_ms_merge_gidx;
  wire tp_sn_alloc_valid;
  wire [SNP_W-1:0] tp_sn_alloc_idx;
  wire [SNP_OP_W-1:0] tp_sn_alloc_op;
  wire [P_CORES-1:0] tp_sn_alloc_tgt;
  wire [LINE_W-1:0] tp_sn_alloc_addr;
  wire [WAY_W-1:0] tp_sn_alloc_way;
  wire tp_sn_alloc_victim;
  wire tp_sn_alloc_wb_valid;
  wire [WB_W-1:0] tp_sn_alloc_wb_idx;
  wire tp_sn_alloc_stash;
  wire [STASH_TAG_W-1:0] tp_sn_alloc_stag;
  wire tp_wb_alloc_valid;
  wire [WB_W-1:0] tp_wb_alloc_idx;
  wire [WBK_W-1:0] tp_wb_alloc_kind;
  wire [LINE_W-1:0] tp_wb_alloc_addr;
  wire [WAY_W-1:0] tp_wb_alloc_way;
  wire [CORE_W-1:0] tp_wb_alloc_core;
  wire tp_wb_alloc_need_data;
  wire tp_wb_alloc_need_snoop;
  wire [PART_W-1:0] tp_wb_alloc_part;
  wire tp_wb_alloc_none;
  wire tp_wb_alloc_debit;
  wire tp_dc_valid;
  wire [DC_OP_W-1:0] tp_dc_op;
  wire [SET_W-1:0] tp_dc_set;
  wire [WAY_W-1:0] tp_dc_way;
  wire [LINE_W-1:0] tp_dc_addr;
  wire [LINE_BITS-1:0] tp_dc_wdata;
  wire [1:0] tp_dc_wpoison;
  wire [LINE_BYTES-1:0] tp_dc_wmask;
  wire [WB_W-1:0] tp_dc_wb_idx;
  wire [CORE_W-1:0] tp_dc_core;
  wire [TXID_W-1:0] tp_dc_txid;
  wire [GNT_W-1:0] tp_dc_grant;
  wire [HOME_LOCAL_W-1:0] tp_dc_home;
  wire tp_dc_beat;
  wire tp_rs_valid;
  wire [CORE_W-1:0] tp_rs_core;
  wire [RSP_OP_W-1:0] tp_rs_op;
  wire [TXID_W-1:0] tp_rs_txid;
  wire [GNT_W-1:0] tp_rs_grant;
  wire [HOME_LOCAL_W-1:0] tp_rs_home;
  wire [LINE_W-1:0] tp_sa_addr;
  wire tp_err_valid;
  wire [2:0] tp_err_kind;
  wire [LINE_W-1:0] tp_err_addr;
  wire [ERR_INFO_W-1:0] tp_err_info;
  wire tp_err_more;

  // MSHR unit outputs
  wire [P_MSHRS-1:0] ms_free;
  wire [P_MSHRS-1:0] ms_mergeable;
  wire [P_MSHRS*GNT_W-1:0] ms_class;
  wire ms_lk_hit_p2;
  wire [MSHR_W-1:0] ms_lk_idx_p2;
  wire ms_lk_ib_hit_p2;
  wire [P_WAYS-1:0] ms_lk_wmask_p2;
  wire ms_ar_valid;
  wire [MSHR_W-1:0] ms_ar_idx;
  wire [LINE_W-1:0] ms_ar_addr;
  wire ms_ar_beat;
  wire [PART_W-1:0] ms_ar_part;
  wire ms_ar_none;
  wire ms_ar_debit;
  wire ms_fb_ready;
  wire ms_in_valid;
  wire [LINE_W-1:0] ms_in_addr;
  wire [LINE_BITS-1:0] ms_in_data;
  wire [1:0] ms_in_poison;
  wire [P_CORES-1:0] ms_in_tgt;
  wire [GNT_W-1:0] ms_in_grant;
  wire ms_in_dirty;
  wire ms_in_err;
  wire ms_in_sack;
  wire [STASH_TAG_W-1:0] ms_in_stag;
  wire [PART_W-1:0] ms_in_part;
  wire [P_GRANTS-1:0] ms_in_gdrop;
  wire ms_rel_valid;
  wire [LINE_W-1:0] ms_rel_addr;
  wire ms_err_valid;
  wire [ERR_KIND_W-1:0] ms_err_kind;
  wire [LINE_W-1:0] ms_err_addr;
  wire [ERR_INFO_W-1:0] ms_err_info;

  // Snoop engine outputs
  wire [P_SNPS-1:0] sn_free;
  wire sn_lk_hit_p2;
  wire [P_WAYS-1:0] sn_lk_wmask_p2;
  wire sn_rel_valid;
  wire [LINE_W-1:0] sn_rel_addr;
  wire sn_cp_valid;
  wire [LINE_W-1:0] sn_cp_addr;
  wire [SNP_OP_W-1:0] sn_cp_op;
  wire [P_CORES-1:0] sn_cp_tgt;
  wire sn_cp_hasdata;
  wire [LINE_BITS-1:0] sn_cp_data;
  wire [1:0] sn_cp_poison;
  wire sn_wb_valid;
  wire [WB_W-1:0] sn_wb_idx;
  wire sn_wb_hasdata;
  wire [LINE_BITS-1:0] sn_wb_data;
  wire [1:0] sn_wb_poison;
  wire sn_sa_valid;
  wire sn_sa_ready;
  wire sn_sa_wait;
  wire [STASH_TAG_W-1:0] sn_sa_tag;
  wire [LINE_W-1:0] sn_sa_addr;
  wire [P_CORES-1:0] sn_eng_tgt;
  wire [SNP_OP_W-1:0] sn_eng_op;
  wire [LINE_W-1:0] sn_eng_addr;
  wire [LINE_W-1:0] sn_eng_limit;
  wire [HOME_LOCAL_W-1:0] sn_eng_home;
  wire sn_eng_wait;
  wire sn_err_valid;
  wire [ERR_KIND_W-1:0] sn_err_kind;
  wire [LINE_W-1:0] sn_err_addr;
  wire [ERR_INFO_W-1:0] sn_err_info;
  wire sn_err_more;
  wire sn_rs_ready;
  wire sn_rs_done;
  wire [WIN_IDX_W-1:0] sn_rs_win;

  // Window controller outputs
  wire [WINDOWS-1:0] wc_win_recalled;
  wire wc_win_wake;
  wire wc_rs_valid;
  wire [SNP_OP_W-1:0] wc_rs_op;
  wire [WIN_IDX_W-1:0] wc_rs_win;
  wire [PAGE_W-1:0] wc_rs_base;
  wire [PAGE_W-1:0] wc_rs_limit;

  // Writeback unit outputs
  wire [P_WBS-1:0] wb_free;
  wire wb_lk_block_p2;
  wire wb_lk_fwd_p2;
  wire [P_WAYS-1:0] wb_lk_wmask_p2;
  wire wb_rel_valid;
  wire [LINE_W-1:0] wb_rel_addr;
  wire wat_rel_valid;
  wire [LINE_W-1:0] wat_rel_addr;
  wire wb_wd_valid;
  wire [LINE_W-1:0] wb_wd_addr;
  wire [CORE_W-1:0] wb_wd_core;
  wire [LINE_BITS-1:0] wb_wd_data;
  wire [1:0] wb_wd_poison;
  wire wb_ar_ready;
  wire wb_fb_valid;
  wire [MSHR_W-1:0] wb_fb_id;
  wire [BEAT_BITS-1:0] wb_fb_data;
  wire [1:0] wb_fb_resp;
  wire wb_fb_last;
  wire wb_fb_poison;
  wire wb_rin_valid;
  wire [MSHR_W-1:0] wb_rin_id;
  wire wb_err_valid;
  wire [2:0] wb_err_kind;
  wire [LINE_W-1:0] wb_err_addr;
  wire [15:0] wb_err_info;
  wire mm_ar_charge;
  wire [PART_W-1:0] mm_ar_part;
  wire mm_ar_none;
  wire mm_ar_debit;
  wire mm_aw_charge;
  wire [PART_W-1:0] mm_aw_part;
  wire mm_aw_none;
  wire mm_aw_debit;

  // Data array outputs
  wire dc_rs_valid;
  wire [CORE_W-1:0] dc_rs_core;
  wire [TXID_W-1:0] dc_rs_txid;
  wire [GNT_W-1:0] dc_rs_grant;
  wire [HOME_LOCAL_W-1:0] dc_rs_home;
  wire dc_rs_beat;
  wire [LINE_BITS-1:0] dc_rs_data;
  wire [1:0] dc_rs_poison;
  wire dc_wb_valid;
  wire [WB_W-1:0] dc_wb_idx;
  wire [LINE_BITS-1:0] dc_wb_data;
  wire [1:0] dc_wb_poison;
  wire dc_sc_valid;
  wire [LINE_W-1:0] dc_sc_addr;
  wire [LINE_BITS-1:0] dc_sc_data;
  wire [1:0] dc_sc_poison;
  wire dc_lk_block_p2;
  wire [P_WAYS-1:0] dc_lk_wmask_p2;
  wire dc_rel_valid;
  wire [LINE_W-1:0] dc_rel_addr;
  wire dc_err_valid;
  wire [2:0] dc_err_kind;
  wire [LINE_W-1:0] dc_err_addr;
  wire [15:0] dc_err_info;

  // Response unit outputs
  wire [RS_ROOM_W-1:0] rs_room;

  // Offer table outputs
  wire of_snp_sel;
  wire [P_CORES-1:0] of_sn_acc;
  wire of_pl_valid;
  wire [CORE_W-1:0] of_pl_core;
  wire [LINE_W-1:0] of_pl_addr;
  wire [TXID_W-1:0] of_pl_txid;
  wire [PART_W-1:0] of_pl_part;
  wire of_err_valid;
  wire [ERR_KIND_W-1:0] of_err_kind;
  wire [LINE_W-1:0] of_err_addr;
  wire [ERR_INFO_W-1:0] of_err_info;
  wire of_err_more;

  // Request queue input, shared by pulls and the crossbar
  wire fe_rq_ready;
  wire sl_rq_valid;
  wire [CORE_W-1:0] sl_rq_core;
  wire [REQ_OP_W-1:0] sl_rq_op;
  wire [LINE_W-1:0] sl_rq_addr;
  wire sl_rq_beat;
  wire [TXID_W-1:0] sl_rq_txid;
  wire [PART_W-1:0] sl_rq_part;

  // MSHR fill lane before the fill port
  wire [P_CORES-1:0] ms_fill_tgt;
  wire [P_CORES-1:0] sl_fill_acc;
  wire [RSP_OP_W-1:0] ms_fill_op;
  wire [P_CORES*TXID_W-1:0] ms_fill_txid;
  wire [GNT_W-1:0] ms_fill_grant;
  wire ms_fill_beat;
  wire ms_fill_last;
  wire ms_fill_poison;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_fill_home;
  wire [BEAT_BITS-1:0] ms_fill_data;

  // Second response lane, sent on the fill port when it is free
  wire [P_CORES-1:0] rs_alt_tgt;
  wire [P_CORES-1:0] sl_alt_acc;
  wire [RSP_OP_W-1:0] rs_alt_op;
  wire [P_CORES*TXID_W-1:0] rs_alt_txid;
  wire [GNT_W-1:0] rs_alt_grant;
  wire rs_alt_beat;
  wire rs_alt_last;
  wire rs_alt_poison;
  wire [HOME_LOCAL_W-1:0] rs_alt_home;
  wire [BEAT_BITS-1:0] rs_alt_data;

  // Fill port owner
  reg sl_fill_lock;
  reg sl_alt_lock;
  wire sl_alt_sel;

  // Snoop answers and write data registered at the slice edge
  reg [P_CORES-1:0] sl_srsp_valid;
  reg [P_CORES*SRSP_OP_W-1:0] sl_srsp_op;
  reg [P_CORES*HOME_LOCAL_W-1:0] sl_srsp_home;
  reg [P_CORES*TXID_W-1:0] sl_srsp_txid;
  reg sl_wdat_valid;
  reg [CORE_W-1:0] sl_wdat_core;
  reg [HOME_LOCAL_W-1:0] sl_wdat_home;
  reg sl_wdat_beat;
  reg sl_wdat_last;
  reg sl_wdat_poison;
  reg [BEAT_BITS-1:0] sl_wdat_data;

  // Lanes split by home kind
  wire [P_CORES-1:0] sl_sr_grant_valid;
  wire [P_CORES-1:0] sl_sr_snoop_valid;
  wire [P_CORES-1:0] sl_sr_offer_valid;
  wire sl_wd_wbuf_valid;
  wire sl_wd_other_valid;

  // Register SRSP and WDAT before their home decode
  // The home index fans out into the load enables of the writeback entries and the snoop
  // entries, which the slice alone cannot reach from a port in the cycle it arrives.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_srsp_valid <= {P_CORES{1'b0}};
      sl_wdat_valid <= 1'b0;
    end else begin
      sl_srsp_valid <= xb_sr_valid;
      sl_wdat_valid <= xb_wd_valid;
    end
  end

  always @(posedge clk) begin
    sl_srsp_op <= xb_sr_op;
    sl_srsp_home <= xb_sr_home;
    sl_srsp_txid <= xb_sr_txid;
    sl_wdat_core <= xb_wd_core;
    sl_wdat_home <= xb_wd_home;
    sl_wdat_beat <= xb_wd_beat;
    sl_wdat_last <= xb_wd_last;
    sl_wdat_poison <= xb_wd_poison;
    sl_wdat_data <= xb_wd_data;
  end

  genvar c;
  generate
    for (c = 0; c < P_CORES; c = c + 1) begin : g_sr_lane
      wire [HOME_KIND_W-1:0] sr_kind = sl_srsp_home[c*HOME_LOCAL_W+HOME_IDX_W+:HOME_KIND_W];
      wire [SRSP_OP_W-1:0] sr_op = sl_srsp_op[c*SRSP_OP_W+:SRSP_OP_W];
      wire sr_offer = sr_op >= SRSP_STASH_ACCEPT;
      wire sr_grant = (sr_kind == HOME_GRANT) && (sr_op == SRSP_COMP_ACK);
      wire sr_snoop = !sr_offer && ((sr_kind == HOME_RANGE) ||
          ((sr_kind == HOME_SNOOP) && ((sr_op == SRSP_ACK) || (sr_op == SRSP_ACK_DATA))));

      // Steer CompAcks to the grant table, snoop answers to the snoop engine, the rest to the
      // offer table
      // The offer table logs every message it cannot match, so a CompAck or snoop answer with
      // the wrong kind of home is reported there instead of vanishing.
      assign sl_sr_grant_valid[c] = sl_srsp_valid[c] && sr_grant;
      assign sl_sr_snoop_valid[c] = sl_srsp_valid[c] && sr_snoop;
      assign sl_sr_offer_valid[c] = sl_srsp_valid[c] && !sr_grant && !sr_snoop;
    end
  endgenerate

  // Share the fill port between fill beats and the second response lane
  // A message keeps the port from the cycle it is shown until every target
  // took it, because neither source may withdraw an offer. Fill beats win a
  // free port.
  assign sl_alt_sel = sl_alt_lock || (!sl_fill_lock && (ms_fill_tgt == {P_CORES{1'b0}}) &&
                                      (rs_alt_tgt != {P_CORES{1'b0}}));
  assign sl_fill_acc = sl_alt_sel ? {P_CORES{1'b0}} : xb_rf_acc;
  assign sl_alt_acc = sl_alt_sel ? xb_rf_acc : {P_CORES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_fill_lock <= 1'b0;
      sl_alt_lock  <= 1'b0;
    end else begin
      sl_fill_lock <= !sl_alt_sel && ((ms_fill_tgt & ~xb_rf_acc) != {P_CORES{1'b0}});
      sl_alt_lock  <= sl_alt_sel && ((rs_alt_tgt & ~xb_rf_acc) != {P_CORES{1'b0}});
    end
  end

  assign ms_rf_tgt = sl_alt_sel ? rs_alt_tgt : ms_fill_tgt;
  assign ms_rf_op = sl_alt_sel ? rs_alt_op : ms_fill_op;
  assign ms_rf_txid = sl_alt_sel ? rs_alt_txid : ms_fill_txid;
  assign ms_rf_grant = sl_alt_sel ? rs_alt_grant : ms_fill_grant;
  assign ms_rf_beat = sl_alt_sel ? rs_alt_beat : ms_fill_beat;
  assign ms_rf_last = sl_alt_sel ? rs_alt_last : ms_fill_last;
  assign ms_rf_poison = sl_alt_sel ? rs_alt_poison : ms_fill_poison;
  assign ms_rf_home = sl_alt_sel ? {P_CORES{rs_alt_home}} : ms_fill_home;
  assign ms_rf_data = sl_alt_sel ? rs_alt_data : ms_fill_data;

  // Stash recall acknowledgment held back by P5
  assign sn_sa_wait = sn_sa_valid && !sn_sa_ready;

  // Give pulls the request queue ahead of the crossbar
  assign sl_rq_valid = of_pl_valid || xb_rq_valid;
  assign sl_rq_core = of_pl_valid ? of_pl_core : xb_rq_core;
  assign sl_rq_op = of_pl_valid ? REQ_READ_SHARED : xb_rq_op;
  assign sl_rq_addr = of_pl_valid ? of_pl_addr : xb_rq_addr;
  assign sl_rq_beat = of_pl_valid ? 1'b0 : xb_rq_beat;
  assign sl_rq_txid = of_pl_valid ? of_pl_txid : xb_rq_txid;
  assign sl_rq_part = of_pl_valid ? of_pl_part : xb_rq_part;
  assign xb_rq_ready = fe_rq_ready && !of_pl_valid;

  // Steer write data beats by destination
  // Steer WriteBack data to the writeback unit and every other beat to the snoop engine
  // The snoop engine logs a beat with a grant or range home, which no unit is owed.
  assign sl_wd_wbuf_valid = sl_wdat_valid && (sl_wdat_home[HOME_IDX_W+:HOME_KIND_W] == HOME_WBUF);
  assign sl_wd_other_valid = sl_wdat_valid && (sl_wdat_home[HOME_IDX_W+:HOME_KIND_W] != HOME_WBUF);

  // Note a prefetch allocating at P5
  assign tp_pf_alloc = tp_ms_alloc_valid && (tp_ms_alloc_kind == MSK_PF);

  // Front end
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
      .P_PA(P_PA),
      .P_PF_QUEUE(P_PF_QUEUE),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .xb_rq_valid(sl_rq_valid),
      .xb_rq_ready(fe_rq_ready),
      .xb_rq_core(sl_rq_core),
      .xb_rq_op(sl_rq_op),
      .xb_rq_addr(sl_rq_addr),
      .xb_rq_beat(sl_rq_beat),
      .xb_rq_txid(sl_rq_txid),
      .xb_rq_part(sl_rq_part),
      .xb_rq_pull(of_pl_valid),
      .st_sw_valid(st_sw_valid),
      .st_sw_ready(st_sw_ready),
      .st_sw_addr(st_sw_addr),
      .st_sw_data(st_sw_data),
      .st_sw_mask(st_sw_mask),
      .st_sw_pin(st_sw_pin),
      .st_sw_part(st_sw_part),
      .st_sw_tag(st_sw_tag),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid(mt_op_valid),
      .fe_mt_ready(fe_mt_ready),
      .mt_op(mt_op),
      .mt_set(mt_set),
      .mt_way(mt_way),
      .mt_by_range(mt_by_range),
      .mt_base(mt_base),
      .mt_limit(mt_limit),
      .wc_win_wake(wc_win_wake),
      .wc_win_state(wc_win_state),
      .pf_pq_valid(pf_pq_valid),
      .fe_pq_ready(fe_pq_ready),
      .pf_pq_addr(pf_pq_addr),
      .pf_pq_part(pf_pq_part),
      .ms_pf_open(ms_pf_open),
      .tp_pf_alloc(tp_pf_alloc),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .fe_op_pf_p1(fe_op_pf_p1),
      .fe_pf_drop(fe_pf_drop),
      .ms_in_valid(ms_in_valid),
      .fe_in_ready(fe_in_ready),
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
      .fe_cp_ready(fe_cp_ready),
      .sn_cp_addr(sn_cp_addr),
      .sn_cp_op(sn_cp_op),
      .sn_cp_tgt(sn_cp_tgt),
      .sn_cp_hasdata(sn_cp_hasdata),
      .sn_cp_data(sn_cp_data),
      .sn_cp_poison(sn_cp_poison),
      .sn_sa_wait(sn_sa_wait),
      .wb_wd_valid(wb_wd_valid),
      .fe_wd_ready(fe_wd_ready),
      .wb_wd_addr(wb_wd_addr),
      .wb_wd_core(wb_wd_core),
      .wb_wd_data(wb_wd_data),
      .wb_wd_poison(wb_wd_poison),
      .dc_sc_valid(dc_sc_valid),
      .fe_sc_ready(fe_sc_ready),
      .dc_sc_addr(dc_sc_addr),
      .dc_sc_data(dc_sc_data),
      .dc_sc_poison(dc_sc_poison),
      .fe_op_valid_p1(fe_op_valid_p1),
      .fe_op_kind_p1(fe_op_kind_p1),
      .fe_op_slot_p1(fe_op_slot_p1),
      .fe_op_replay_p1(fe_op_replay_p1),
      .fe_op_addr_p1(fe_op_addr_p1),
      .fe_op_core_p1(fe_op_core_p1),
      .fe_op_req_p1(fe_op_req_p1),
      .fe_op_beat_p1(fe_op_beat_p1),
      .fe_op_txid_p1(fe_op_txid_p1),
      .fe_op_part_p1(fe_op_part_p1),
      .fe_op_pin_p1(fe_op_pin_p1),
      .fe_op_stag_p1(fe_op_stag_p1),
      .fe_op_mask_p1(fe_op_mask_p1),
      .fe_op_data_p1(fe_op_data_p1),
      .fe_op_poison_p1(fe_op_poison_p1),
      .fe_op_tgt_p1(fe_op_tgt_p1),
      .fe_op_grant_p1(fe_op_grant_p1),
      .fe_op_dirty_p1(fe_op_dirty_p1),
      .fe_op_err_p1(fe_op_err_p1),
      .fe_op_sack_p1(fe_op_sack_p1),
      .fe_op_snp_p1(fe_op_snp_p1),
      .fe_op_hasdata_p1(fe_op_hasdata_p1),
      .fe_op_gdrop_p1(fe_op_gdrop_p1),
      .fe_op_mnt_p1(fe_op_mnt_p1),
      .fe_op_way_p1(fe_op_way_p1),
      .fe_op_range_p1(fe_op_range_p1),
      .fe_op_base_p1(fe_op_base_p1),
      .fe_op_limit_p1(fe_op_limit_p1),
      .rs_room(rs_room),
      .fe_rs_resv(fe_rs_resv),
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
      .tp_gt_free(tp_gt_free)
  );

  // Tag pipeline
  isl_tag_pipe #(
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
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .fe_op_valid_p1(fe_op_valid_p1),
      .fe_op_kind_p1(fe_op_kind_p1),
      .fe_op_slot_p1(fe_op_slot_p1),
      .fe_op_replay_p1(fe_op_replay_p1),
      .fe_op_addr_p1(fe_op_addr_p1),
      .fe_op_core_p1(fe_op_core_p1),
      .fe_op_req_p1(fe_op_req_p1),
      .fe_op_beat_p1(fe_op_beat_p1),
      .fe_op_txid_p1(fe_op_txid_p1),
      .fe_op_part_p1(fe_op_part_p1),
      .fe_op_pin_p1(fe_op_pin_p1),
      .fe_op_stag_p1(fe_op_stag_p1),
      .fe_op_mask_p1(fe_op_mask_p1),
      .fe_op_data_p1(fe_op_data_p1),
      .fe_op_poison_p1(fe_op_poison_p1),
      .fe_op_tgt_p1(fe_op_tgt_p1),
      .fe_op_grant_p1(fe_op_grant_p1),
      .fe_op_dirty_p1(fe_op_dirty_p1),
      .fe_op_err_p1(fe_op_err_p1),
      .fe_op_sack_p1(fe_op_sack_p1),
      .fe_op_snp_p1(fe_op_snp_p1),
      .fe_op_hasdata_p1(fe_op_hasdata_p1),
      .fe_op_gdrop_p1(fe_op_gdrop_p1),
      .fe_op_mnt_p1(fe_op_mnt_p1),
      .fe_op_way_p1(fe_op_way_p1),
      .fe_op_range_p1(fe_op_range_p1),
      .fe_op_base_p1(fe_op_base_p1),
      .fe_op_limit_p1(fe_op_limit_p1),
      .fe_op_pf_p1(fe_op_pf_p1),
      .tp_pk_valid(tp_pk_valid),
      .tp_pk_slot(tp_pk_slot),
      .tp_pk_reason(tp_pk_reason),
      .tp_pk_wake(tp_pk_wake),
      .tp_dn_valid(tp_dn_valid),
      .tp_dn_slot(tp_dn_slot),
      .tp_rel_valid(tp_rel_valid),
      .tp_rel_addr(tp_rel_addr),
      .tp_rs_unresv(tp_rs_unresv),
      .tp_gt_free(tp_gt_free),
      .tp_mt_done(tp_mt_done),
      .tp_mt_set(tp_mt_set),
      .tp_mt_scan(tp_mt_scan),
      .tp_mt_ways(tp_mt_ways),
      .tp_mt_retry(tp_mt_retry),
      .tp_mt_err(tp_mt_err),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .ms_lk_hit_p2(ms_lk_hit_p2),
      .ms_lk_idx_p2(ms_lk_idx_p2),
      .ms_lk_ib_hit_p2(ms_lk_ib_hit_p2),
      .ms_lk_wmask_p2(ms_lk_wmask_p2),
      .ms_lk_ib_pf_p2(ms_lk_ib_pf_p2),
      .ms_pf(ms_pf),
      .ms_pf_tgt(ms_pf_tgt),
      .ms_cancel(ms_cancel),
      .sn_lk_hit_p2(sn_lk_hit_p2),
      .sn_lk_wmask_p2(sn_lk_wmask_p2),
      .wb_lk_block_p2(wb_lk_block_p2),
      .wb_lk_fwd_p2(wb_lk_fwd_p2),
      .wb_lk_wmask_p2(wb_lk_wmask_p2),
      .ms_mergeable(ms_mergeable),
      .ms_class(ms_class),
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .wb_free(wb_free),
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
      .xb_sr_valid(sl_sr_grant_valid),
      .xb_sr_op(sl_srsp_op),
      .xb_sr_home(sl_srsp_home),
      .cf_gen(cf_gen),
      .cf_masks(cf_masks),
      .cf_pinned(cf_pinned),
      .cf_win_base(cf_win_base),
      .cf_win_limit(cf_win_limit),
      .cf_win_en(cf_win_en),
      .tp_gen(tp_gen),
      .tp_act_win_base(tp_act_win_base),
      .tp_act_win_limit(tp_act_win_limit),
      .tp_act_win_en(tp_act_win_en),
      .wc_win_state(wc_win_state),
      .wc_win_recalled(wc_win_recalled),
      .wc_win_wake(wc_win_wake),
      .tp_err_valid(tp_err_valid),
      .tp_err_kind(tp_err_kind),
      .tp_err_addr(tp_err_addr),
      .tp_err_info(tp_err_info),
      .tp_err_more(tp_err_more),
      .tp_occ_inc(tp_occ_inc),
      .tp_occ_dec(tp_occ_dec),
      .bw_hold(bw_hold),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .tp_ms_cancel_idx(tp_ms_cancel_idx),
      .tp_ms_cancel_addr(tp_ms_cancel_addr),
      .tp_pf_drop(tp_pf_drop),
      .tp_pf_drop_reason(tp_pf_drop_reason),
      .tp_pf_late(tp_pf_late)
  );

  // Read-only windows
  isl_win_ctl #(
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
  ) u_win_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .tp_act_win_base(tp_act_win_base),
      .tp_act_win_limit(tp_act_win_limit),
      .tp_act_win_en(tp_act_win_en),
      .ms_free(ms_free),
      .sn_free(sn_free),
      .tp_gt_free(tp_gt_free),
      .mt_open_go(mt_open_go),
      .mt_sweep_done(mt_sweep_done),
      .wc_win_state(wc_win_state),
      .wc_win_recalled(wc_win_recalled),
      .wc_open_ready(wc_open_ready),
      .wc_sweep_req(wc_sweep_req),
      .wc_rs_valid(wc_rs_valid),
      .sn_rs_ready(sn_rs_ready),
      .wc_rs_op(wc_rs_op),
      .wc_rs_win(wc_rs_win),
      .wc_rs_base(wc_rs_base),
      .wc_rs_limit(wc_rs_limit),
      .sn_rs_done(sn_rs_done),
      .sn_rs_win(sn_rs_win),
      .wc_win_wake(wc_win_wake)
  );

  // MSHRs and fills
  isl_mshr #(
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
      .P_PA(P_PA),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .ms_free(ms_free),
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
      .ms_mergeable(ms_mergeable),
      .ms_class(ms_class),
      .ms_pf(ms_pf),
      .ms_pf_tgt(ms_pf_tgt),
      .ms_arrived(ms_arrived),
      .ms_cancel(ms_cancel),
      .ms_pf_open(ms_pf_open),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .tp_ms_cancel_idx(tp_ms_cancel_idx),
      .tp_ms_cancel_addr(tp_ms_cancel_addr),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .ms_lk_hit_p2(ms_lk_hit_p2),
      .ms_lk_idx_p2(ms_lk_idx_p2),
      .ms_lk_ib_hit_p2(ms_lk_ib_hit_p2),
      .ms_lk_wmask_p2(ms_lk_wmask_p2),
      .ms_lk_ib_pf_p2(ms_lk_ib_pf_p2),
      .ms_ar_valid(ms_ar_valid),
      .wb_ar_ready(wb_ar_ready),
      .ms_ar_idx(ms_ar_idx),
      .ms_ar_addr(ms_ar_addr),
      .ms_ar_beat(ms_ar_beat),
      .ms_ar_part(ms_ar_part),
      .ms_ar_none(ms_ar_none),
      .ms_ar_debit(ms_ar_debit),
      .ms_ar_pf(ms_ar_pf),
      .wb_rin_valid(wb_rin_valid),
      .wb_rin_id(wb_rin_id),
      .wb_fb_id(wb_fb_id),
      .wb_fb_valid(wb_fb_valid),
      .ms_fb_ready(ms_fb_ready),
      .wb_fb_data(wb_fb_data),
      .wb_fb_resp(wb_fb_resp),
      .wb_fb_last(wb_fb_last),
      .wb_fb_poison(wb_fb_poison),
      .ms_rc_tgt(ms_rc_tgt),
      .xb_rc_acc(xb_rc_acc),
      .ms_rc_op(ms_rc_op),
      .ms_rc_txid(ms_rc_txid),
      .ms_rc_grant(ms_rc_grant),
      .ms_rc_beat(ms_rc_beat),
      .ms_rc_last(ms_rc_last),
      .ms_rc_poison(ms_rc_poison),
      .ms_rc_home(ms_rc_home),
      .ms_rc_data(ms_rc_data),
      .ms_rf_tgt(ms_fill_tgt),
      .xb_rf_acc(sl_fill_acc),
      .ms_rf_op(ms_fill_op),
      .ms_rf_txid(ms_fill_txid),
      .ms_rf_grant(ms_fill_grant),
      .ms_rf_beat(ms_fill_beat),
      .ms_rf_last(ms_fill_last),
      .ms_rf_poison(ms_fill_poison),
      .ms_rf_home(ms_fill_home),
      .ms_rf_data(ms_fill_data),
      .ms_in_valid(ms_in_valid),
      .fe_in_ready(fe_in_ready),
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
      .ms_rel_valid(ms_rel_valid),
      .ms_rel_addr(ms_rel_addr),
      .ms_err_valid(ms_err_valid),
      .ms_err_kind(ms_err_kind),
      .ms_err_addr(ms_err_addr),
      .ms_err_info(ms_err_info)
  );

  // Snoop engine
  isl_snoop #(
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
  ) u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .sn_free(sn_free),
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
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .sn_lk_hit_p2(sn_lk_hit_p2),
      .sn_lk_wmask_p2(sn_lk_wmask_p2),
      .sn_rel_valid(sn_rel_valid),
      .sn_rel_addr(sn_rel_addr),
      .sn_snp_tgt(sn_eng_tgt),
      .xb_snp_acc(of_sn_acc),
      .sn_snp_op(sn_eng_op),
      .sn_snp_addr(sn_eng_addr),
      .sn_snp_limit(sn_eng_limit),
      .sn_snp_home(sn_eng_home),
      .sn_snp_wait(sn_eng_wait),
      .of_snp_sel(of_snp_sel),
      .xb_sr_valid(sl_sr_snoop_valid),
      .xb_sr_op(sl_srsp_op),
      .xb_sr_home(sl_srsp_home),
      .xb_wd_home(sl_wdat_home),
      .xb_wd_last(sl_wdat_last),
      .xb_wd_valid(sl_wd_other_valid),
      .xb_wd_core(sl_wdat_core),
      .xb_wd_beat(sl_wdat_beat),
      .xb_wd_poison(sl_wdat_poison),
      .xb_wd_data(sl_wdat_data),
      .wc_rs_valid(wc_rs_valid),
      .sn_rs_ready(sn_rs_ready),
      .wc_rs_op(wc_rs_op),
      .wc_rs_win(wc_rs_win),
      .wc_rs_base(wc_rs_base),
      .wc_rs_limit(wc_rs_limit),
      .sn_rs_done(sn_rs_done),
      .sn_rs_win(sn_rs_win),
      .sn_cp_valid(sn_cp_valid),
      .fe_cp_ready(fe_cp_ready),
      .sn_cp_addr(sn_cp_addr),
      .sn_cp_op(sn_cp_op),
      .sn_cp_tgt(sn_cp_tgt),
      .sn_cp_hasdata(sn_cp_hasdata),
      .sn_cp_data(sn_cp_data),
      .sn_cp_poison(sn_cp_poison),
      .sn_wb_valid(sn_wb_valid),
      .sn_wb_idx(sn_wb_idx),
      .sn_wb_hasdata(sn_wb_hasdata),
      .sn_wb_data(sn_wb_data),
      .sn_wb_poison(sn_wb_poison),
      .sn_sa_valid(sn_sa_valid),
      .sn_sa_ready(sn_sa_ready),
      .sn_sa_tag(sn_sa_tag),
      .sn_sa_addr(sn_sa_addr),
      .sn_err_valid(sn_err_valid),
      .sn_err_kind(sn_err_kind),
      .sn_err_addr(sn_err_addr),
      .sn_err_info(sn_err_info),
      .sn_err_more(sn_err_more)
  );

  // L2 stash offers
  isl_offer #(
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
      .P_PA(P_PA),
      .P_OFFERS(P_OFFERS)
  ) u_offer (
      .clk(clk),
      .rst_n(rst_n),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag(tp_sa_tag),
      .tp_sa_err(tp_sa_err),
      .tp_sa_addr(tp_sa_addr),
      .sn_snp_wait(sn_eng_wait),
      .of_sel(of_snp_sel),
      .sn_snp_tgt(sn_eng_tgt),
      .of_sn_acc(of_sn_acc),
      .sn_snp_op(sn_eng_op),
      .sn_snp_addr(sn_eng_addr),
      .sn_snp_limit(sn_eng_limit),
      .sn_snp_home(sn_eng_home),
      .of_snp_tgt(sn_snp_tgt),
      .xb_snp_acc(xb_snp_acc),
      .of_snp_op(sn_snp_op),
      .of_snp_addr(sn_snp_addr),
      .of_snp_limit(sn_snp_limit),
      .of_snp_home(sn_snp_home),
      .xb_sr_valid(sl_sr_offer_valid),
      .xb_sr_op(sl_srsp_op),
      .xb_sr_home(sl_srsp_home),
      .xb_sr_txid(sl_srsp_txid),
      .of_pl_valid(of_pl_valid),
      .fe_rq_ready(fe_rq_ready),
      .of_pl_core(of_pl_core),
      .of_pl_addr(of_pl_addr),
      .of_pl_txid(of_pl_txid),
      .of_pl_part(of_pl_part),
      .of_err_valid(of_err_valid),
      .of_err_kind(of_err_kind),
      .of_err_addr(of_err_addr),
      .of_err_info(of_err_info),
      .of_err_more(of_err_more),
      .of_cnt_offer(of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip(of_cnt_skip)
  );

  // Writeback and memory master
  isl_wb #(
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
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .wb_free(wb_free),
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
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .wb_lk_block_p2(wb_lk_block_p2),
      .wb_lk_fwd_p2(wb_lk_fwd_p2),
      .wb_lk_wmask_p2(wb_lk_wmask_p2),
      .wb_rel_valid(wb_rel_valid),
      .wb_rel_addr(wb_rel_addr),
      .wat_rel_valid(wat_rel_valid),
      .wat_rel_addr(wat_rel_addr),
      .dc_wb_valid(dc_wb_valid),
      .dc_wb_idx(dc_wb_idx),
      .dc_wb_data(dc_wb_data),
      .dc_wb_poison(dc_wb_poison),
      .dc_lk_block_p2(dc_lk_block_p2),
      .dc_lk_wmask_p2(dc_lk_wmask_p2),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .sn_wb_valid(sn_wb_valid),
      .sn_wb_idx(sn_wb_idx),
      .sn_wb_hasdata(sn_wb_hasdata),
      .sn_wb_data(sn_wb_data),
      .sn_wb_poison(sn_wb_poison),
      .xb_wd_valid(sl_wd_wbuf_valid),
      .xb_wd_core(sl_wdat_core),
      .xb_wd_home(sl_wdat_home),
      .xb_wd_beat(sl_wdat_beat),
      .xb_wd_last(sl_wdat_last),
      .xb_wd_poison(sl_wdat_poison),
      .xb_wd_data(sl_wdat_data),
      .wb_wd_valid(wb_wd_valid),
      .fe_wd_ready(fe_wd_ready),
      .wb_wd_addr(wb_wd_addr),
      .wb_wd_core(wb_wd_core),
      .wb_wd_data(wb_wd_data),
      .wb_wd_poison(wb_wd_poison),
      .ms_ar_valid(ms_ar_valid),
      .wb_ar_ready(wb_ar_ready),
      .ms_ar_idx(ms_ar_idx),
      .ms_ar_addr(ms_ar_addr),
      .ms_ar_beat(ms_ar_beat),
      .ms_ar_part(ms_ar_part),
      .ms_ar_none(ms_ar_none),
      .ms_ar_debit(ms_ar_debit),
      .ms_ar_pf(ms_ar_pf),
      .wb_fb_valid(wb_fb_valid),
      .ms_fb_ready(ms_fb_ready),
      .wb_fb_id(wb_fb_id),
      .wb_fb_data(wb_fb_data),
      .wb_fb_resp(wb_fb_resp),
      .wb_fb_last(wb_fb_last),
      .wb_fb_poison(wb_fb_poison),
      .wb_rin_valid(wb_rin_valid),
      .wb_rin_id(wb_rin_id),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .m_ruser(m_ruser),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_wuser(m_wuser),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .wb_pf_read(sl_pf_read),
      .mm_ar_charge(mm_ar_charge),
      .mm_ar_part(mm_ar_part),
      .mm_ar_none(mm_ar_none),
      .mm_ar_debit(mm_ar_debit),
      .mm_aw_charge(mm_aw_charge),
      .mm_aw_part(mm_aw_part),
      .mm_aw_none(mm_aw_none),
      .mm_aw_debit(mm_aw_debit),
      .wb_err_valid(wb_err_valid),
      .wb_err_kind(wb_err_kind),
      .wb_err_addr(wb_err_addr),
      .wb_err_info(wb_err_info)
  );

  // Bandwidth regulator
  isl_bw_reg #(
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
      .P_PA(P_PA),
      .P_PF_QUEUE(P_PF_QUEUE),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) u_bw_reg (
      .clk(clk),
      .rst_n(rst_n),
      .cf_gen(cf_gen),
      .cf_bw_en(cf_bw_en),
      .cf_bw_rate(cf_bw_rate),
      .cf_bw_burst(cf_bw_burst),
      .mm_ar_charge(mm_ar_charge),
      .mm_ar_part(mm_ar_part),
      .mm_ar_none(mm_ar_none),
      .mm_ar_debit(mm_ar_debit),
      .mm_aw_charge(mm_aw_charge),
      .mm_aw_part(mm_aw_part),
      .mm_aw_none(mm_aw_none),
      .mm_aw_debit(mm_aw_debit),
      .bw_hold(bw_hold),
      .bw_mon_part(bw_mon_part),
      .bw_mon_none(bw_mon_none)
  );

  // Data array
  isl_data_ctl #(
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
  ) u_data_ctl (
      .clk(clk),
      .rst_n(rst_n),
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
      .dc_rs_valid(dc_rs_valid),
      .dc_rs_core(dc_rs_core),
      .dc_rs_txid(dc_rs_txid),
      .dc_rs_grant(dc_rs_grant),
      .dc_rs_home(dc_rs_home),
      .dc_rs_beat(dc_rs_beat),
      .dc_rs_data(dc_rs_data),
      .dc_rs_poison(dc_rs_poison),
      .dc_wb_valid(dc_wb_valid),
      .dc_wb_idx(dc_wb_idx),
      .dc_wb_data(dc_wb_data),
      .dc_wb_poison(dc_wb_poison),
      .dc_sc_valid(dc_sc_valid),
      .fe_sc_ready(fe_sc_ready),
      .dc_sc_addr(dc_sc_addr),
      .dc_sc_data(dc_sc_data),
      .dc_sc_poison(dc_sc_poison),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .dc_lk_block_p2(dc_lk_block_p2),
      .dc_lk_wmask_p2(dc_lk_wmask_p2),
      .dc_rel_valid(dc_rel_valid),
      .dc_rel_addr(dc_rel_addr),
      .dc_err_valid(dc_err_valid),
      .dc_err_kind(dc_err_kind),
      .dc_err_addr(dc_err_addr),
      .dc_err_info(dc_err_info)
  );

  // Response buffer
  isl_rsp #(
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
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .fe_rs_resv(fe_rs_resv),
      .tp_rs_unresv(tp_rs_unresv),
      .rs_room(rs_room),
      .tp_rs_valid(tp_rs_valid),
      .tp_rs_core(tp_rs_core),
      .tp_rs_op(tp_rs_op),
      .tp_rs_txid(tp_rs_txid),
      .tp_rs_grant(tp_rs_grant),
      .tp_rs_home(tp_rs_home),
      .dc_rs_valid(dc_rs_valid),
      .dc_rs_core(dc_rs_core),
      .dc_rs_txid(dc_rs_txid),
      .dc_rs_grant(dc_rs_grant),
      .dc_rs_home(dc_rs_home),
      .dc_rs_beat(dc_rs_beat),
      .dc_rs_data(dc_rs_data),
      .dc_rs_poison(dc_rs_poison),
      .rs_ro_tgt(rs_ro_tgt),
      .xb_ro_acc(xb_ro_acc),
      .rs_ro_op(rs_ro_op),
      .rs_ro_txid(rs_ro_txid),
      .rs_ro_grant(rs_ro_grant),
      .rs_ro_beat(rs_ro_beat),
      .rs_ro_last(rs_ro_last),
      .rs_ro_poison(rs_ro_poison),
      .rs_ro_home(rs_ro_home),
      .rs_ro_data(rs_ro_data),
      .rs_alt_tgt(rs_alt_tgt),
      .xb_alt_acc(sl_alt_acc),
      .rs_alt_op(rs_alt_op),
      .rs_alt_txid(rs_alt_txid),
      .rs_alt_grant(rs_alt_grant),
      .rs_alt_beat(rs_alt_beat),
      .rs_alt_last(rs_alt_last),
      .rs_alt_poison(rs_alt_poison),
      .rs_alt_home(rs_alt_home),
      .rs_alt_data(rs_alt_data)
  );

  // Error events
  isl_slice_err #(
      .P_PA(P_PA)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .tp_err_valid(tp_err_valid),
      .tp_err_kind (tp_err_kind),
      .tp_err_addr (tp_err_addr),
      .tp_err_info (tp_err_info),
      .tp_err_more (tp_err_more),
      .ms_err_valid(ms_err_valid),
      .ms_err_kind (ms_err_kind),
      .ms_err_addr (ms_err_addr),
      .ms_err_info (ms_err_info),
      .sn_err_valid(sn_err_valid),
      .sn_err_kind (sn_err_kind),
      .sn_err_addr (sn_err_addr),
      .sn_err_info (sn_err_info),
      .sn_err_more (sn_err_more),
      .dc_err_valid(dc_err_valid),
      .dc_err_kind (dc_err_kind),
      .dc_err_addr (dc_err_addr),
      .dc_err_info (dc_err_info),
      .wb_err_valid(wb_err_valid),
      .wb_err_kind (wb_err_kind),
      .wb_err_addr (wb_err_addr),
      .wb_err_info (wb_err_info),
      .of_err_valid(of_err_valid),
      .of_err_kind (of_err_kind),
      .of_err_addr (of_err_addr),
      .of_err_info (of_err_info),
      .of_err_more (of_err_more),
      .sl_err_valid(sl_err_valid),
      .sl_err_kind (sl_err_kind),
      .sl_err_addr (sl_err_addr),
      .sl_err_info (sl_err_info),
      .sl_err_more (sl_err_more),
      .sl_err_drops(sl_err_drops)
  );

endmodule
