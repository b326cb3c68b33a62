// Isotherm last-level cache

module isl_llc (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_beat,
    req_txid,
    req_part,
    req_credit,
    rdat_valid,
    rdat_op,
    rdat_txid,
    rdat_grant,
    rdat_beat,
    rdat_last,
    rdat_poison,
    rdat_home,
    rdat_data,
    snp_valid,
    snp_op,
    snp_addr,
    snp_limit,
    snp_home,
    snp_credit,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    wdat_valid,
    wdat_home,
    wdat_beat,
    wdat_last,
    wdat_poison,
    wdat_data,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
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
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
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
  parameter P_PF_STREAMS = 2;
  parameter P_PF_QUEUE = 4;
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  // Clock and reset
  input wire clk;
  input wire rst_n;

  // Core request channels
  input wire [P_CORES-1:0] req_valid;
  input wire [P_CORES*REQ_OP_W-1:0] req_op;
  input wire [P_CORES*LINE_W-1:0] req_addr;
  input wire [P_CORES-1:0] req_beat;
  input wire [P_CORES*TXID_W-1:0] req_txid;
  input wire [P_CORES*PART_W-1:0] req_part;
  output wire [P_CORES-1:0] req_credit;

  // Core read data channels
  output wire [P_CORES-1:0] rdat_valid;
  output wire [P_CORES*RSP_OP_W-1:0] rdat_op;
  output wire [P_CORES*TXID_W-1:0] rdat_txid;
  output wire [P_CORES*GNT_W-1:0] rdat_grant;
  output wire [P_CORES-1:0] rdat_beat;
  output wire [P_CORES-1:0] rdat_last;
  output wire [P_CORES-1:0] rdat_poison;
  output wire [P_CORES*HOME_W-1:0] rdat_home;
  output wire [P_CORES*BEAT_BITS-1:0] rdat_data;

  // Core snoop channels
  output wire [P_CORES-1:0] snp_valid;
  output wire [P_CORES*SNP_OP_W-1:0] snp_op;
  output wire [P_CORES*LINE_W-1:0] snp_addr;
  output wire [P_CORES*LINE_W-1:0] snp_limit;
  output wire [P_CORES*HOME_W-1:0] snp_home;
  input wire [P_CORES-1:0] snp_credit;

  // Core snoop response channels
  input wire [P_CORES-1:0] srsp_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] srsp_op;
  input wire [P_CORES*HOME_W-1:0] srsp_home;
  input wire [P_CORES*TXID_W-1:0] srsp_txid;

  // Core write data channels
  input wire [P_CORES-1:0] wdat_valid;
  input wire [P_CORES*HOME_W-1:0] wdat_home;
  input wire [P_CORES-1:0] wdat_beat;
  input wire [P_CORES-1:0] wdat_last;
  input wire [P_CORES-1:0] wdat_poison;
  input wire [P_CORES*BEAT_BITS-1:0] wdat_data;

  // Stash port
  input wire s_awvalid;
  output wire s_awready;
  input wire [STASH_ID_W-1:0] s_awid;
  input wire [P_PA-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  input wire [1:0] s_awburst;
  input wire [STASH_USER_W-1:0] s_awuser;
  input wire s_wvalid;
  output wire s_wready;
  input wire [STASH_DATA_W-1:0] s_wdata;
  input wire [STASH_STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  output wire s_bvalid;
  input wire s_bready;
  output wire [STASH_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;

  // Memory masters
  output wire [P_SLICES-1:0] m_arvalid;
  input wire [P_SLICES-1:0] m_arready;
  output wire [P_SLICES*MEM_ID_W-1:0] m_arid;
  output wire [P_SLICES*P_PA-1:0] m_araddr;
  output wire [P_SLICES*8-1:0] m_arlen;
  output wire [P_SLICES*3-1:0] m_arsize;
  output wire [P_SLICES*2-1:0] m_arburst;
  input wire [P_SLICES-1:0] m_rvalid;
  output wire [P_SLICES-1:0] m_rready;
  input wire [P_SLICES*MEM_ID_W-1:0] m_rid;
  input wire [P_SLICES*MEM_DATA_W-1:0] m_rdata;
  input wire [P_SLICES*2-1:0] m_rresp;
  input wire [P_SLICES-1:0] m_rlast;
  input wire [P_SLICES-1:0] m_ruser;
  output wire [P_SLICES-1:0] m_awvalid;
  input wire [P_SLICES-1:0] m_awready;
  output wire [P_SLICES*MEM_ID_W-1:0] m_awid;
  output wire [P_SLICES*P_PA-1:0] m_awaddr;
  output wire [P_SLICES*8-1:0] m_awlen;
  output wire [P_SLICES*3-1:0] m_awsize;
  output wire [P_SLICES*2-1:0] m_awburst;
  output wire [P_SLICES-1:0] m_wvalid;
  input wire [P_SLICES-1:0] m_wready;
  output wire [P_SLICES*MEM_DATA_W-1:0] m_wdata;
  output wire [P_SLICES*32-1:0] m_wstrb;
  output wire [P_SLICES-1:0] m_wlast;
  output wire [P_SLICES-1:0] m_wuser;
  input wire [P_SLICES-1:0] m_bvalid;
  output wire [P_SLICES-1:0] m_bready;
  input wire [P_SLICES*MEM_ID_W-1:0] m_bid;
  input wire [P_SLICES*2-1:0] m_bresp;

  // Configuration port
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [REG_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Synchronize reset release
  wire rst_n_sync;

  isl_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Crossbar and slice channels
  wire [P_SLICES-1:0] xb_rq_valid;
  wire [P_SLICES-1:0] xb_rq_ready;
  wire [P_SLICES*CORE_W-1:0] xb_rq_core;
  wire [P_SLICES*REQ_OP_W-1:0] xb_rq_op;
  wire [P_SLICES*LINE_W-1:0] xb_rq_addr;
  wire [P_SLICES-1:0] xb_rq_beat;
  wire [P_SLICES*TXID_W-1:0] xb_rq_txid;
  wire [P_SLICES*PART_W-1:0] xb_rq_part;
  wire [P_SLICES*P_CORES-1:0] xb_sr_valid;
  wire [P_SLICES*P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  wire [P_SLICES*P_CORES*TXID_W-1:0] xb_sr_txid;
  wire [P_SLICES-1:0] xb_wd_valid;
  wire [P_SLICES*CORE_W-1:0] xb_wd_core;
  wire [P_SLICES*HOME_LOCAL_W-1:0] xb_wd_home;
  wire [P_SLICES-1:0] xb_wd_beat;
  wire [P_SLICES-1:0] xb_wd_last;
  wire [P_SLICES-1:0] xb_wd_poison;
  wire [P_SLICES*BEAT_BITS-1:0] xb_wd_data;
  wire [P_SLICES*P_CORES-1:0] sn_snp_tgt;
  wire [P_SLICES*P_CORES-1:0] xb_snp_acc;
  wire [P_SLICES*SNP_OP_W-1:0] sn_snp_op;
  wire [P_SLICES*LINE_W-1:0] sn_snp_addr;
  wire [P_SLICES*LINE_W-1:0] sn_snp_limit;
  wire [P_SLICES*HOME_LOCAL_W-1:0] sn_snp_home;
  wire [P_SLICES*P_CORES-1:0] ms_rc_tgt;
  wire [P_SLICES*P_CORES-1:0] xb_rc_acc;
  wire [P_SLICES*RSP_OP_W-1:0] ms_rc_op;
  wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rc_txid;
  wire [P_SLICES*GNT_W-1:0] ms_rc_grant;
  wire [P_SLICES-1:0] ms_rc_beat;
  wire [P_SLICES-1:0] ms_rc_last;
  wire [P_SLICES-1:0] ms_rc_poison;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  wire [P_SLICES*BEAT_BITS-1:0] ms_rc_data;
  wire [P_SLICES*P_CORES-1:0] ms_rf_tgt;
  wire [P_SLICES*P_CORES-1:0] xb_rf_acc;
  wire [P_SLICES*RSP_OP_W-1:0] ms_rf_op;
  wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rf_txid;
  wire [P_SLICES*GNT_W-1:0] ms_rf_grant;
  wire [P_SLICES-1:0] ms_rf_beat;
  wire [P_SLICES-1:0] ms_rf_last;
  wire [P_SLICES-1:0] ms_rf_poison;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  wire [P_SLICES*BEAT_BITS-1:0] ms_rf_data;
  wire [P_SLICES*P_CORES-1:0] rs_ro_tgt;
  wire [P_SLICES*P_CORES-1:0] xb_ro_acc;
  wire [P_SLICES*RSP_OP_W-1:0] rs_ro_op;
  wire [P_SLICES*P_CORES*TXID_W-1:0] rs_ro_txid;
  wire [P_SLICES*GNT_W-1:0] rs_ro_grant;
  wire [P_SLICES-1:0] rs_ro_beat;
  wire [P_SLICES-1:0] rs_ro_last;
  wire [P_SLICES-1:0] rs_ro_poison;
  wire [P_SLICES*HOME_LOCAL_W-1:0] rs_ro_home;
  wire [P_SLICES*BEAT_BITS-1:0] rs_ro_data;

  // Stash line writes and acknowledgments
  wire [P_SLICES-1:0] st_sw_valid;
  wire [P_SLICES-1:0] st_sw_ready;
  wire [P_SLICES*LINE_W-1:0] st_sw_addr;
  wire [P_SLICES*LINE_BITS-1:0] st_sw_data;
  wire [P_SLICES*LINE_BYTES-1:0] st_sw_mask;
  wire [P_SLICES-1:0] st_sw_pin;
  wire [P_SLICES*PART_W-1:0] st_sw_part;
  wire [P_SLICES*STASH_TAG_W-1:0] st_sw_tag;
  wire [P_SLICES-1:0] tp_sa_valid;
  wire [P_SLICES*STASH_TAG_W-1:0] tp_sa_tag;
  wire [P_SLICES-1:0] tp_sa_err;

  // Slice status to the configuration block
  wire [P_SLICES*GEN_W-1:0] tp_gen;
  wire [P_SLICES*WINDOWS*WIN_ST_W-1:0] wc_win_state;
  wire [P_SLICES-1:0] sl_err_valid;
  wire [P_SLICES*3-1:0] sl_err_kind;
  wire [P_SLICES*LINE_W-1:0] sl_err_addr;
  wire [P_SLICES*16-1:0] sl_err_info;
  wire [P_SLICES*ERR_MORE_W-1:0] sl_err_more;
  wire [P_SLICES*ERR_MORE_W-1:0] sl_err_drops;
  wire [P_SLICES*PARTS-1:0] tp_occ_inc;
  wire [P_SLICES*PARTS-1:0] tp_occ_dec;
  wire [P_SLICES-1:0] of_cnt_offer;
  wire [P_SLICES-1:0] of_cnt_accept;
  wire [P_SLICES-1:0] of_cnt_skip;

  // Bandwidth holds to the crossbar, and charged beats to the monitors
  wire [P_SLICES*PARTS-1:0] bw_hold;

  // Prefetch training, queues and events
  wire [P_CORES-1:0] xb_tr_valid;
  wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  wire [P_CORES*PART_W-1:0] xb_tr_part;
  wire [P_SLICES-1:0] pf_pq_valid;
  wire [LINE_W-1:0] pf_pq_addr;
  wire [PART_W-1:0] pf_pq_part;
  wire pf_cnt_issue;
  wire [P_SLICES-1:0] fe_pq_ready;
  wire [P_SLICES*PF_DROP_W-1:0] sl_pf_drop;
  wire [P_SLICES-1:0] sl_pf_read;
  wire [P_SLICES-1:0] sl_pf_late;
  wire [P_SLICES*PARTS*BW_MON_W-1:0] bw_mon_part;
  wire [P_SLICES*BW_MON_W-1:0] bw_mon_none;

  // Crossbar protocol errors
  wire xb_err_valid;
  wire [2:0] xb_err_kind;
  wire [SLICE_W-1:0] xb_err_slice;
  wire [15:0] xb_err_info;
  wire xb_err_many;

  // Maintenance operation from the configuration block
  wire cf_mnt_start;
  wire [MNT_OP_W-1:0] cf_mnt_op;
  wire cf_mnt_range;
  wire [SLICE_W-1:0] cf_mnt_slice;
  wire [SET_W-1:0] cf_mnt_set;
  wire [WAY_W-1:0] cf_mnt_way;
  wire [PAGE_W-1:0] cf_mnt_base;
  wire [PAGE_W-1:0] cf_mnt_limit;
  wire mt_busy;
  wire mt_done;
  wire mt_err;

  // Maintenance queues, results and window sequencing per slice
  wire [P_SLICES-1:0] mt_slice_busy;
  wire [P_SLICES-1:0] mt_op_valid;
  wire [P_SLICES-1:0] fe_mt_ready;
  wire [P_SLICES*MNT_OP_W-1:0] mt_op;
  wire [P_SLICES*SET_W-1:0] mt_set;
  wire [P_SLICES*WAY_W-1:0] mt_way;
  wire [P_SLICES-1:0] mt_by_range;
  wire [P_SLICES*PAGE_W-1:0] mt_base;
  wire [P_SLICES*PAGE_W-1:0] mt_limit;
  wire [P_SLICES-1:0] tp_mt_done;
  wire [P_SLICES*SET_W-1:0] tp_mt_set;
  wire [P_SLICES-1:0] tp_mt_scan;
  wire [P_SLICES*P_WAYS-1:0] tp_mt_ways;
  wire [P_SLICES-1:0] tp_mt_retry;
  wire [P_SLICES-1:0] tp_mt_err;
  wire [P_SLICES*WINDOWS-1:0] wc_open_ready;
  wire [WINDOWS-1:0] mt_open_go;
  wire [P_SLICES*WINDOWS-1:0] wc_sweep_req;
  wire [P_SLICES*WINDOWS-1:0] mt_sweep_done;

  // Committed configuration
  wire [GEN_W-1:0] cf_gen;
  wire [PARTS*P_WAYS-1:0] cf_masks;
  wire [P_WAYS-1:0] cf_pinned;
  wire [WINDOWS*PAGE_W-1:0] cf_win_base;
  wire [WINDOWS*PAGE_W-1:0] cf_win_limit;
  wire [WINDOWS-1:0] cf_win_en;
  wire [PARTS-1:0] cf_bw_en;
  wire [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  wire [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  wire [PF_REGIONS-1:0] cf_pf_en;
  wire [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  wire [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  wire [PF_DIST_W-1:0] cf_pf_dist;

  // Connect the crossbar
  isl_xbar #(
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
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n_sync),
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_beat(req_beat),
      .req_txid(req_txid),
      .req_part(req_part),
      .req_credit(req_credit),
      .rdat_valid(rdat_valid),
      .rdat_op(rdat_op),
      .rdat_txid(rdat_txid),
      .rdat_grant(rdat_grant),
      .rdat_beat(rdat_beat),
      .rdat_last(rdat_last),
      .rdat_poison(rdat_poison),
      .rdat_home(rdat_home),
      .rdat_data(rdat_data),
      .snp_valid(snp_valid),
      .snp_op(snp_op),
      .snp_addr(snp_addr),
      .snp_limit(snp_limit),
      .snp_home(snp_home),
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .srsp_txid(srsp_txid),
      .wdat_valid(wdat_valid),
      .wdat_home(wdat_home),
      .wdat_beat(wdat_beat),
      .wdat_last(wdat_last),
      .wdat_poison(wdat_poison),
      .wdat_data(wdat_data),
      .xb_rq_valid(xb_rq_valid),
      .xb_rq_ready(xb_rq_ready),
      .xb_rq_core(xb_rq_core),
      .xb_rq_op(xb_rq_op),
      .xb_rq_addr(xb_rq_addr),
      .xb_rq_beat(xb_rq_beat),
      .xb_rq_txid(xb_rq_txid),
      .xb_rq_part(xb_rq_part),
      .bw_hold(bw_hold),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .xb_sr_txid(xb_sr_txid),
      .xb_wd_valid(xb_wd_valid),
      .xb_wd_core(xb_wd_core),
      .xb_wd_home(xb_wd_home),
      .xb_wd_beat(xb_wd_beat),
      .xb_wd_last(xb_wd_last),
      .xb_wd_poison(xb_wd_poison),
      .xb_wd_data(xb_wd_data),
      .sn_snp_tgt(sn_snp_tgt),
      .xb_snp_acc(xb_snp_acc),
      .sn_snp_op(sn_snp_op),
      .sn_snp_addr(sn_snp_addr),
      .sn_snp_limit(sn_snp_limit),
      .sn_snp_home(sn_snp_home),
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
      .ms_rf_tgt(ms_rf_tgt),
      .xb_rf_acc(xb_rf_acc),
      .ms_rf_op(ms_rf_op),
      .ms_rf_txid(ms_rf_txid),
      .ms_rf_grant(ms_rf_grant),
      .ms_rf_beat(ms_rf_beat),
      .ms_rf_last(ms_rf_last),
      .ms_rf_poison(ms_rf_poison),
      .ms_rf_home(ms_rf_home),
      .ms_rf_data(ms_rf_data),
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
      .xb_err_valid(xb_err_valid),
      .xb_err_kind(xb_err_kind),
      .xb_err_slice(xb_err_slice),
      .xb_err_info(xb_err_info),
      .xb_err_many(xb_err_many),
      .xb_tr_valid(xb_tr_valid),
      .xb_tr_op(xb_tr_op),
      .xb_tr_addr(xb_tr_addr),
      .xb_tr_part(xb_tr_part)
  );

  // Connect the stash port
  isl_stash #(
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
  ) u_stash (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .st_sw_valid(st_sw_valid),
      .st_sw_ready(st_sw_ready),
      .st_sw_addr(st_sw_addr),
      .st_sw_data(st_sw_data),
      .st_sw_mask(st_sw_mask),
      .st_sw_pin(st_sw_pin),
      .st_sw_part(st_sw_part),
      .st_sw_tag(st_sw_tag),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag(tp_sa_tag),
      .tp_sa_err(tp_sa_err)
  );

  // Connect the configuration block
  isl_cfg #(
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
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cf_gen(cf_gen),
      .cf_masks(cf_masks),
      .cf_pinned(cf_pinned),
      .cf_win_base(cf_win_base),
      .cf_win_limit(cf_win_limit),
      .cf_win_en(cf_win_en),
      .cf_bw_en(cf_bw_en),
      .cf_bw_rate(cf_bw_rate),
      .cf_bw_burst(cf_bw_burst),
      .cf_pf_en(cf_pf_en),
      .cf_pf_base(cf_pf_base),
      .cf_pf_limit(cf_pf_limit),
      .cf_pf_dist(cf_pf_dist),
      .tp_gen(tp_gen),
      .wc_win_state(wc_win_state),
      .sl_err_valid(sl_err_valid),
      .sl_err_kind(sl_err_kind),
      .sl_err_addr(sl_err_addr),
      .sl_err_info(sl_err_info),
      .sl_err_more(sl_err_more),
      .sl_err_drops(sl_err_drops),
      .tp_occ_inc(tp_occ_inc),
      .tp_occ_dec(tp_occ_dec),
      .of_cnt_offer(of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip(of_cnt_skip),
      .bw_hold(bw_hold),
      .bw_mon_part(bw_mon_part),
      .bw_mon_none(bw_mon_none),
      .pf_cnt_issue(pf_cnt_issue),
      .sl_pf_drop(sl_pf_drop),
      .sl_pf_read(sl_pf_read),
      .sl_pf_late(sl_pf_late),
      .xb_err_valid(xb_err_valid),
      .xb_err_kind(xb_err_kind),
      .xb_err_slice(xb_err_slice),
      .xb_err_info(xb_err_info),
      .xb_err_many(xb_err_many),
      .cf_mnt_start(cf_mnt_start),
      .cf_mnt_op(cf_mnt_op),
      .cf_mnt_range(cf_mnt_range),
      .cf_mnt_slice(cf_mnt_slice),
      .cf_mnt_set(cf_mnt_set),
      .cf_mnt_way(cf_mnt_way),
      .cf_mnt_base(cf_mnt_base),
      .cf_mnt_limit(cf_mnt_limit),
      .mt_busy(mt_busy),
      .mt_done(mt_done),
      .mt_err(mt_err)
  );

  // Connect the stream prefetcher
  isl_pf #(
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
      .P_PF_STREAMS(P_PF_STREAMS)
  ) u_pf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xb_tr_valid(xb_tr_valid),
      .xb_tr_op(xb_tr_op),
      .xb_tr_addr(xb_tr_addr),
      .xb_tr_part(xb_tr_part),
      .cf_gen(cf_gen),
      .cf_pf_en(cf_pf_en),
      .cf_pf_base(cf_pf_base),
      .cf_pf_limit(cf_pf_limit),
      .cf_pf_dist(cf_pf_dist),
      .bw_hold(bw_hold),
      .fe_pq_ready(fe_pq_ready),
      .pf_pq_valid(pf_pq_valid),
      .pf_pq_addr(pf_pq_addr),
      .pf_pq_part(pf_pq_part),
      .pf_cnt_issue(pf_cnt_issue)
  );

  // Connect the maintenance engine
  isl_maint #(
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
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n_sync),
      .cf_mnt_start(cf_mnt_start),
      .cf_mnt_op(cf_mnt_op),
      .cf_mnt_range(cf_mnt_range),
      .cf_mnt_slice(cf_mnt_slice),
      .cf_mnt_set(cf_mnt_set),
      .cf_mnt_way(cf_mnt_way),
      .cf_mnt_base(cf_mnt_base),
      .cf_mnt_limit(cf_mnt_limit),
      .cf_win_base(cf_win_base),
      .cf_win_limit(cf_win_limit),
      .mt_busy(mt_busy),
      .mt_done(mt_done),
      .mt_err(mt_err),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid(mt_op_valid),
      .fe_mt_ready(fe_mt_ready),
      .mt_op(mt_op),
      .mt_set(mt_set),
      .mt_way(mt_way),
      .mt_by_range(mt_by_range),
      .mt_base(mt_base),
      .mt_limit(mt_limit),
      .tp_mt_done(tp_mt_done),
      .tp_mt_set(tp_mt_set),
      .tp_mt_scan(tp_mt_scan),
      .tp_mt_ways(tp_mt_ways),
      .tp_mt_retry(tp_mt_retry),
      .tp_mt_err(tp_mt_err),
      .wc_open_ready(wc_open_ready),
      .mt_open_go(mt_open_go),
      .wc_sweep_req(wc_sweep_req),
      .mt_sweep_done(mt_sweep_done)
  );

  // Instantiate the slices
  genvar slice;

  generate
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
      isl_slice #(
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
          .P_OFFERS(P_OFFERS),
          .P_PF_QUEUE(P_PF_QUEUE),
          .P_PF_MSHRS(P_PF_MSHRS)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n_sync),
          .xb_rq_valid(xb_rq_valid[slice]),
          .xb_rq_ready(xb_rq_ready[slice]),
          .xb_rq_core(xb_rq_core[slice*CORE_W+:CORE_W]),
          .xb_rq_op(xb_rq_op[slice*REQ_OP_W+:REQ_OP_W]),
          .xb_rq_addr(xb_rq_addr[slice*LINE_W+:LINE_W]),
          .xb_rq_beat(xb_rq_beat[slice]),
          .xb_rq_txid(xb_rq_txid[slice*TXID_W+:TXID_W]),
          .xb_rq_part(xb_rq_part[slice*PART_W+:PART_W]),
          .xb_sr_valid(xb_sr_valid[slice*P_CORES+:P_CORES]),
          .xb_sr_op(xb_sr_op[slice*P_CORES*SRSP_OP_W+:P_CORES*SRSP_OP_W]),
          .xb_sr_home(xb_sr_home[slice*P_CORES*HOME_LOCAL_W+:P_CORES*HOME_LOCAL_W]),
          .xb_sr_txid(xb_sr_txid[slice*P_CORES*TXID_W+:P_CORES*TXID_W]),
          .xb_wd_valid(xb_wd_valid[slice]),
          .xb_wd_core(xb_wd_core[slice*CORE_W+:CORE_W]),
          .xb_wd_home(xb_wd_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]),
          .xb_wd_beat(xb_wd_beat[slice]),
          .xb_wd_last(xb_wd_last[slice]),
          .xb_wd_poison(xb_wd_poison[slice]),
          .xb_wd_data(xb_wd_data[slice*BEAT_BITS+:BEAT_BITS]),
          .sn_snp_tgt(sn_snp_tgt[slice*P_CORES+:P_CORES]),
          .xb_snp_acc(xb_snp_acc[slice*P_CORES+:P_CORES]),
          .sn_snp_op(sn_snp_op[slice*SNP_OP_W+:SNP_OP_W]),
          .sn_snp_addr(sn_snp_addr[slice*LINE_W+:LINE_W]),
          .sn_snp_limit(sn_snp_limit[slice*LINE_W+:LINE_W]),
          .sn_snp_home(sn_snp_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]),
          .ms_rc_tgt(ms_rc_tgt[slice*P_CORES+:P_CORES]),
          .xb_rc_acc(xb_rc_acc[slice*P_CORES+:P_CORES]),
          .ms_rc_op(ms_rc_op[slice*RSP_OP_W+:RSP_OP_W]),
          .ms_rc_txid(ms_rc_txid[slice*P_CORES*TXID_W+:P_CORES*TXID_W]),
          .ms_rc_grant(ms_rc_grant[slice*GNT_W+:GNT_W]),
          .ms_rc_beat(ms_rc_beat[slice]),
          .ms_rc_last(ms_rc_last[slice]),
          .ms_rc_poison(ms_rc_poison[slice]),
          .ms_rc_home(ms_rc_home[slice*P_CORES*HOME_LOCAL_W+:P_CORES*HOME_LOCAL_W]),
          .ms_rc_data(ms_rc_data[slice*BEAT_BITS+:BEAT_BITS]),
          .ms_rf_tgt(ms_rf_tgt[slice*P_CORES+:P_CORES]),
          .xb_rf_acc(xb_rf_acc[slice*P_CORES+:P_CORES]),
          .ms_rf_op(ms_rf_op[slice*RSP_OP_W+:RSP_OP_W]),
          .ms_rf_txid(ms_rf_txid[slice*P_CORES*TXID_W+:P_CORES*TXID_W]),
          .ms_rf_grant(ms_rf_grant[slice*GNT_W+:GNT_W]),
          .ms_rf_beat(ms_rf_beat[slice]),
          .ms_rf_last(ms_rf_last[slice]),
          .ms_rf_poison(ms_rf_poison[slice]),
          .ms_rf_home(ms_rf_home[slice*P_CORES*HOME_LOCAL_W+:P_CORES*HOME_LOCAL_W]),
          .ms_rf_data(ms_rf_data[slice*BEAT_BITS+:BEAT_BITS]),
          .rs_ro_tgt(rs_ro_tgt[slice*P_CORES+:P_CORES]),
          .xb_ro_acc(xb_ro_acc[slice*P_CORES+:P_CORES]),
          .rs_ro_op(rs_ro_op[slice*RSP_OP_W+:RSP_OP_W]),
          .rs_ro_txid(rs_ro_txid[slice*P_CORES*TXID_W+:P_CORES*TXID_W]),
          .rs_ro_grant(rs_ro_grant[slice*GNT_W+:GNT_W]),
          .rs_ro_beat(rs_ro_beat[slice]),
          .rs_ro_last(rs_ro_last[slice]),
          .rs_ro_poison(rs_ro_poison[slice]),
          .rs_ro_home(rs_ro_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]),
          .rs_ro_data(rs_ro_data[slice*BEAT_BITS+:BEAT_BITS]),
          .st_sw_valid(st_sw_valid[slice]),
          .st_sw_ready(st_sw_ready[slice]),
          .st_sw_addr(st_sw_addr[slice*LINE_W+:LINE_W]),
          .st_sw_data(st_sw_data[slice*LINE_BITS+:LINE_BITS]),
          .st_sw_mask(st_sw_mask[slice*LINE_BYTES+:LINE_BYTES]),
          .st_sw_pin(st_sw_pin[slice]),
          .st_sw_part(st_sw_part[slice*PART_W+:PART_W]),
          .st_sw_tag(st_sw_tag[slice*STASH_TAG_W+:STASH_TAG_W]),
          .tp_sa_valid(tp_sa_valid[slice]),
          .tp_sa_tag(tp_sa_tag[slice*STASH_TAG_W+:STASH_TAG_W]),
          .tp_sa_err(tp_sa_err[slice]),
          .cf_gen(cf_gen),
          .cf_masks(cf_masks),
          .cf_pinned(cf_pinned),
          .cf_win_base(cf_win_base),
          .cf_win_limit(cf_win_limit),
          .cf_win_en(cf_win_en),
          .cf_bw_en(cf_bw_en),
          .cf_bw_rate(cf_bw_rate),
          .cf_bw_burst(cf_bw_burst),
          .tp_gen(tp_gen[slice*GEN_W+:GEN_W]),
          .wc_win_state(wc_win_state[slice*WINDOWS*WIN_ST_W+:WINDOWS*WIN_ST_W]),
          .wc_open_ready(wc_open_ready[slice*WINDOWS+:WINDOWS]),
          .mt_open_go(mt_open_go),
          .wc_sweep_req(wc_sweep_req[slice*WINDOWS+:WINDOWS]),
          .mt_sweep_done(mt_sweep_done[slice*WINDOWS+:WINDOWS]),
          .sl_err_valid(sl_err_valid[slice]),
          .sl_err_kind(sl_err_kind[slice*3+:3]),
          .sl_err_addr(sl_err_addr[slice*LINE_W+:LINE_W]),
          .sl_err_info(sl_err_info[slice*16+:16]),
          .sl_err_more(sl_err_more[slice*ERR_MORE_W+:ERR_MORE_W]),
          .sl_err_drops(sl_err_drops[slice*ERR_MORE_W+:ERR_MORE_W]),
          .tp_occ_inc(tp_occ_inc[slice*PARTS+:PARTS]),
          .tp_occ_dec(tp_occ_dec[slice*PARTS+:PARTS]),
          .mt_slice_busy(mt_slice_busy[slice]),
          .mt_op_valid(mt_op_valid[slice]),
          .fe_mt_ready(fe_mt_ready[slice]),
          .mt_op(mt_op[slice*MNT_OP_W+:MNT_OP_W]),
          .mt_set(mt_set[slice*SET_W+:SET_W]),
          .mt_way(mt_way[slice*WAY_W+:WAY_W]),
          .mt_by_range(mt_by_range[slice]),
          .mt_base(mt_base[slice*PAGE_W+:PAGE_W]),
          .mt_limit(mt_limit[slice*PAGE_W+:PAGE_W]),
          .tp_mt_done(tp_mt_done[slice]),
          .tp_mt_set(tp_mt_set[slice*SET_W+:SET_W]),
          .tp_mt_scan(tp_mt_scan[slice]),
          .tp_mt_ways(tp_mt_ways[slice*P_WAYS+:P_WAYS]),
          .tp_mt_retry(tp_mt_retry[slice]),
          .tp_mt_err(tp_mt_err[slice]),
          .m_arvalid(m_arvalid[slice]),
          .m_arready(m_arready[slice]),
          .m_arid(m_arid[slice*MEM_ID_W+:MEM_ID_W]),
          .m_araddr(m_araddr[slice*P_PA+:P_PA]),
          .m_arlen(m_arlen[slice*8+:8]),
          .m_arsize(m_arsize[slice*3+:3]),
          .m_arburst(m_arburst[slice*2+:2]),
          .m_rvalid(m_rvalid[slice]),
          .m_rready(m_rready[slice]),
          .m_rid(m_rid[slice*MEM_ID_W+:MEM_ID_W]),
          .m_rdata(m_rdata[slice*MEM_DATA_W+:MEM_DATA_W]),
          .m_rresp(m_rresp[slice*2+:2]),
          .m_rlast(m_rlast[slice]),
          .m_ruser(m_ruser[slice]),
          .m_awvalid(m_awvalid[slice]),
          .m_awready(m_awready[slice]),
          .m_awid(m_awid[slice*MEM_ID_W+:MEM_ID_W]),
          .m_awaddr(m_awaddr[slice*P_PA+:P_PA]),
          .m_awlen(m_awlen[slice*8+:8]),
          .m_awsize(m_awsize[slice*3+:3]),
          .m_awburst(m_awburst[slice*2+:2]),
          .m_wvalid(m_wvalid[slice]),
          .m_wready(m_wready[slice]),
          .m_wdata(m_wdata[slice*MEM_DATA_W+:MEM_DATA_W]),
          .m_wstrb(m_wstrb[slice*32+:32]),
          .m_wlast(m_wlast[slice]),
          .m_wuser(m_wuser[slice]),
          .m_bvalid(m_bvalid[slice]),
          .m_bready(m_bready[slice]),
          .m_bid(m_bid[slice*MEM_ID_W+:MEM_ID_W]),
          .m_bresp(m_bresp[slice*2+:2]),
          .of_cnt_offer(of_cnt_offer[slice]),
          .of_cnt_accept(of_cnt_accept[slice]),
          .of_cnt_skip(of_cnt_skip[slice]),
          .bw_hold(bw_hold[slice*PARTS+:PARTS]),
          .pf_pq_valid(pf_pq_valid[slice]),
          .fe_pq_ready(fe_pq_ready[slice]),
          .pf_pq_addr(pf_pq_addr),
          .pf_pq_part(pf_pq_part),
          .sl_pf_drop(sl_pf_drop[slice*PF_DROP_W+:PF_DROP_W]),
          .sl_pf_read(sl_pf_read[slice]),
          .sl_pf_late(sl_pf_late[slice]),
          .bw_mon_part(bw_mon_part[slice*PARTS*BW_MON_W+:PARTS*BW_MON_W]),
          .bw_mon_none(bw_mon_none[slice*BW_MON_W+:BW_MON_W])
      );
    end
  endgenerate

endmodule
