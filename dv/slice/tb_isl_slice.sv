// Slice test

module tb_isl_slice;

  parameter P_CORES = 8;
  parameter P_SLICES = 1;
  parameter P_SETS = 256;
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
  parameter PINNED_WAYS = 4;
  parameter RANDOM_OPS = 400;
  parameter STALL_PCT = 20;
  parameter WORKERS = 3;
  parameter MEM_READY_PCT = 70;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam TIMEOUT = 3000;

  // Slice share of the read hit budget: P0 to P5, two array cycles, correction, lane
  localparam HIT_CYCLES = 10;

  // Slice share of the critical beat path: R register, steer and crossbar in one cycle
  localparam CRIT_CYCLES = 1;
  localparam KEY_W = CORE_W + LINE_W;

  // Private cache line states of the core models
  localparam L2_I = 0;
  localparam L2_S = 1;
  localparam L2_E = 2;
  localparam L2_M = 3;
  localparam L2_RO = 4;

  // Request of a core model, by core and transaction ID
  typedef struct {
    bit                      active;
    bit                      done;
    int                      op;
    logic [LINE_W-1:0]       line;
    bit                      beat;
    int                      beats;
    logic [LINE_BITS-1:0]    data;
    logic [GNT_W-1:0]        grant;
    logic [HOME_LOCAL_W-1:0] home;
    int                      rsp;
    bit                      poison;
    int                      accept_cycle;
    int                      first_cycle;
    bit                      pull;
  } req_t;

  // Message from a core model
  typedef struct {
    int                      core;
    logic [SRSP_OP_W-1:0]    op;
    logic [HOME_LOCAL_W-1:0] home;
    logic [TXID_W-1:0]       txid;
    int                      due;
  } srsp_t;

  typedef struct {
    int                      core;
    logic [HOME_LOCAL_W-1:0] home;
    bit                      beat;
    logic [BEAT_BITS-1:0]    data;
    int                      due;
  } wdat_t;

  typedef struct {
    int                core;
    int                op;
    logic [LINE_W-1:0] line;
    bit                beat;
    int                txid;
    int                part;
  } rq_t;

  reg clk;
  reg rst_n;

  // Crossbar side
  reg xb_rq_valid;
  wire xb_rq_ready;
  reg [CORE_W-1:0] xb_rq_core;
  reg [REQ_OP_W-1:0] xb_rq_op;
  reg [LINE_W-1:0] xb_rq_addr;
  reg xb_rq_beat;
  reg [TXID_W-1:0] xb_rq_txid;
  reg [PART_W-1:0] xb_rq_part;
  reg [P_CORES-1:0] xb_sr_valid;
  reg [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  reg [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  reg [P_CORES*TXID_W-1:0] xb_sr_txid;
  reg xb_wd_valid;
  reg [CORE_W-1:0] xb_wd_core;
  reg [HOME_LOCAL_W-1:0] xb_wd_home;
  reg xb_wd_beat;
  reg xb_wd_last;
  reg xb_wd_poison;
  reg [BEAT_BITS-1:0] xb_wd_data;
  wire [P_CORES-1:0] sn_snp_tgt;
  wire [P_CORES-1:0] xb_snp_acc;
  wire [SNP_OP_W-1:0] sn_snp_op;
  wire [LINE_W-1:0] sn_snp_addr;
  wire [LINE_W-1:0] sn_snp_limit;
  wire [HOME_LOCAL_W-1:0] sn_snp_home;
  wire [P_CORES-1:0] ms_rc_tgt;
  wire [P_CORES-1:0] xb_rc_acc;
  wire [RSP_OP_W-1:0] ms_rc_op;
  wire [P_CORES*TXID_W-1:0] ms_rc_txid;
  wire [GNT_W-1:0] ms_rc_grant;
  wire ms_rc_beat;
  wire ms_rc_last;
  wire ms_rc_poison;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  wire [BEAT_BITS-1:0] ms_rc_data;
  wire [P_CORES-1:0] ms_rf_tgt;
  wire [P_CORES-1:0] xb_rf_acc;
  wire [RSP_OP_W-1:0] ms_rf_op;
  wire [P_CORES*TXID_W-1:0] ms_rf_txid;
  wire [GNT_W-1:0] ms_rf_grant;
  wire ms_rf_beat;
  wire ms_rf_last;
  wire ms_rf_poison;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  wire [BEAT_BITS-1:0] ms_rf_data;
  wire [P_CORES-1:0] rs_ro_tgt;
  wire [P_CORES-1:0] xb_ro_acc;
  wire [RSP_OP_W-1:0] rs_ro_op;
  wire [P_CORES*TXID_W-1:0] rs_ro_txid;
  wire [GNT_W-1:0] rs_ro_grant;
  wire rs_ro_beat;
  wire rs_ro_last;
  wire rs_ro_poison;
  wire [HOME_LOCAL_W-1:0] rs_ro_home;
  wire [BEAT_BITS-1:0] rs_ro_data;

  // Stash side
  reg st_sw_valid;
  wire st_sw_ready;
  reg [LINE_W-1:0] st_sw_addr;
  reg [LINE_BITS-1:0] st_sw_data;
  reg [LINE_BYTES-1:0] st_sw_mask;
  reg st_sw_pin;
  reg [PART_W-1:0] st_sw_part;
  reg [STASH_TAG_W-1:0] st_sw_tag;
  wire tp_sa_valid;
  wire [STASH_TAG_W-1:0] tp_sa_tag;
  wire tp_sa_err;
  wire of_cnt_offer;
  wire of_cnt_accept;
  wire of_cnt_skip;

  // Configuration and maintenance
  reg [GEN_W-1:0] cf_gen;
  reg [PARTS*P_WAYS-1:0] cf_masks;
  reg [P_WAYS-1:0] cf_pinned;
  reg [WINDOWS*PAGE_W-1:0] cf_win_base;
  reg [WINDOWS*PAGE_W-1:0] cf_win_limit;
  reg [WINDOWS-1:0] cf_win_en;
  reg [PARTS-1:0] cf_bw_en;
  reg [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  reg [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  wire [PARTS-1:0] bw_hold;
  wire [PARTS*BW_MON_W-1:0] bw_mon_part;
  wire [BW_MON_W-1:0] bw_mon_none;
  reg pf_pq_valid;
  wire fe_pq_ready;
  reg [LINE_W-1:0] pf_pq_addr;
  reg [PART_W-1:0] pf_pq_part;
  wire [PF_DROP_W-1:0] sl_pf_drop;
  wire sl_pf_read;
  wire sl_pf_late;
  wire [GEN_W-1:0] tp_gen;
  wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  wire [WINDOWS-1:0] wc_open_ready;
  reg [WINDOWS-1:0] mt_open_go;
  wire [WINDOWS-1:0] wc_sweep_req;
  reg [WINDOWS-1:0] mt_sweep_done;
  wire sl_err_valid;
  wire [2:0] sl_err_kind;
  wire [LINE_W-1:0] sl_err_addr;
  wire [15:0] sl_err_info;
  wire [ERR_MORE_W-1:0] sl_err_more;
  wire [PARTS-1:0] tp_occ_inc;
  wire [PARTS-1:0] tp_occ_dec;
  reg mt_slice_busy;
  bit mt_hold;
  reg mt_op_valid;
  wire fe_mt_ready;
  reg [MNT_OP_W-1:0] mt_op;
  reg [SET_W-1:0] mt_set;
  reg [WAY_W-1:0] mt_way;
  reg mt_by_range;
  reg [PAGE_W-1:0] mt_base;
  reg [PAGE_W-1:0] mt_limit;
  wire tp_mt_done;
  wire [SET_W-1:0] tp_mt_set;
  wire tp_mt_scan;
  wire [P_WAYS-1:0] tp_mt_ways;
  wire tp_mt_retry;
  wire tp_mt_err;

  // Memory side
  wire m_arvalid;
  wire m_arready;
  wire [MEM_ID_W-1:0] m_arid;
  wire [P_PA-1:0] m_araddr;
  wire [MEM_LEN_W-1:0] m_arlen;
  wire [2:0] m_arsize;
  wire [1:0] m_arburst;
  wire m_rvalid;
  wire m_rready;
  wire [MEM_ID_W-1:0] m_rid;
  wire [MEM_DATA_W-1:0] m_rdata;
  wire [1:0] m_rresp;
  wire m_rlast;
  wire m_ruser;
  wire m_awvalid;
  wire m_awready;
  wire [MEM_ID_W-1:0] m_awid;
  wire [P_PA-1:0] m_awaddr;
  wire [MEM_LEN_W-1:0] m_awlen;
  wire [2:0] m_awsize;
  wire [1:0] m_awburst;
  wire m_wvalid;
  wire m_wready;
  wire [MEM_DATA_W-1:0] m_wdata;
  wire [MEM_DATA_W/8-1:0] m_wstrb;
  wire m_wlast;
  wire m_wuser;
  wire m_bvalid;
  wire m_bready;
  wire [MEM_ID_W-1:0] m_bid;
  wire [1:0] m_bresp;

  isl_slice #(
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
      .P_OFFERS(P_OFFERS),
      .P_PF_QUEUE(P_PF_QUEUE),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .xb_rq_valid  (xb_rq_valid),
      .xb_rq_ready  (xb_rq_ready),
      .xb_rq_core   (xb_rq_core),
      .xb_rq_op     (xb_rq_op),
      .xb_rq_addr   (xb_rq_addr),
      .xb_rq_beat   (xb_rq_beat),
      .xb_rq_txid   (xb_rq_txid),
      .xb_rq_part   (xb_rq_part),
      .xb_sr_valid  (xb_sr_valid),
      .xb_sr_op     (xb_sr_op),
      .xb_sr_home   (xb_sr_home),
      .xb_sr_txid   (xb_sr_txid),
      .xb_wd_valid  (xb_wd_valid),
      .xb_wd_core   (xb_wd_core),
      .xb_wd_home   (xb_wd_home),
      .xb_wd_beat   (xb_wd_beat),
      .xb_wd_last   (xb_wd_last),
      .xb_wd_poison (xb_wd_poison),
      .xb_wd_data   (xb_wd_data),
      .sn_snp_tgt   (sn_snp_tgt),
      .xb_snp_acc   (xb_snp_acc),
      .sn_snp_op    (sn_snp_op),
      .sn_snp_addr  (sn_snp_addr),
      .sn_snp_limit (sn_snp_limit),
      .sn_snp_home  (sn_snp_home),
      .ms_rc_tgt    (ms_rc_tgt),
      .xb_rc_acc    (xb_rc_acc),
      .ms_rc_op     (ms_rc_op),
      .ms_rc_txid   (ms_rc_txid),
      .ms_rc_grant  (ms_rc_grant),
      .ms_rc_beat   (ms_rc_beat),
      .ms_rc_last   (ms_rc_last),
      .ms_rc_poison (ms_rc_poison),
      .ms_rc_home   (ms_rc_home),
      .ms_rc_data   (ms_rc_data),
      .ms_rf_tgt    (ms_rf_tgt),
      .xb_rf_acc    (xb_rf_acc),
      .ms_rf_op     (ms_rf_op),
      .ms_rf_txid   (ms_rf_txid),
      .ms_rf_grant  (ms_rf_grant),
      .ms_rf_beat   (ms_rf_beat),
      .ms_rf_last   (ms_rf_last),
      .ms_rf_poison (ms_rf_poison),
      .ms_rf_home   (ms_rf_home),
      .ms_rf_data   (ms_rf_data),
      .rs_ro_tgt    (rs_ro_tgt),
      .xb_ro_acc    (xb_ro_acc),
      .rs_ro_op     (rs_ro_op),
      .rs_ro_txid   (rs_ro_txid),
      .rs_ro_grant  (rs_ro_grant),
      .rs_ro_beat   (rs_ro_beat),
      .rs_ro_last   (rs_ro_last),
      .rs_ro_poison (rs_ro_poison),
      .rs_ro_home   (rs_ro_home),
      .rs_ro_data   (rs_ro_data),
      .st_sw_valid  (st_sw_valid),
      .st_sw_ready  (st_sw_ready),
      .st_sw_addr   (st_sw_addr),
      .st_sw_data   (st_sw_data),
      .st_sw_mask   (st_sw_mask),
      .st_sw_pin    (st_sw_pin),
      .st_sw_part   (st_sw_part),
      .st_sw_tag    (st_sw_tag),
      .tp_sa_valid  (tp_sa_valid),
      .tp_sa_tag    (tp_sa_tag),
      .tp_sa_err    (tp_sa_err),
      .cf_gen       (cf_gen),
      .cf_masks     (cf_masks),
      .cf_pinned    (cf_pinned),
      .cf_win_base  (cf_win_base),
      .cf_win_limit (cf_win_limit),
      .cf_win_en    (cf_win_en),
      .cf_bw_en     (cf_bw_en),
      .cf_bw_rate   (cf_bw_rate),
      .cf_bw_burst  (cf_bw_burst),
      .tp_gen       (tp_gen),
      .wc_win_state (wc_win_state),
      .wc_open_ready(wc_open_ready),
      .mt_open_go   (mt_open_go),
      .wc_sweep_req (wc_sweep_req),
      .mt_sweep_done(mt_sweep_done),
      .sl_err_valid (sl_err_valid),
      .sl_err_kind  (sl_err_kind),
      .sl_err_addr  (sl_err_addr),
      .sl_err_info  (sl_err_info),
      .sl_err_more  (sl_err_more),
      .tp_occ_inc   (tp_occ_inc),
      .tp_occ_dec   (tp_occ_dec),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid  (mt_op_valid),
      .fe_mt_ready  (fe_mt_ready),
      .mt_op        (mt_op),
      .mt_set       (mt_set),
      .mt_way       (mt_way),
      .mt_by_range  (mt_by_range),
      .mt_base      (mt_base),
      .mt_limit     (mt_limit),
      .tp_mt_done   (tp_mt_done),
      .tp_mt_set    (tp_mt_set),
      .tp_mt_scan   (tp_mt_scan),
      .tp_mt_ways   (tp_mt_ways),
      .tp_mt_retry  (tp_mt_retry),
      .tp_mt_err    (tp_mt_err),
      .m_arvalid    (m_arvalid),
      .m_arready    (m_arready),
      .m_arid       (m_arid),
      .m_araddr     (m_araddr),
      .m_arlen      (m_arlen),
      .m_arsize     (m_arsize),
      .m_arburst    (m_arburst),
      .m_rvalid     (m_rvalid),
      .m_rready     (m_rready),
      .m_rid        (m_rid),
      .m_rdata      (m_rdata),
      .m_rresp      (m_rresp),
      .m_rlast      (m_rlast),
      .m_ruser      (m_ruser),
      .m_awvalid    (m_awvalid),
      .m_awready    (m_awready),
      .m_awid       (m_awid),
      .m_awaddr     (m_awaddr),
      .m_awlen      (m_awlen),
      .m_awsize     (m_awsize),
      .m_awburst    (m_awburst),
      .m_wvalid     (m_wvalid),
      .m_wready     (m_wready),
      .m_wdata      (m_wdata),
      .m_wstrb      (m_wstrb),
      .m_wlast      (m_wlast),
      .m_wuser      (m_wuser),
      .m_bvalid     (m_bvalid),
      .m_bready     (m_bready),
      .m_bid        (m_bid),
      .m_bresp      (m_bresp),
      .of_cnt_offer (of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip  (of_cnt_skip),
      .bw_hold      (bw_hold),
      .bw_mon_part  (bw_mon_part),
      .bw_mon_none  (bw_mon_none),
      .pf_pq_valid  (pf_pq_valid),
      .fe_pq_ready  (fe_pq_ready),
      .pf_pq_addr   (pf_pq_addr),
      .pf_pq_part   (pf_pq_part),
      .sl_pf_drop   (sl_pf_drop),
      .sl_pf_read   (sl_pf_read),
      .sl_pf_late   (sl_pf_late)
  );

  isl_mem_model #(
      .P_PA     (P_PA),
      .ID_W     (MEM_ID_W),
      .READY_PCT(MEM_READY_PCT)
  ) u_mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast),
      .m_ruser  (m_ruser),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_wuser  (m_wuser),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp)
  );

  // Testbench state
  req_t pend[P_CORES][1<<TXID_W];
  int l2_state[logic [KEY_W-1:0]];
  logic [LINE_BITS-1:0] l2_data[logic [KEY_W-1:0]];
  bit ack_owed[logic [KEY_W-1:0]];
  logic [LINE_BITS-1:0] ref_line[logic [LINE_W-1:0]];
  bit pinned_line[logic [LINE_W-1:0]];
  bit stash_acked[int];
  bit stash_err[int];
  rq_t rq_q[$];
  srsp_t sr_q[P_CORES][$];
  wdat_t wd_q[$];
  reg [P_CORES-1:0] rd_stall;
  reg [P_CORES-1:0] snp_stall;
  int stall_pct;
  int snoop_data_delay;
  int passes;
  int fails;
  int cycle;
  int stash_tag_next;
  int snoops_seen;
  int snoop_data_sent;
  bit strict;
  int dr8_ran;
  int late_reads;

  // Prefetch events and memory reads by line
  int pf_pushed;
  int pf_drops;
  int pf_reads;
  int pf_lates;
  int pf_cancels;
  int pf_ib_cancels;
  int ar_count[logic [LINE_W-1:0]];
  logic [LINE_W-1:0] ar_last_line;
  bit ar_last_beat;
  logic [2:0] ib_pf_hist;
  int pf_reason_seen[8];
  bit line_in_use[logic [KEY_W-1:0]];
  int stash_take_cycle[int];
  int stash_latency;
  int r_first_cycle;
  bit r_in_burst;
  int random_stashes;
  logic [LINE_BITS-1:0] prev_line[logic [LINE_W-1:0]];
  int prev_cycle[logic [LINE_W-1:0]];
  int err_events[8];
  logic [LINE_W-1:0] corr_addr;
  logic [LINE_W-1:0] dr8_line;
  int rsp_count[8];
  int watch_set;
  int watch_stash;
  int watch_done;
  int watch_parks;

  // L2 stash offers as the core models see them
  int l2s_expect[logic [KEY_W-1:0]];
  logic [KEY_W-1:0] l2s_hint[int];
  bit l2s_pulled[logic [KEY_W-1:0]];
  int l2s_offers;
  int l2s_accepts;
  int l2s_declines;
  int l2s_pulls;
  int l2s_cnt_offer;
  int l2s_cnt_accept;
  int l2s_cnt_skip;
  int l2s_answer_delay;
  bit l2s_decline_all;
  logic [15:0] proto_seen[$];
  int proto_more[$];
  int proto_sent;

  // Take messages as the crossbar would, one per core and cycle
  assign xb_rc_acc  = ms_rc_tgt & ~rd_stall;
  assign xb_rf_acc  = ms_rf_tgt & ~rd_stall & ~xb_rc_acc;
  assign xb_ro_acc  = rs_ro_tgt & ~rd_stall & ~xb_rc_acc & ~xb_rf_acc;
  assign xb_snp_acc = sn_snp_tgt & ~snp_stall;

  initial clk = 1'b0;
  always #5 clk = ~clk;

`ifdef ISL_GATE_LEVEL
  // Check every valid, ready, target and state output is known out of reset
  int gate_unknown;

  isl_tb_known #(
      .W(P_CORES * 4 + PARTS * 2 + WINDOWS * (WIN_ST_W + 2) + GEN_W + 11)
  ) u_known (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .known_sig({
        xb_rq_ready, sn_snp_tgt, ms_rc_tgt, ms_rf_tgt, rs_ro_tgt, st_sw_ready, tp_sa_valid, tp_gen,
        wc_win_state, wc_open_ready, wc_sweep_req, sl_err_valid, tp_occ_inc, tp_occ_dec,
        fe_mt_ready, tp_mt_done, m_arvalid, m_rready, m_awvalid, m_wvalid, m_bready
      }),
      .known_errors(gate_unknown)
  );
`endif

  // Count one check

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [KEY_W-1:0] key(input int core, input logic [LINE_W-1:0] line);
    return {core[CORE_W-1:0], line};
  endfunction

  function automatic int state_of(input int core, input logic [LINE_W-1:0] line);
    return l2_state.exists(key(core, line)) ? l2_state[key(core, line)] : L2_I;
  endfunction

  function automatic logic [LINE_BITS-1:0] ref_of(input logic [LINE_W-1:0] line);
    return ref_line.exists(line) ? ref_line[line] : u_mem.peek(line);
  endfunction

  function automatic logic [LINE_BITS-1:0] rand_line();
    logic [LINE_BITS-1:0] value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] make_line(input int set, input int tag);
    logic [LINE_W-1:0] line;
    line = tag;
    line = (line << SET_W) | set[SET_W-1:0];
    return line;
  endfunction

  // Check that no other core holds a line granted for writing
  function automatic void check_single_writer(input int core, input logic [LINE_W-1:0] line);
    for (int c = 0; c < P_CORES; c++) begin
      if (c != core && state_of(c, line) != L2_I) begin
        fails++;
        $error("cycle %0d: core %0d got line %h exclusive while core %0d holds it (state %0d)",
               cycle, core, line, c, state_of(c, line));
      end
    end
    passes++;
  endfunction

  // Expected grant of a completed read
  function automatic logic [GNT_W-1:0] expected_grant(input int core, input int op,
                                                      input logic [LINE_W-1:0] line);
    bit others;
    if (op != REQ_READ_SHARED) return GNT_E;
    others = 0;
    for (int c = 0; c < P_CORES; c++) if (c != core && state_of(c, line) != L2_I) others = 1;
    return (others || pinned_line.exists(line)) ? GNT_S : GNT_E;
  endfunction

  // Finish a read or grant at its last message
  task automatic complete_read(input int core, input int txid);
    logic [LINE_W-1:0] line;
    logic [ GNT_W-1:0] want;
    line = pend[core][txid].line;
    want = expected_grant(core, pend[core][txid].op, line);

    // Under concurrent traffic a merged or stale holder can turn E into S, and an evicted
    // pinned line comes back as an ordinary one
    if (!strict && pend[core][txid].op == REQ_READ_SHARED &&
        (pend[core][txid].grant == GNT_S || pend[core][txid].grant == GNT_E))
      want = pend[core][txid].grant;
    check(pend[core][txid].grant == want, $sformatf(
          "core %0d op %0d line %h granted %0d, expected %0d",
          core,
          pend[core][txid].op,
          line,
          pend[core][txid].grant,
          want
          ));
    if (pend[core][txid].rsp == RSP_DATA && !pend[core][txid].poison) begin
      // A read served just before a stash wrote the line may arrive after its acknowledgment
      if (prev_line.exists(
              line
          ) && cycle - prev_cycle[line] < 40 && pend[core][txid].data == prev_line[line] &&
              pend[core][txid].data != ref_of(
              line
          )) begin
        late_reads++;
        pend[core][txid].data = ref_of(line);
        if (pend[core][txid].grant == GNT_E) check(0, "stale data granted exclusive");
      end
      check(pend[core][txid].data == ref_of(line), $sformatf(
            "core %0d line %h data %h, expected %h",
            core,
            line,
            pend[core][txid].data[63:0],
            ref_of(
                line
            ) [63:0]
            ));
    end
    if (pend[core][txid].grant == GNT_E) check_single_writer(core, line);
    if (pend[core][txid].rsp == RSP_DATA) l2_data[key(core, line)] = pend[core][txid].data;
    else if (!l2_data.exists(key(core, line))) l2_data[key(core, line)] = ref_of(line);
    case (pend[core][txid].grant)
      GNT_E:   l2_state[key(core, line)] = L2_E;
      GNT_S:   l2_state[key(core, line)] = L2_S;
      GNT_RO:  l2_state[key(core, line)] = L2_RO;
      default: l2_state[key(core, line)] = L2_I;
    endcase
    if (pend[core][txid].grant == GNT_E || pend[core][txid].grant == GNT_S) begin
      ack_owed[key(core, line)] = 1;
      sr_q[core].push_back('{core: core, op: SRSP_COMP_ACK, home: pend[core][txid].home,
                           txid: 0, due: cycle + $urandom_range(1, 4)});
    end
    pend[core][txid].done = 1;
    if (pend[core][txid].pull) begin
      line_in_use.delete(key(core, line));
      l2s_pulled[key(core, line)] = 1;
      l2s_pulls++;
      if (pend[core][txid].grant != GNT_E && pend[core][txid].grant != GNT_S)
        pend[core][txid].active = 0;
    end
  endtask

  // Handle one response message for a core
  task automatic take_rdat(input int core, input logic [RSP_OP_W-1:0] op,
                           input logic [TXID_W-1:0] txid, input logic [GNT_W-1:0] grant,
                           input bit beat, input bit last, input bit poison,
                           input logic [HOME_LOCAL_W-1:0] home, input logic [BEAT_BITS-1:0] data);
    logic [LINE_W-1:0] line;
    if (!pend[core][txid].active || pend[core][txid].done) begin
      check(0, $sformatf("core %0d got response %0d for idle txid %0d", core, op, txid));
      return;
    end
    line = pend[core][txid].line;
    pend[core][txid].rsp = op;
    if (op < 8) rsp_count[op]++;
    case (op)
      RSP_DATA: begin
        if (pend[core][txid].beats == 0) pend[core][txid].first_cycle = cycle;
        if (pend[core][txid].beats == 0 && strict)
          check(beat == pend[core][txid].beat, $sformatf(
                "core %0d line %h: beat %0d came first, critical beat is %0d",
                core,
                line,
                beat,
                pend[core][txid].beat
                ));
        pend[core][txid].data[beat*BEAT_BITS+:BEAT_BITS] = data;
        pend[core][txid].beats++;
        pend[core][txid].grant = grant;
        pend[core][txid].home  = home;
        pend[core][txid].poison |= poison;
        if (last) begin
          check(pend[core][txid].beats == 2, "data response without two beats");
          complete_read(core, txid);
        end
      end
      RSP_GRANT: begin
        pend[core][txid].grant = grant;
        pend[core][txid].home  = home;
        complete_read(core, txid);
      end
      RSP_WRITE_GO: begin
        logic [LINE_BITS-1:0] value;
        value = l2_data.exists(key(core, line)) ? l2_data[key(core, line)] : ref_of(line);
        for (int b = 0; b < 2; b++) begin
          wd_q.push_back('{core: core, home: home, beat: b[0],
                         data: value[b*BEAT_BITS+:BEAT_BITS], due: cycle + 1 + b});
        end
        l2_state.delete(key(core, line));
        pend[core][txid].done = 1;
      end
      RSP_WRITE_STALE, RSP_EVICT_ACK, RSP_ERROR: begin
        if (pend[core][txid].op == REQ_WRITE_BACK) l2_state.delete(key(core, line));
        pend[core][txid].done = 1;
      end
      default: check(0, $sformatf("core %0d got unknown response %0d", core, op));
    endcase
  endtask

  // Answer an offer: accept only with no copy, no request on the line and a free ID
  task automatic take_offer(input int core, input logic [LINE_W-1:0] line,
                            input logic [HOME_LOCAL_W-1:0] home);
    int txid;
    bit busy;
    bit accept;
    l2s_offers++;
    check(home[HOME_IDX_W+:HOME_KIND_W] == HOME_SNOOP && home[HOME_IDX_W-1:0] < P_OFFERS,
          $sformatf("offer to core %0d with home %h", core, home));
    check(l2s_expect.exists(key(core, line)) && l2s_expect[key(core, line)] > 0, $sformatf(
          "offer of line %h to core %0d, which no acknowledged hinted stash named", line, core));
    if (l2s_expect.exists(key(core, line))) begin
      l2s_expect[key(core, line)]--;
      if (l2s_expect[key(core, line)] == 0) l2s_expect.delete(key(core, line));
    end
    busy = (state_of(core, line) != L2_I) || ack_owed.exists(key(core, line)) ||
        line_in_use.exists(key(core, line));
    txid = -1;
    for (int t = 0; t < (1 << TXID_W); t++) begin
      if (pend[core][t].active && !pend[core][t].done && pend[core][t].line == line) busy = 1;
      if (txid < 0 && !pend[core][t].active) txid = t;
    end
    accept = !busy && (txid >= 0) && !l2s_decline_all;
    if (accept) begin
      pend[core][txid] = '{
          active: 1,
          done: 0,
          op: REQ_READ_SHARED,
          line: line,
          beat: 0,
          beats: 0,
          data: 0,
          grant: GNT_NONE,
          home: 0,
          rsp: -1,
          poison: 0,
          accept_cycle: cycle,
          first_cycle: 0,
          pull: 1
      };
      line_in_use[key(core, line)] = 1;
      l2s_accepts++;
    end else begin
      l2s_declines++;
    end
    sr_q[core].push_back('{core: core, op: accept ? SRSP_STASH_ACCEPT : SRSP_STASH_DECLINE,
                         home: home, txid: accept ? txid : 0, due: cycle + 1 + l2s_answer_delay});
  endtask

  // Answer a snoop from the core model state
  task automatic take_snoop(input int core, input logic [SNP_OP_W-1:0] op,
                            input logic [LINE_W-1:0] line, input logic [HOME_LOCAL_W-1:0] home);
    int state;
    bit with_data;
    if (op == SNP_STASH) begin
      take_offer(core, line, home);
      return;
    end
    snoops_seen++;
    check(!ack_owed.exists(key(core, line)), $sformatf(
          "snoop to core %0d line %h while its CompAck is outstanding", core, line));
    state = state_of(core, line);
    with_data = (state == L2_M);
    if (with_data) begin
      logic [LINE_BITS-1:0] value;
      value = l2_data[key(core, line)];
      snoop_data_sent++;
      for (int b = 0; b < 2; b++) begin
        wd_q.push_back('{core: core, home: home, beat: b[0],
                       data: value[b*BEAT_BITS+:BEAT_BITS], due: cycle + 1 + b + snoop_data_delay
                       });
      end
    end
    sr_q[core].push_back('{core: core, op: with_data ? SRSP_ACK_DATA : SRSP_ACK, home: home,
                         txid: 0, due: cycle + 1});
    if (op == SNP_INV || state == L2_RO) l2_state.delete(key(core, line));
    else if (state != L2_I) l2_state[key(core, line)] = L2_S;
  endtask

  // Run the crossbar and core models each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      xb_rq_valid <= 0;
      xb_sr_valid <= 0;
      xb_wd_valid <= 0;
      rd_stall <= 0;
      snp_stall <= 0;
    end else begin
      cycle++;

      // Deliver response lanes
      for (int c = 0; c < P_CORES; c++) begin
        if (xb_rc_acc[c])
          take_rdat(c, ms_rc_op, ms_rc_txid[c*TXID_W+:TXID_W], ms_rc_grant, ms_rc_beat, ms_rc_last,
                    ms_rc_poison, ms_rc_home[c*HOME_LOCAL_W+:HOME_LOCAL_W], ms_rc_data);
        if (xb_rf_acc[c])
          take_rdat(c, ms_rf_op, ms_rf_txid[c*TXID_W+:TXID_W], ms_rf_grant, ms_rf_beat, ms_rf_last,
                    ms_rf_poison, ms_rf_home[c*HOME_LOCAL_W+:HOME_LOCAL_W], ms_rf_data);
        if (xb_ro_acc[c])
          take_rdat(c, rs_ro_op, rs_ro_txid[c*TXID_W+:TXID_W], rs_ro_grant, rs_ro_beat, rs_ro_last,
                    rs_ro_poison, rs_ro_home, rs_ro_data);
        if (xb_snp_acc[c]) take_snoop(c, sn_snp_op, sn_snp_addr, sn_snp_home);
      end

      // Send snoop responses and CompAcks
      for (int c = 0; c < P_CORES; c++) begin
        xb_sr_valid[c] <= 0;
        if (sr_q[c].size() > 0 && sr_q[c][0].due <= cycle) begin
          xb_sr_valid[c] <= 1;
          xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] <= sr_q[c][0].op;
          xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] <= sr_q[c][0].home;
          xb_sr_txid[c*TXID_W+:TXID_W] <= sr_q[c][0].txid;
          void'(sr_q[c].pop_front());
        end
      end

      // Send one write data beat
      xb_wd_valid <= 0;
      begin
        int pick;
        pick = -1;
        foreach (wd_q[i]) begin
          if (pick < 0 && wd_q[i].due <= cycle) pick = i;
        end
        if (pick >= 0) begin
          xb_wd_valid  <= 1;
          xb_wd_core   <= wd_q[pick].core;
          xb_wd_home   <= wd_q[pick].home;
          xb_wd_beat   <= wd_q[pick].beat;
          xb_wd_last   <= wd_q[pick].beat;
          xb_wd_poison <= 0;
          xb_wd_data   <= wd_q[pick].data;
          wd_q.delete(pick);
        end
      end

      // Present requests in order
      if (xb_rq_valid && xb_rq_ready) begin
        pend[rq_q[0].core][rq_q[0].txid].accept_cycle = cycle;
        void'(rq_q.pop_front());
      end
      if (rq_q.size() > 0) begin
        xb_rq_valid <= 1;
        xb_rq_core  <= rq_q[0].core;
        xb_rq_op    <= rq_q[0].op;
        xb_rq_addr  <= rq_q[0].line;
        xb_rq_beat  <= rq_q[0].beat;
        xb_rq_txid  <= rq_q[0].txid;
        xb_rq_part  <= rq_q[0].part;
      end else begin
        xb_rq_valid <= 0;
      end

      // Note when the first beat of a fill is taken from memory
      if (m_rvalid && m_rready) begin
        if (!r_in_burst) r_first_cycle = cycle;
        r_in_burst = !m_rlast;
      end

      // Time stash writes from handshake to acknowledgment
      if (st_sw_valid && st_sw_ready) stash_take_cycle[st_sw_tag] = cycle;
      if (tp_sa_valid && stash_take_cycle.exists(tp_sa_tag))
        stash_latency = cycle - stash_take_cycle[tp_sa_tag];

      // Count offer pulses, and check a pull holds the crossbar back
      l2s_cnt_offer += of_cnt_offer;
      l2s_cnt_accept += of_cnt_accept;
      l2s_cnt_skip += of_cnt_skip;
`ifndef ISL_GATE_LEVEL
      check(!(dut.of_pl_valid && xb_rq_ready), "crossbar request taken while a pull was shown");
`endif

      // Count error events
      if (sl_err_valid) err_events[sl_err_kind] += 1 + int'(sl_err_more);
      if (sl_err_valid && (sl_err_kind == ERR_CORR)) corr_addr = sl_err_addr;
      if (sl_err_valid && (sl_err_kind == ERR_PROTO)) begin
        proto_seen.push_back(sl_err_info);
        proto_more.push_back(int'(sl_err_more));
      end

      // Record stash acknowledgments
      if (tp_sa_valid) begin
        check(!stash_acked.exists(tp_sa_tag), $sformatf(
              "stash tag %0d acknowledged twice", tp_sa_tag));
        stash_acked[tp_sa_tag] = 1;
        stash_err[tp_sa_tag]   = tp_sa_err;
        if (l2s_hint.exists(tp_sa_tag)) begin
          if (!tp_sa_err && l2s_expect.exists(l2s_hint[tp_sa_tag]))
            l2s_expect[l2s_hint[tp_sa_tag]]++;
          else if (!tp_sa_err) l2s_expect[l2s_hint[tp_sa_tag]] = 1;
          l2s_hint.delete(tp_sa_tag);
        end
      end

      // Stall the lanes at random
      for (int c = 0; c < P_CORES; c++) begin
        rd_stall[c]  <= ($urandom_range(99) < stall_pct);
        snp_stall[c] <= ($urandom_range(99) < stall_pct);
      end
    end
  end

  // Clear owed CompAcks when they leave
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < P_CORES; c++) begin
        if (xb_sr_valid[c] && xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] == SRSP_COMP_ACK) begin
          for (int t = 0; t < (1 << TXID_W); t++) begin
            if (pend[c][t].active && pend[c][t].done &&
                pend[c][t].home == xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W]) begin
              ack_owed.delete(key(c, pend[c][t].line));
              if (pend[c][t].pull) pend[c][t].active = 0;
            end
          end
        end
      end
    end
  end

  // Bandwidth charges seen at the memory port and in the monitor pulses
  localparam BW_LIMIT_BURST = 4;
  localparam BW_LIMIT_RATE = 1;

  int bw_cycle;
  int port_beats;
  int mon_beats;
  int lost_beats;
  int port_d1;
  int port_d2;
  int mon_checks;
  int win_ar;
  int win_aw;
  int win_last;
  int win_none;
  int win_mon[PARTS];
  bit win_hold[PARTS];
  int win_hold_at[PARTS];

  // Match each cycle's pulses to the handshakes two cycles before
  // The regulator registers a handshake and then its monitor pulses, and a reset drops the
  // beats of the two handshakes still in flight.
  always @(posedge clk) begin
    int ar_take;
    int aw_take;
    int mon;
    bw_cycle++;
    if (!rst_n) begin
      lost_beats += port_d1 + port_d2;
      port_d1 = 0;
      port_d2 = 0;
    end else begin
      ar_take = m_arvalid && m_arready;
      aw_take = m_awvalid && m_awready;
      mon = bw_mon_none;
      for (int p = 0; p < PARTS; p++) mon += bw_mon_part[p*BW_MON_W+:BW_MON_W];
      if (mon != 0 || port_d2 != 0) begin
        mon_checks++;
        check(mon == port_d2, $sformatf(
              "monitor pulses carry %0d beats, handshakes two cycles earlier %0d", mon, port_d2));
      end
      mon_beats += mon;
      port_d2 = port_d1;
      port_d1 = 2 * (ar_take + aw_take);
      port_beats += port_d1;

      // Record the charges of a directed flow
      win_ar += ar_take;
      win_aw += aw_take;
      if (ar_take || aw_take) win_last = bw_cycle;
      win_none += bw_mon_none;
      for (int p = 0; p < PARTS; p++) begin
        win_mon[p] += bw_mon_part[p*BW_MON_W+:BW_MON_W];
        if (bw_hold[p] && !win_hold[p]) begin
          win_hold[p] = 1;
          win_hold_at[p] = bw_cycle;
        end
      end
    end
  end

  // Start recording the charges of a flow
  task automatic charge_window();
    win_ar   = 0;
    win_aw   = 0;
    win_last = 0;
    win_none = 0;
    for (int p = 0; p < PARTS; p++) begin
      win_mon[p]  = 0;
      win_hold[p] = 0;
    end
  endtask

  // Check a flow's charges all went to one partition, and its hold
  task automatic check_window(input string what, input int part, input bit debit);
    settle();
    settle();
    check(win_mon[part] == 2 * (win_ar + win_aw) && win_none == 0, $sformatf(
          "%s: %0d beats to partition %0d and %0d to none, for %0d AR and %0d AW",
          what,
          win_mon[part],
          part,
          win_none,
          win_ar,
          win_aw
          ));
    for (int p = 0; p < PARTS; p++) begin
      if (p != part)
        check(win_mon[p] == 0, $sformatf(
              "%s: %0d beats charged to partition %0d", what, win_mon[p], p));
    end

    // A full budget of four beats falls below one beat after two debiting transfers
    if (debit) begin
      check(win_hold[part] == (win_ar + win_aw >= 2), $sformatf(
            "%s: partition %0d held %0b after %0d debiting transfers",
            what,
            part,
            win_hold[part],
            win_ar + win_aw
            ));
      if (win_hold[part]) begin
        check(
            win_hold_at[part] - win_last <= 2, $sformatf(
            "%s: hold seen %0d cycles after the last handshake", what, win_hold_at[part] - win_last
            ));
      end
    end else begin
      check(!win_hold[part], $sformatf(
            "%s: partition %0d held by %0d transfers that only count", what, part, win_ar + win_aw
            ));
    end
    $display("tb_isl_slice: %s, %0d AR and %0d AW charged to partition %0d", what, win_ar, win_aw,
             part);
  endtask

  // Issue a request and return its transaction ID
  task automatic send_req(input int core, input int op, input logic [LINE_W-1:0] line,
                          input bit beat, output int txid, input int part = 0);
    txid = -1;
    for (int t = 0; t < (1 << TXID_W) && txid < 0; t++) if (!pend[core][t].active) txid = t;
    if (txid < 0) begin
      check(0, $sformatf("core %0d has no free txid", core));
      return;
    end
    pend[core][txid] = '{
        active: 1,
        done: 0,
        op: op,
        line: line,
        beat: beat,
        beats: 0,
        data: 0,
        grant: GNT_NONE,
        home: 0,
        rsp: -1,
        poison: 0,
        accept_cycle: 0,
        first_cycle: 0,
        pull: 0
    };
    if (op == REQ_EVICT) l2_state.delete(key(core, line));
    rq_q.push_back('{core: core, op: op, line: line, beat: beat, txid: txid, part: part});
  endtask

  // Wait for a request to finish
  task automatic wait_req(input int core, input int txid, input string what);
    int start;
    start = cycle;
    while (!pend[core][txid].done && cycle < start + TIMEOUT) @(posedge clk);
    check(pend[core][txid].done, $sformatf("%s: core %0d txid %0d never answered", what, core, txid
          ));
    repeat (6) @(posedge clk);
    pend[core][txid].active = 0;
  endtask

  // Run one request to completion
  task automatic access (input int core, input int op, input logic [LINE_W-1:0] line,
                         input bit beat, input string what, output int rsp, input int part = 0);
    int txid;
    send_req(core, op, line, beat, txid, part);
    if (txid < 0) return;
    wait_req(core, txid, what);
    rsp = pend[core][txid].rsp;
  endtask

  // Write a line in a private cache
  task automatic modify(input int core, input logic [LINE_W-1:0] line);
    logic [LINE_BITS-1:0] value;
    check(state_of(core, line) == L2_E || state_of(core, line) == L2_M, $sformatf(
          "core %0d writes line %h without ownership", core, line));
    value = rand_line();
    l2_state[key(core, line)] = L2_M;
    l2_data[key(core, line)] = value;
    ref_line[line] = value;
  endtask

  // Write a line through the stash port and wait for its acknowledgment
  task automatic stash(input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                       input logic [LINE_BYTES-1:0] mask, input bit pin, input string what,
                       input int l2_core = -1, input int part = 0);
    int tag;
    int start;
    logic [LINE_BITS-1:0] bits;
    tag = stash_tag_next;
    stash_tag_next = (stash_tag_next + 1) % (1 << STASH_TXN_W);
    tag[STAG_PART_LSB+:PART_W] = part;
    if (l2_core >= 0) begin
      tag[STAG_L2] = 1'b1;
      tag[STAG_CORE_LSB+:STASH_CORE_W] = l2_core;
      l2s_hint[tag] = key(l2_core, line);
    end
    stash_acked.delete(tag);
    @(posedge clk);
    st_sw_valid <= 1;
    st_sw_addr  <= line;
    st_sw_data  <= data;
    st_sw_mask  <= mask;
    st_sw_pin   <= pin;
    st_sw_part  <= part;
    st_sw_tag   <= tag;
    @(posedge clk);
    while (!st_sw_ready) @(posedge clk);
    st_sw_valid <= 0;
    start = cycle;
    while (!stash_acked.exists(tag) && cycle < start + TIMEOUT) @(posedge clk);
    check(stash_acked.exists(tag), $sformatf("%s: stash of line %h never acknowledged", what, line
          ));
    if (stash_acked.exists(tag)) check(!stash_err[tag], $sformatf("%s: stash refused", what));
    for (int b = 0; b < LINE_BYTES; b++) bits[b*8+:8] = {8{mask[b]}};
    prev_line[line]  = ref_of(line);
    prev_cycle[line] = cycle;
    ref_line[line]   = (ref_of(line) & ~bits) | (data & bits);
    if (pin && PINNED_WAYS > 0) pinned_line[line] = 1;
  endtask

  // Wait until the slice is quiet
  task automatic settle();
    repeat (40) @(posedge clk);
  endtask

  // Send one maintenance op and wait for its completion
  // The engine's busy bit is held from the op to its result, or across ops while mt_hold is set.
  task automatic maint(input int op, input int set, input int way, input bit by_range,
                       output bit retry, output logic [P_WAYS-1:0] ways);
    int start;
    @(posedge clk);
    mt_slice_busy <= 1;
    mt_op_valid <= 1;
    mt_op <= op;
    mt_set <= set;
    mt_way <= way;
    mt_by_range <= by_range;
    mt_base <= 0;
    mt_limit <= '1;
    @(posedge clk);
    while (!fe_mt_ready) @(posedge clk);
    mt_op_valid <= 0;
    start = cycle;
    while (!tp_mt_done && cycle < start + TIMEOUT) @(posedge clk);
    check(tp_mt_done, $sformatf("maintenance op %0d on set %0d never completed", op, set));
    check(tp_mt_set == set && tp_mt_scan == by_range && !tp_mt_err, $sformatf(
          "maintenance op %0d: completion names set %0d scan %0b err %0b",
          op,
          tp_mt_set,
          tp_mt_scan,
          tp_mt_err
          ));
    retry = tp_mt_retry;
    ways  = tp_mt_ways;
    if (!mt_hold) mt_slice_busy <= 0;
  endtask

  // Act on every way a scan reports, re-issuing an op the slice asks to retry
  task automatic maint_sweep(input int op, input int set, input int expect_ways, input string what);
    bit retry;
    logic [P_WAYS-1:0] ways;
    logic [P_WAYS-1:0] unused;
    mt_hold = 1;
    maint(op, set, 0, 1, retry, ways);
    check($countones(ways) == expect_ways, $sformatf(
          "%s: scan reports %0d ways (%b), expected %0d", what, $countones(ways), ways, expect_ways
          ));
    for (int w = 0; w < P_WAYS; w++) begin
      if (ways[w]) begin
        int tries;
        tries = 0;
        do begin
          maint(op, set, w, 0, retry, unused);
          tries++;
          if (retry) repeat (20) @(posedge clk);
        end while (retry && tries < 50);
        check(!retry, $sformatf("%s: way %0d retried %0d times", what, w, tries));
      end
    end
    mt_hold = 0;
    mt_slice_busy <= 0;
    settle();
  endtask

  // Maintenance ops move LLC and private data to memory without loss
  task automatic test_maint();
    logic [LINE_W-1:0] stashed;
    logic [LINE_W-1:0] owned;
    logic [LINE_BITS-1:0] value;
    int set;
    int rsp;
    set = 3 % P_SETS;
    stashed = make_line(set, 21);
    owned = make_line(set, 22);
    $display("tb_isl_slice: maintenance CLEAN, RECALL and INVALIDATE in set %0d", set);
    value = rand_line();
    stash(stashed, value, '1, 0, "stash before CLEAN");
    access (0, REQ_READ_UNIQUE, owned, 0, "ownership before RECALL", rsp);
    modify(0, owned);
    settle();

    // The stashed line is dirty only in the cache until CLEAN
    check(u_mem.peek(stashed) != value, "stashed line reached memory before CLEAN");
    maint_sweep(MNT_CLEAN, set, 1, "CLEAN");
    check(u_mem.peek(stashed) == value, "CLEAN did not write the stashed line to memory");
    check(state_of(0, owned) == L2_M, "CLEAN touched a private copy");
    maint_sweep(MNT_CLEAN, set, 0, "second CLEAN");

    // RECALL brings the private dirty data back and keeps the line
    maint_sweep(MNT_RECALL, set, 1, "RECALL");
    check(state_of(0, owned) == L2_I, "RECALL left the private copy");
    maint_sweep(MNT_CLEAN, set, 1, "CLEAN after RECALL");
    check(u_mem.peek(owned) == ref_of(owned), "recalled data did not reach memory");

    // INVALIDATE drops both lines, and later reads get the same data from memory
    access (1 % P_CORES, REQ_READ_SHARED, stashed, 0, "read before INVALIDATE", rsp);
    maint_sweep(MNT_INVALIDATE, set, 2, "INVALIDATE");
    check(state_of(1 % P_CORES, stashed) == L2_I, "INVALIDATE left a private copy");
    maint_sweep(MNT_INVALIDATE, set, 0, "second INVALIDATE");
    access (1 % P_CORES, REQ_READ_SHARED, stashed, 1, "read after INVALIDATE", rsp);
    access (0, REQ_READ_SHARED, owned, 1, "read of recalled line after INVALIDATE", rsp);
  endtask

  // Directed cases
  task automatic test_basic();
    logic [LINE_W-1:0] line;
    int rsp;
    line = make_line(5, 1);
    $display("tb_isl_slice: basic sharing on line %h", line);
    access (0, REQ_READ_SHARED, line, 1, "read miss", rsp);
    access (1 % P_CORES, REQ_READ_SHARED, line, 0, "read hit with exclusive owner", rsp);
    access (2 % P_CORES, REQ_READ_UNIQUE, line, 0, "read unique hit", rsp);
    modify(2 % P_CORES, line);
    access (3 % P_CORES, REQ_READ_SHARED, line, 1, "read of a dirty private line", rsp);
    access (3 % P_CORES, REQ_EVICT, line, 0, "evict", rsp);
    check(rsp == RSP_EVICT_ACK, "evict answered without EvictAck");
    access (2 % P_CORES, REQ_WRITE_BACK, line, 0, "writeback of a shared line", rsp);
    check(rsp == RSP_WRITE_STALE, "writeback from a non-owner not answered WriteStale");
    access (4 % P_CORES, REQ_READ_UNIQUE, line, 0, "read unique after writeback", rsp);
    modify(4 % P_CORES, line);
    access (4 % P_CORES, REQ_WRITE_BACK, line, 0, "writeback of a dirty line", rsp);
    check(rsp == RSP_WRITE_GO, "writeback from the owner not answered WriteGo");
    settle();
    access (5 % P_CORES, REQ_READ_SHARED, line, 0, "read after writeback", rsp);

    // Measure an unloaded read hit with no snoop
    access (7 % P_CORES, REQ_READ_SHARED, line, 0, "read that shares the line", rsp);
    settle();
    if (P_CORES > 7) begin
      int txid;
      int latency;
      int stall_was;
      stall_was = stall_pct;
      stall_pct = 0;
      repeat (2) @(posedge clk);
      send_req(6 % P_CORES, REQ_READ_SHARED, line, 1, txid);
      wait_req(6 % P_CORES, txid, "unloaded read hit");
      latency = pend[6%P_CORES][txid].first_cycle - pend[6%P_CORES][txid].accept_cycle;
      $display("tb_isl_slice: unloaded read hit, first beat %0d cycles after the slice took it",
               latency);
      check(latency <= HIT_CYCLES, $sformatf(
            "read hit took %0d cycles, budget %0d", latency, HIT_CYCLES));

      // Measure the critical beat of an unloaded miss
      send_req(6 % P_CORES, REQ_READ_SHARED, make_line(77, 5), 1, txid);
      wait_req(6 % P_CORES, txid, "unloaded read miss");
      latency = pend[6%P_CORES][txid].first_cycle - r_first_cycle;
      $display("tb_isl_slice: unloaded read miss, critical beat %0d cycles after its R handshake",
               latency);
      check(latency <= CRIT_CYCLES, $sformatf(
            "critical beat took %0d cycles, budget %0d", latency, CRIT_CYCLES));
      stall_pct = stall_was;
    end
  endtask

  // Snoop data delayed behind other write data (DR3)
  task automatic test_dr3();
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] other;
    int rsp;
    int txid;
    int other_txid;
    line  = make_line(9, 2);
    other = make_line(10, 2);
    $display("tb_isl_slice: DR3 snoop data late on line %h", line);
    access (4 % P_CORES, REQ_READ_UNIQUE, line, 0, "DR3 owner read", rsp);
    modify(4 % P_CORES, line);
    access (6 % P_CORES, REQ_READ_UNIQUE, other, 0, "DR3 other owner read", rsp);
    modify(6 % P_CORES, other);
    snoop_data_delay = 40;
    send_req(6 % P_CORES, REQ_WRITE_BACK, other, 0, other_txid);
    send_req(5 % P_CORES, REQ_READ_SHARED, line, 1, txid);
    wait_req(5 % P_CORES, txid, "DR3 read with late snoop data");
    wait_req(6 % P_CORES, other_txid, "DR3 writeback in the way");
    snoop_data_delay = 0;
    settle();
    access (7 % P_CORES, REQ_READ_SHARED, other, 0, "DR3 read of the written-back line", rsp);
  endtask

  // Partial stash miss with a core read behind it (DR1)
  task automatic test_dr1();
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] line_ru;
    logic [LINE_BYTES-1:0] mask;
    int txid;
    int rsp;
    line = make_line(17, 3);
    line_ru = make_line(18, 3);
    mask = 64'h0000_ffff_0000_00ff;
    $display("tb_isl_slice: DR1 partial stash miss on line %h", line);
    fork
      stash(line, rand_line(), mask, 0, "DR1 partial stash");
      begin
        repeat (3) @(posedge clk);
        send_req(0, REQ_READ_SHARED, line, 0, txid);
      end
    join
    wait_req(0, txid, "DR1 read behind a partial stash");
    fork
      stash(line_ru, rand_line(), ~mask, 0, "DR1 partial stash for read unique");
      begin
        repeat (3) @(posedge clk);
        send_req(1 % P_CORES, REQ_READ_UNIQUE, line_ru, 1, txid);
      end
    join
    wait_req(1 % P_CORES, txid, "DR1 read unique behind a partial stash");
    access (2 % P_CORES, REQ_READ_SHARED, line, 1, "DR1 second reader", rsp);
  endtask

  // Pinned stash lines evicted twice over (DR2)
  task automatic test_dr2();
    logic [LINE_W-1:0] lines[3*PINNED_WAYS];
    logic [LINE_BITS-1:0] values[3*PINNED_WAYS];
    int rsp;
    if (PINNED_WAYS == 0) return;
    $display("tb_isl_slice: DR2 pinned stash overwrite in set 33");
    for (int i = 0; i < 3 * PINNED_WAYS; i++) begin
      lines[i]  = make_line(33, 10 + i);
      values[i] = rand_line();
      stash(lines[i], values[i], '1, 1, "DR2 pinned stash");
    end
    settle();
    settle();
    // Wait for the evicted lines to reach memory
    begin
      int start;
      bit written;
      start   = cycle;
      written = 0;
      while (!written && cycle < start + TIMEOUT) begin
        written = 1;
        for (int i = 0; i < 2 * PINNED_WAYS; i++)
        if (u_mem.peek(lines[i]) != values[i]) written = 0;
        if (!written) @(posedge clk);
      end
    end
    for (int i = 0; i < 2 * PINNED_WAYS; i++) begin
      check(u_mem.peek(lines[i]) == values[i], $sformatf(
            "DR2 evicted pinned line %h not in memory", lines[i]));
    end
    for (int i = 0; i < 2 * PINNED_WAYS; i++) begin
      pinned_line.delete(lines[i]);
      access (i % P_CORES, REQ_READ_SHARED, lines[i], 0, "DR2 read of an evicted line", rsp);
    end
    access (3 % P_CORES, REQ_READ_SHARED, lines[3*PINNED_WAYS-1], 0, "DR2 read of a pinned line",
            rsp);
  endtask

`ifndef ISL_GATE_LEVEL
  // Count the pipeline passes and line parks in one set
  always @(posedge clk) begin
    if (rst_n && watch_set >= 0) begin
      if (dut.fe_op_valid_p1 && (dut.fe_op_addr_p1[SET_W-1:0] == watch_set[SET_W-1:0])) begin
        if (dut.fe_op_kind_p1 == OPK_STASH) watch_stash++;
        if (dut.fe_op_kind_p1 == OPK_SNP_DONE) watch_done++;
      end
      if (dut.tp_pk_valid && (dut.tp_pk_reason == PK_LINE) &&
          (dut.u_tag_pipe.tp_addr_p5[SET_W-1:0] == watch_set[SET_W-1:0]))
        watch_parks++;
    end
  end
`endif

  task automatic watch(input logic [LINE_W-1:0] line);
    watch_set   = line[SET_W-1:0];
    watch_stash = 0;
    watch_done  = 0;
    watch_parks = 0;
  endtask

  // Check the passes a stash took, where the pipeline can be seen
  task automatic check_passes(input string what, input int stashes, input int completions);
`ifndef ISL_GATE_LEVEL
    check(watch_stash == stashes && watch_done == completions, $sformatf(
          "%s: %0d stash passes and %0d completion ops, expected %0d and %0d",
          what,
          watch_stash,
          watch_done,
          stashes,
          completions
          ));
`endif
    watch_set = -1;
  endtask

  // Stashes over held lines, and a back-invalidation that needs no completion op
  task automatic test_stash_recall();
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] lines[P_WAYS];
    logic [LINE_BYTES-1:0] mask;
    int rsp;
    int txid;
    int txids[P_WAYS];
    int data_before;
    int stall_was;
    int free_ways;

    // A full line over S holders takes one pass and recalls both
    line = make_line(21, 7);
    $display("tb_isl_slice: full-line stash over S holders on line %h", line);
    access (0, REQ_READ_SHARED, line, 0, "stash recall owner read", rsp);
    access (1 % P_CORES, REQ_READ_SHARED, line, 1, "stash recall sharer read", rsp);
    settle();
    watch(line);
    stash(line, rand_line(), '1, 0, "full stash over S holders");
    $display(
        "tb_isl_slice: full-line stash over S holders acknowledged %0d cycles after the slice took it",
        stash_latency);
    check(state_of(0, line) == L2_I && state_of(1 % P_CORES, line) == L2_I,
          "full stash over S holders: holders not recalled before the acknowledgment");
    settle();
    check_passes("full stash over S holders", 1, 0);
    access (1 % P_CORES, REQ_READ_SHARED, line, 0, "read after the full stash recall", rsp);

    // A full line over an M holder discards the returned dirty data
    line = make_line(22, 7);
    $display("tb_isl_slice: full-line stash over an M holder on line %h", line);
    access (0, REQ_READ_UNIQUE, line, 0, "stash recall M owner read", rsp);
    modify(0, line);
    settle();
    data_before = snoop_data_sent;
    watch(line);
    stash(line, rand_line(), '1, 0, "full stash over an M holder");
    check(snoop_data_sent == data_before + 1 && state_of(0, line) == L2_I,
          "full stash over an M holder: owner did not answer SnpInv with data");
    settle();
    check_passes("full stash over an M holder", 1, 0);
    access (1 % P_CORES, REQ_READ_SHARED, line, 1, "read after the dirty data was dropped", rsp);

    // A partial line over an M holder merges over the owner's data in a second pass
    line = make_line(23, 7);
    mask = 64'h0000_0000_ffff_0f0f;
    $display("tb_isl_slice: partial stash over an M holder on line %h", line);
    access (0, REQ_READ_UNIQUE, line, 1, "partial stash owner read", rsp);
    modify(0, line);
    settle();
    watch(line);
    stash(line, rand_line(), mask, 0, "partial stash over an M holder");
    settle();
    check_passes("partial stash over an M holder", 2, 1);
    access (1 % P_CORES, REQ_READ_SHARED, line, 0, "read of the merged line", rsp);

    // The owner's WriteBack meets a full stash: the stash bytes win either way
    line = make_line(24, 7);
    $display("tb_isl_slice: full-line stash against the owner's WriteBack on line %h", line);
    access (0, REQ_READ_UNIQUE, line, 0, "WriteBack race owner read", rsp);
    modify(0, line);
    settle();
    fork
      stash(line, rand_line(), '1, 0, "full stash against a WriteBack");
      begin
        @(posedge clk);
        send_req(0, REQ_WRITE_BACK, line, 0, txid);
      end
    join
    wait_req(0, txid, "WriteBack against a full stash");
    check(pend[0][txid].rsp == RSP_WRITE_GO || pend[0][txid].rsp == RSP_WRITE_STALE,
          "WriteBack against a full stash: neither WriteGo nor WriteStale");
    settle();
    access (1 % P_CORES, REQ_READ_SHARED, line, 1, "read after the WriteBack race", rsp);

    // A back-invalidation answered without data frees with no completion op and wakes a read
    // parked on the victim. Snoops are held back so that the read finds the entry open.
    free_ways = P_WAYS - PINNED_WAYS;
    $display("tb_isl_slice: back-invalidation without data in set 26 over %0d ways", free_ways);
    for (int t = 0; t < free_ways; t++) begin
      lines[t] = make_line(26, 40 + t);
      access (0, REQ_READ_SHARED, lines[t], 0, "victim set owner read", rsp);
      access (1 % P_CORES, REQ_READ_SHARED, lines[t], 0, "victim set sharer read", rsp);
      access (1 % P_CORES, REQ_EVICT, lines[t], 0, "victim set sharer evict", rsp);
    end
    settle();
    watch(lines[0]);
    stall_was = stall_pct;
    stall_pct = 100;
    repeat (2) @(posedge clk);
    send_req(0, REQ_READ_SHARED, make_line(26, 40 + free_ways), 0, txid);
    repeat (12) @(posedge clk);
    for (int t = 0; t < free_ways; t++)
      send_req(1 % P_CORES, REQ_READ_SHARED, lines[t], 0, txids[t]);
    repeat (40) @(posedge clk);
    stall_pct = stall_was;
    wait_req(0, txid, "miss evicting a line held in S");
    for (int t = 0; t < free_ways; t++) wait_req(1 % P_CORES, txids[t], "read of a set line");
    settle();
`ifndef ISL_GATE_LEVEL
    check(watch_parks > 0, "back-invalidation: no read parked on the open victim entry");
`endif
    check_passes("back-invalidation without data", 0, 0);
  endtask

`ifndef ISL_GATE_LEVEL
  // Corrected error followed at once by a write (DR8)
  task automatic test_dr8();
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    int rsp;
    int found;
    int set;
    line = make_line(42, 4);
    $display("tb_isl_slice: DR8 corrected read then stash on line %h", line);
    value = rand_line();
    stash(line, value, '1, 0, "DR8 install");
    $display("tb_isl_slice: full-line stash miss acknowledged %0d cycles after the slice took it",
             stash_latency);
    settle();
    found = 0;
    set   = 42 % P_SETS;
    for (int way = 0; way < P_WAYS; way++) begin
      int r;
      r = ((set >> 2) * P_WAYS) + way;
      case (set % 4)
        0: begin
          if (dut.u_data_ctl.gen_bank[0].u_ram.ram_mem[r][511:0] == value) begin
            dut.u_data_ctl.gen_bank[0].u_ram.ram_mem[r][7] ^= 1'b1;
            found++;
          end
        end
        1: begin
          if (dut.u_data_ctl.gen_bank[1].u_ram.ram_mem[r][511:0] == value) begin
            dut.u_data_ctl.gen_bank[1].u_ram.ram_mem[r][7] ^= 1'b1;
            found++;
          end
        end
        2: begin
          if (dut.u_data_ctl.gen_bank[2].u_ram.ram_mem[r][511:0] == value) begin
            dut.u_data_ctl.gen_bank[2].u_ram.ram_mem[r][7] ^= 1'b1;
            found++;
          end
        end
        default: begin
          if (dut.u_data_ctl.gen_bank[3].u_ram.ram_mem[r][511:0] == value) begin
            dut.u_data_ctl.gen_bank[3].u_ram.ram_mem[r][7] ^= 1'b1;
            found++;
          end
        end
      endcase
    end
    check(found == 1, "DR8 line not found in the data array");
    dr8_ran = 1;
    dr8_line = line;
    fork
      access (0, REQ_READ_SHARED, line, 0, "DR8 corrected read", rsp);
      begin
        repeat (12) @(posedge clk);
        stash(line, rand_line(), '1, 0, "DR8 stash after corrected read");
      end
    join
    settle();
    access (1 % P_CORES, REQ_READ_SHARED, line, 1, "DR8 read after scrub and stash", rsp);
  endtask
`endif

  // Wait until a core has pulled a line it was offered
  task automatic wait_pull(input int core, input logic [LINE_W-1:0] line, input string what);
    int start;
    start = cycle;
    while (!l2s_pulled.exists(key(core, line)) && cycle < start + TIMEOUT) @(posedge clk);
    check(l2s_pulled.exists(key(core, line)), $sformatf(
          "%s: core %0d never pulled line %h", what, core, line));
    l2s_pulled.delete(key(core, line));
  endtask

  // Compare the offer pulses with what the core models saw, once the slice is quiet
  task automatic check_offers(input string what);
    int unmade;
    unmade = 0;
    foreach (l2s_expect[k]) unmade += l2s_expect[k];
    check(l2s_cnt_offer == l2s_offers && l2s_cnt_accept == l2s_accepts &&
              l2s_pulls == l2s_accepts && unmade == l2s_cnt_skip, $sformatf(
          "%s: offers %0d counted, %0d seen; accepts %0d counted, %0d made, %0d pulled; skips %0d counted, %0d not offered",
          what,
          l2s_cnt_offer,
          l2s_offers,
          l2s_cnt_accept,
          l2s_accepts,
          l2s_pulls,
          l2s_cnt_skip,
          unmade
          ));
    $display("tb_isl_slice: %s, %0d offers, %0d accepted, %0d declined, %0d skipped", what,
             l2s_offers, l2s_accepts, l2s_declines, l2s_cnt_skip);
  endtask

  // Stash into a named core's L2: a pull, a re-stash over the pulled copy, a decline and a
  // full table
  task automatic test_l2_stash();
    logic [LINE_W-1:0] line;
    int core;
    int skips;
    $display("tb_isl_slice: L2 stash offers and pulls");
    strict = 1;
    core = 2 % P_CORES;
    line = make_line(50, 3);
    stash(line, rand_line(), '1, 0, "L2 stash", core, 3);
    wait_pull(core, line, "L2 stash");
    check(state_of(core, line) == L2_E, "L2 stash: pulled line not held exclusive");

    // Stash the line again while the L2 holds it
    stash(line, rand_line(), '1, 0, "L2 re-stash", core);
    wait_pull(core, line, "L2 re-stash");
    check(state_of(core, line) == L2_E, "L2 re-stash: pulled line not held exclusive");

    // Decline, and the line stays in the LLC alone
    l2s_decline_all = 1;
    line = make_line(50, 4);
    stash(line, rand_line(), '1, 0, "declined L2 stash", 3 % P_CORES);
    settle();
    l2s_decline_all = 0;
    check(state_of(3 % P_CORES, line) == L2_I && l2s_declines == 1,
          "declined L2 stash: line pulled anyway");

    // Hold every answer so the table fills, then skip two offers
    l2s_answer_delay = 300;
    skips = l2s_cnt_skip;
    core = 1 % P_CORES;
    for (int n = 0; n < P_OFFERS + 2; n++)
    stash(make_line(51, n), rand_line(), '1, 0, "L2 stash into a full table", core);
    repeat (10) @(posedge clk);
    check(l2s_cnt_skip - skips == 2, $sformatf(
          "full table: %0d offers skipped, expected 2", l2s_cnt_skip - skips));
    l2s_answer_delay = 0;
    repeat (320) @(posedge clk);
    l2s_pulled.delete();
    settle();
    check_offers("directed L2 stashes");
    l2s_expect.delete();
    l2s_cnt_skip = 0;
  endtask

  // Enable limits of BW_LIMIT_BURST beats at BW_LIMIT_RATE and wait for the slice to adopt them
  task automatic set_limits(input logic [PARTS-1:0] enable);
    int start;
    @(posedge clk);
    cf_bw_en <= enable;
    for (int p = 0; p < PARTS; p++) begin
      cf_bw_rate[p*BW_RATE_W+:BW_RATE_W] <= BW_LIMIT_RATE;
      cf_bw_burst[p*BW_BURST_W+:BW_BURST_W] <= BW_LIMIT_BURST;
    end
    cf_gen <= cf_gen + 1;
    repeat (2) @(posedge clk);
    start = cycle;
    while (tp_gen != cf_gen && cycle < start + TIMEOUT) @(posedge clk);
    check(tp_gen == cf_gen, "limits not adopted");
    repeat (4) @(posedge clk);
  endtask

  // Partition and debit of the charges of each kind of miss
  // At full size the sets used here are fresh, so the stashes fill every unpinned way with a
  // dirty line and each later miss writes a victim. At the proof size the sets are shared, so
  // the checks take the transfers as they come.
  task automatic test_charges();
    localparam FRESH = P_SETS > 92;
    localparam PART_STASH = 5 % PARTS;
    localparam PART_READ = 6 % PARTS;
    localparam PART_PULL = 3 % PARTS;
    localparam PART_FILL = 4 % PARTS;
    localparam PART_CLEAN = 7 % PARTS;
    int ways;
    int rsp;
    int core;
    logic [LINE_W-1:0] pulled;
    logic [PARTS-1:0] limited;
    ways = P_WAYS - PINNED_WAYS;
    $display("tb_isl_slice: memory charges by partition and debit");
    strict = 1;
    limited = '0;
    limited[PART_STASH] = 1'b1;
    limited[PART_READ] = 1'b1;
    limited[PART_PULL] = 1'b1;
    limited[PART_CLEAN] = 1'b1;
    set_limits(limited);

    // Full-line stash misses fill the set and only count
    charge_window();
    for (int t = 0; t < ways; t++)
      stash(make_line(90, 1 + t), rand_line(), '1, 0, "charged stash", -1, PART_STASH);
    check_window("full-line stashes filling a set", PART_STASH, 0);
    if (FRESH) check(win_ar == 0 && win_aw == 0, "full-line stashes into free ways used memory");

    // A partial stash miss reads the line and writes a dirty victim, both only counted
    charge_window();
    stash(make_line(90, 1 + ways), rand_line(), 64'h0000_0000_ffff_ffff, 0, "charged partial stash",
          -1, PART_STASH);
    check_window("partial stash miss", PART_STASH, 0);
    check(win_ar == 1, $sformatf("partial stash miss made %0d reads", win_ar));
    if (FRESH) check(win_aw == 1, "partial stash miss wrote no dirty victim");

    // A core read miss debits its own partition for its read and for the stashed victim
    charge_window();
    access (0, REQ_READ_SHARED, make_line(90, 2 + ways), 0, "charged read miss", rsp, PART_READ);
    check_window("read miss over the stashed lines", PART_READ, 1);
    check(win_ar == 1, $sformatf("read miss made %0d reads", win_ar));
    if (FRESH) check(win_aw == 1 && win_hold[PART_READ], "read miss wrote no dirty victim");

    // A clean read leaves two beats of budget, and a CleanUnique miss after it only counts
    charge_window();
    access (1 % P_CORES, REQ_READ_SHARED, make_line(92, 1), 0, "read before CleanUnique", rsp,
            PART_CLEAN);
    check_window("read miss into a free way", PART_CLEAN, 1);
    if (FRESH) check(win_ar == 1 && win_aw == 0, "read miss into a free way wrote memory");
    charge_window();
    access (1 % P_CORES, REQ_CLEAN_UNIQUE, make_line(92, 2), 0, "charged CleanUnique miss", rsp,
            PART_CLEAN);
    check_window("CleanUnique miss", PART_CLEAN, 0);
    check(win_ar == 1, $sformatf("CleanUnique miss made %0d reads", win_ar));

    // A pull that misses after its line was evicted only counts, in the stash's partition
    core = 2 % P_CORES;
    pulled = make_line(91, 1);
    l2s_answer_delay = 2 * TIMEOUT / 3;
    stash(pulled, rand_line(), '1, 0, "stash offered for a late pull", core, PART_PULL);
    charge_window();
    for (int t = 0; t < 2 * ways; t++)
      stash(make_line(91, 2 + t), rand_line(), '1, 0, "stash that evicts the offered line", -1,
            PART_FILL);
    l2s_answer_delay = 0;
    check_window("stashes evicting an offered line", PART_FILL, 0);
    charge_window();
    wait_pull(core, pulled, "late pull");
    check_window("pull miss", PART_PULL, 0);
    if (FRESH) check(win_ar == 1 && win_aw == 1, "late pull did not miss over a dirty victim");
    set_limits('0);
  endtask

  // Count prefetch events, memory reads by line, and fills cancelled from the install buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      ib_pf_hist <= '0;
    end else begin
      pf_drops += int'(sl_pf_drop);
      pf_reads += int'(sl_pf_read);
      pf_lates += int'(sl_pf_late);
      if (m_arvalid && m_arready) begin
        ar_last_line = m_araddr[P_PA-1:6];
        ar_last_beat = m_araddr[5];
        if (ar_count.exists(ar_last_line)) ar_count[ar_last_line]++;
        else ar_count[ar_last_line] = 1;
      end
`ifndef ISL_GATE_LEVEL
      ib_pf_hist <= {ib_pf_hist[1:0], dut.u_tag_pipe.tp_valid_p2 && dut.ms_lk_ib_hit_p2 &&
          dut.ms_lk_ib_pf_p2};
      if (dut.tp_pf_drop) pf_reason_seen[dut.tp_pf_drop_reason]++;
      if (dut.tp_ms_cancel_valid) begin
        pf_cancels++;
        if (ib_pf_hist[2]) pf_ib_cancels++;
      end
`endif
    end
  end

  function automatic int reads_of(input logic [LINE_W-1:0] line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  // Hand one prefetch to the queue, offered only while it has room
  task automatic prefetch(input logic [LINE_W-1:0] line, input int part = 0);
    int start;
    @(posedge clk);
    start = cycle;
    while (!fe_pq_ready && cycle < start + TIMEOUT) @(posedge clk);
    check(fe_pq_ready, "prefetch queue never had room");
    pf_pq_valid <= 1;
    pf_pq_addr  <= line;
    pf_pq_part  <= part;
    @(posedge clk);
    pf_pq_valid <= 0;
    pf_pushed++;
  endtask

  // Wait for the memory read of a line
  task automatic wait_read(input logic [LINE_W-1:0] line, input int count, input string what);
    int start;
    start = cycle;
    while (reads_of(line) < count && cycle < start + TIMEOUT) @(posedge clk);
    check(reads_of(line) == count, $sformatf(
          "%s: line %h read %0d times from memory, expected %0d", what, line, reads_of(line), count));
  endtask

  // Check the prefetch counts against the testbench's own tally
  task automatic check_pf_counts(input string what, input int drops, input int reads,
                                 input int lates);
    settle();
    check(pf_drops == drops && pf_reads == reads && pf_lates == lates, $sformatf(
          "%s: %0d drops, %0d prefetch reads, %0d late reads, expected %0d, %0d and %0d",
          what,
          pf_drops,
          pf_reads,
          pf_lates,
          drops,
          reads,
          lates
          ));
  endtask

  // Give up every private copy, so that no way has a holder
  task automatic drop_private_copies();
    logic [KEY_W-1:0] held[$];
    int rsp;
    foreach (l2_state[k]) if (l2_state[k] != L2_I) held.push_back(k);
    foreach (held[h]) begin
      int core;
      logic [LINE_W-1:0] line;
      core = int'(held[h][KEY_W-1-:CORE_W]);
      line = held[h][LINE_W-1:0];
      if (state_of(core, line) == L2_M) access (core, REQ_WRITE_BACK, line, 0, "writeback", rsp);
      else if (state_of(core, line) != L2_I) access (core, REQ_EVICT, line, 0, "evict", rsp);
    end
    settle();
  endtask

  // Stream prefetches: issue, drops, merges, parks and stashes over a prefetch fill
  task automatic test_prefetch();
    localparam PART_PF = 6 % PARTS;
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    int drops;
    int reads;
    int lates;
    int rsp;
    int txid;
    int start;
    bit retry;
    logic [P_WAYS-1:0] ways;
    int miss_txid[P_MSHRS];
    $display("tb_isl_slice: prefetches");
    strict = 1;
    pf_pushed = 0;
    pf_drops = 0;
    pf_reads = 0;
    pf_lates = 0;
    pf_cancels = 0;
    pf_ib_cancels = 0;
    drops = 0;
    reads = 0;
    lates = 0;
    for (int d = 0; d < 8; d++) pf_reason_seen[d] = 0;
    drop_private_copies();

    // A prefetch misses, reads the line from beat 0, debits its partition and installs it clean
    line = make_line(40 % P_SETS, 316);
    set_limits(PARTS'(1) << PART_PF);
    charge_window();
    prefetch(line, PART_PF);
    wait_read(line, 1, "prefetch miss");
    check(ar_last_beat == 0, "prefetch fill does not start at beat 0");
    reads++;
    check_window("prefetch fill", PART_PF, 1);
    check_pf_counts("prefetch miss", drops, reads, lates);
    access (0, REQ_READ_SHARED, line, 1, "read of a prefetched line", rsp);
    check(reads_of(line) == 1, "read of a prefetched line went to memory");
    check_pf_counts("read hit on a prefetched line", drops, reads, lates);
    set_limits('0);

    // A prefetch of a line in the cache is dropped
    prefetch(line, PART_PF);
    drops++;
    check_pf_counts("prefetch hit", drops, reads, lates);
    check(reads_of(line) == 1, "prefetch hit read memory");

    // A prefetch of a line with a fill open is dropped, and a ReadShared merges before beat 0
    line = make_line(41 % P_SETS, 332);
    u_mem.r_hold = 1;
    prefetch(line);
    wait_read(line, 1, "held prefetch fill");
    reads++;
    prefetch(line);
    drops++;
    check_pf_counts("prefetch of a line with a fill open", drops, reads, lates);
    // Every target of a merged fill gets S, which the grant model does not know
    strict = 0;
    send_req(1 % P_CORES, REQ_READ_SHARED, line, 0, txid);
    repeat (30) @(posedge clk);
    lates++;
    check_pf_counts("read merged into a prefetch fill", drops, reads, lates);
    check(!pend[1%P_CORES][txid].done, "merged read answered while the fill was held");
    u_mem.r_hold = 0;
    wait_req(1 % P_CORES, txid, "read merged into a prefetch fill");
    check(pend[1%P_CORES][txid].grant == GNT_S, "merged read not granted S");
    strict = 1;
    check(reads_of(line) == 1, "merged read went to memory");

    // The merged reader is a holder, so a ReadUnique of another core must invalidate it
    access (2 % P_CORES, REQ_READ_UNIQUE, line, 0, "ReadUnique after a merged prefetch", rsp);
    check(state_of(1 % P_CORES, line) == L2_I, "merged reader kept its copy under a ReadUnique");
    modify(2 % P_CORES, line);
    access (2 % P_CORES, REQ_WRITE_BACK, line, 0, "writeback after a merged prefetch", rsp);
    settle();

    // A ReadShared after the first fill beat parks, counts once, and replays as a hit
    line = make_line(42 % P_SETS, 348);
    u_mem.r_hold = 1;
    prefetch(line);
    wait_read(line, 1, "prefetch fill held before its first beat");
    reads++;
    u_mem.r_hold = 0;
    start = cycle;
    while (!m_rvalid && cycle < start + TIMEOUT) @(posedge clk);
    u_mem.r_hold = 1;
    while (!(m_rvalid && m_rready) && cycle < start + TIMEOUT) @(posedge clk);
    repeat (3) @(posedge clk);
    send_req(3 % P_CORES, REQ_READ_SHARED, line, 0, txid);
    repeat (30) @(posedge clk);
    lates++;
    check_pf_counts("read after the first beat of a prefetch fill", drops, reads, lates);
    check(!pend[3%P_CORES][txid].done, "read after the first beat answered before the fill ended");
    u_mem.r_hold = 0;
    wait_req(3 % P_CORES, txid, "read parked behind a prefetch fill");
    check(pend[3%P_CORES][txid].grant == GNT_E, "replayed read not granted E as a lone hit");
    check(reads_of(line) == 1, "parked read went to memory");
    check_pf_counts("replay of the parked read", drops, reads, lates);

    // A full-line stash takes the way of an untargeted prefetch fill in its own pass
    line = make_line(43 % P_SETS, 364);
    u_mem.r_hold = 1;
    prefetch(line);
    wait_read(line, 1, "prefetch fill under a stash");
    reads++;
    value = rand_line();
    start = pf_cancels;
    stash(line, value, '1, 0, "full-line stash over a held prefetch fill");
`ifndef ISL_GATE_LEVEL
    check(pf_cancels == start + 1, "stash over a prefetch fill cancelled no fill");
`endif
    u_mem.r_hold = 0;
    settle();
    access (0, REQ_READ_SHARED, line, 0, "read after a stash over a prefetch", rsp);
    check(reads_of(line) == 1, "read after a stash over a prefetch went to memory");
    check_pf_counts("stash over a prefetch fill", drops, reads, lates);

    // A partial stash over a prefetch fill parks until the fill ends
    line = make_line(44 % P_SETS, 380);
    u_mem.r_hold = 1;
    prefetch(line);
    wait_read(line, 1, "prefetch fill under a partial stash");
    reads++;
    txid = stash_tag_next;
    fork
      begin
        repeat (40) @(posedge clk);
        check(!stash_acked.exists(txid), "partial stash over a held prefetch fill did not park");
        u_mem.r_hold = 0;
      end
      stash(line, rand_line(), 64'h0000_0000_ffff_0000, 0, "partial stash over a prefetch fill");
    join
    check(reads_of(line) == 1, "partial stash over a prefetch read memory again");
    access (1 % P_CORES, REQ_READ_SHARED, line, 1, "read after a partial stash over a prefetch",
            rsp);
    check_pf_counts("partial stash over a prefetch fill", drops, reads, lates);

    // A full-line stash meets prefetch fills at each point around their last beat
    // The first beat is let through, then the last is released a few cycles before or after
    // the stash is handed over.
    for (int k = -4; k < 8; k++) begin
      line = make_line((45 + k + 4) % P_SETS, 396 + k + 4);
      u_mem.r_hold = 1;
      prefetch(line);
      wait_read(line, 1, "prefetch fill before a late stash");
      reads++;
      u_mem.r_hold = 0;
      start = cycle;
      while (!m_rvalid && cycle < start + TIMEOUT) @(posedge clk);
      u_mem.r_hold = 1;
      while (!(m_rvalid && m_rready) && cycle < start + TIMEOUT) @(posedge clk);
      if (k < 0) begin
        u_mem.r_hold = 0;
        repeat (-k) @(posedge clk);
      end
      fork
        begin
          repeat (k) @(posedge clk);
          u_mem.r_hold = 0;
        end
        stash(line, rand_line(), '1, 0, "full-line stash around the last fill beat");
      join
      access ((k + 5) % P_CORES, REQ_READ_SHARED, line, 0, "read after a late stash", rsp);
      check(reads_of(line) == 1, "read after a late stash went to memory");

      // Leave no holder, so that the next prefetch into the set finds a victim
      access ((k + 5) % P_CORES, REQ_EVICT, line, 0, "evict after a late stash", rsp);
    end
    check_pf_counts("stashes around the last fill beat", drops, reads, lates);
`ifndef ISL_GATE_LEVEL
    $display("tb_isl_slice: %0d fills cancelled by stashes, %0d of them in the install buffer",
             pf_cancels, pf_ib_cancels);
    check(pf_ib_cancels > 0, "no stash met a prefetch fill in the install buffer");
`endif

    // A prefetch is dropped while a maintenance op waits or runs
    line = make_line(60 % P_SETS, 412);
    fork
      maint(MNT_CLEAN, 60 % P_SETS, 0, 1, retry, ways);
      begin
        repeat (2) @(posedge clk);
        prefetch(line);
      end
    join
    drops++;
    check_pf_counts("prefetch during a maintenance op", drops, reads, lates);
    check(reads_of(line) == 0, "prefetch during a maintenance op read memory");

    // A prefetch in a gap of more than 7 cycles between two ops of one operation is dropped
    line = make_line(62 % P_SETS, 436);
    mt_hold = 1;
    maint(MNT_CLEAN, 62 % P_SETS, 0, 1, retry, ways);
    repeat (12) @(posedge clk);
    prefetch(line);
    repeat (12) @(posedge clk);
    maint(MNT_CLEAN, 63 % P_SETS, 0, 1, retry, ways);
    mt_hold = 0;
    mt_slice_busy <= 0;
    drops++;
    check_pf_counts("prefetch in a long gap between maintenance ops", drops, reads, lates);
    check(reads_of(line) == 0, "prefetch in a long gap between maintenance ops read memory");

    // Once the engine is no longer busy, the same line is prefetched
    prefetch(line);
    wait_read(line, 1, "prefetch after a maintenance operation");
    reads++;
    check_pf_counts("prefetch after a maintenance operation", drops, reads, lates);

    // A prefetch behind a parked request is dropped
    line = make_line(61 % P_SETS, 428);
    u_mem.r_hold = 1;
    send_req(4 % P_CORES, REQ_READ_SHARED, line, 0, txid);
    wait_read(line, 1, "demand miss");
    send_req(5 % P_CORES, REQ_READ_UNIQUE, line, 0, start);
    repeat (20) @(posedge clk);
    prefetch(line);
    drops++;
    check_pf_counts("prefetch behind a parked request", drops, reads, lates);
    u_mem.r_hold = 0;
    wait_req(4 % P_CORES, txid, "demand miss before a parked request");
    wait_req(5 % P_CORES, start, "ReadUnique parked behind a demand miss");
    check(reads_of(line) == 1, "prefetch behind a parked request read memory");

    // A prefetch of a held partition is dropped
    set_limits(PARTS'(1) << PART_PF);
    line = make_line(62 % P_SETS, 444);
    access (0, REQ_READ_SHARED, make_line(62 % P_SETS, 301), 0, "debiting read", rsp, PART_PF);
    access (0, REQ_READ_SHARED, make_line(62 % P_SETS, 302), 0, "debiting read", rsp, PART_PF);
    check(bw_hold[PART_PF], "two debiting reads left the partition unheld");
    prefetch(line, PART_PF);
    drops++;
    check_pf_counts("prefetch of a held partition", drops, reads, lates);
    check(reads_of(line) == 0, "prefetch of a held partition read memory");
    set_limits('0);

    // A prefetch that finds every MSHR held by demand misses is dropped, not parked
    u_mem.r_hold = 1;
    for (int m = 0; m < P_MSHRS; m++) begin
      int core;
      int t;
      core = (m / 8) % P_CORES;
      send_req(core, REQ_READ_SHARED, make_line((70 + m) % P_SETS, 480 + m), 0, t);
      miss_txid[m] = t;
    end
    start = cycle;
    while (u_mem.reads.size() < P_MSHRS && cycle < start + TIMEOUT) @(posedge clk);
    check(u_mem.reads.size() == P_MSHRS, "demand misses did not take every MSHR");
    repeat (70) @(posedge clk);
    line = make_line(69 % P_SETS, 496);
    prefetch(line);
    drops++;
    check_pf_counts("prefetch with every MSHR held", drops, reads, lates);
    u_mem.r_hold = 0;
    for (int m = 0; m < P_MSHRS; m++) begin
      wait_req((m / 8) % P_CORES, miss_txid[m], "demand miss holding an MSHR");
      access ((m / 8) % P_CORES, REQ_EVICT, make_line((70 + m) % P_SETS, 480 + m), 0,
              "evict after a demand miss", rsp);
    end
    check(reads_of(line) == 0, "prefetch with every MSHR held read memory");

    // A prefetch whose only way has a holder is dropped, since it never back-invalidates
    @(posedge clk);
    cf_masks[PART_PF*P_WAYS+:P_WAYS] <= 1;
    cf_gen <= cf_gen + 1;
    repeat (2) @(posedge clk);
    start = cycle;
    while (tp_gen != cf_gen && cycle < start + TIMEOUT) @(posedge clk);
    line = make_line(68 % P_SETS, 497);
    access (0, REQ_READ_SHARED, make_line(68 % P_SETS, 498), 0, "read into the only way", rsp,
            PART_PF);
    prefetch(line, PART_PF);
    drops++;
    check_pf_counts("prefetch whose only way has a holder", drops, reads, lates);
    check(reads_of(line) == 0 && state_of(0, make_line(68 % P_SETS, 498)) != L2_I,
          "prefetch evicted a line with a holder");
    @(posedge clk);
    cf_masks[PART_PF*P_WAYS+:P_WAYS] <= ~cf_pinned;
    cf_gen <= cf_gen + 1;
    repeat (2) @(posedge clk);
    while (tp_gen != cf_gen && cycle < start + 2 * TIMEOUT) @(posedge clk);

    // Every prefetch handed to the slice was either dropped or read memory
    check(pf_pushed == pf_drops + pf_reads, $sformatf(
          "%0d prefetches handed over, %0d dropped, %0d read memory", pf_pushed, pf_drops, pf_reads
          ));
    $display("tb_isl_slice: %0d prefetches, %0d dropped, %0d read memory, %0d late reads",
             pf_pushed, pf_drops, pf_reads, pf_lates);
`ifndef ISL_GATE_LEVEL
    // The tag pipeline drops one prefetch for each reason reached here, the front end the others
    check(pf_reason_seen[PFD_HIT] == 1 && pf_reason_seen[PFD_BUSY] == 1 &&
          pf_reason_seen[PFD_HELD] == 1 && pf_reason_seen[PFD_MSHR] == 1 &&
          pf_reason_seen[PFD_WAY] == 1 && pf_reason_seen[PFD_WIN] == 0 &&
          pf_reason_seen[PFD_WB] == 0, $sformatf(
          "tag pipeline drops by reason %0d %0d %0d %0d %0d %0d %0d %0d", pf_reason_seen[0],
          pf_reason_seen[1], pf_reason_seen[2], pf_reason_seen[3], pf_reason_seen[4],
          pf_reason_seen[5], pf_reason_seen[6], pf_reason_seen[7]));
`endif
  endtask

  // Send SRSP messages that no unit owes, one at a time, and check each is logged
  task automatic test_stray_srsp();
    logic [HOME_LOCAL_W-1:0] home;
    logic [SRSP_OP_W-1:0] op;
    int core;
    $display("tb_isl_slice: SRSP messages that nothing owes");
    for (int n = 0; n < 4; n++) begin
      core = (n + 1) % P_CORES;
      case (n)
        0: begin
          op   = SRSP_COMP_ACK;
          home = {HOME_SNOOP, 6'd1};
        end
        1: begin
          op   = SRSP_ACK;
          home = {HOME_GRANT, 6'd2};
        end
        2: begin
          op   = 3'd6;
          home = {HOME_SNOOP, 6'd0};
        end
        default: begin
          op   = SRSP_STASH_ACCEPT;
          home = {HOME_SNOOP, 6'd0};
        end
      endcase
      proto_seen.delete();
      sr_q[core].push_back('{core: core, op: op, home: home, txid: 3, due: cycle + 1});
      proto_sent++;
      repeat (12) @(posedge clk);
      check(proto_seen.size() == 1 && proto_seen[0] == {3'(core), op, 1'b0, 1'b1, home}, $sformatf(
            "stray SRSP op %0d home %h from core %0d: %0d events, first info %h",
            op,
            home,
            core,
            proto_seen.size(),
            (proto_seen.size() != 0) ? proto_seen[0] : 16'h0
            ));
    end
  endtask

  // Send stray messages from two cores in one cycle, or one beat, and check the single event
  task automatic stray_pair(input logic [SRSP_OP_W-1:0] op, input logic [HOME_LOCAL_W-1:0] home,
                            input bit beat, input int more, input string what);
    int low;
    int high;
    logic [15:0] want;
    low  = 0;
    high = P_CORES - 1;
    proto_seen.delete();
    proto_more.delete();
    if (beat) begin
      wd_q.push_back('{core: high, home: home, beat: 1'b0, data: '0, due: cycle + 1});
      proto_sent++;
      want = {3'(high), 3'd0, 1'b1, 1'b0, home};
    end else begin
      sr_q[high].push_back('{core: high, op: op, home: home, txid: 1, due: cycle + 1});
      sr_q[low].push_back('{core: low, op: op, home: home, txid: 2, due: cycle + 1});
      proto_sent += 2;
      want = {3'(low), op, 1'b0, 1'b1, home};
    end
    repeat (12) @(posedge clk);
    check(proto_seen.size() == 1 && proto_seen[0] == want && proto_more[0] == more, $sformatf(
          "%s: %0d events, first info %h count %0d, expected info %h count %0d",
          what,
          proto_seen.size(),
          (proto_seen.size() != 0) ? proto_seen[0] : 16'h0,
          (proto_more.size() != 0) ? proto_more[0] : 0,
          want,
          more
          ));
  endtask

  // Stray messages of two cores that different units find in one cycle: the lower core is logged
  task automatic stray_mixed(input logic [SRSP_OP_W-1:0] low_op,
                             input logic [HOME_LOCAL_W-1:0] low_home,
                             input logic [SRSP_OP_W-1:0] high_op,
                             input logic [HOME_LOCAL_W-1:0] high_home, input string what);
    logic [15:0] want;
    proto_seen.delete();
    proto_more.delete();
    sr_q[P_CORES-1].push_back('{core: P_CORES - 1, op: high_op, home: high_home, txid: 1,
                                due: cycle + 1});
    sr_q[0].push_back('{core: 0, op: low_op, home: low_home, txid: 2, due: cycle + 1});
    proto_sent += 2;
    want = {3'd0, low_op, 1'b0, 1'b1, low_home};
    repeat (12) @(posedge clk);
    check(proto_seen.size() == 1 && proto_seen[0] == want && proto_more[0] == 1, $sformatf(
          "%s: %0d events, first info %h count %0d, expected info %h count 1",
          what,
          proto_seen.size(),
          (proto_seen.size() != 0) ? proto_seen[0] : 16'h0,
          (proto_more.size() != 0) ? proto_more[0] : 0,
          want
          ));
  endtask

  task automatic test_stray_several();
    $display("tb_isl_slice: stray messages of two cores in one cycle, and stray WDAT beats");
    stray_pair(SRSP_COMP_ACK, {HOME_GRANT, 6'h3F}, 1'b0, 1, "two stray CompAcks");
    stray_pair(SRSP_ACK, {HOME_SNOOP, 6'h3F}, 1'b0, 1, "two stray snoop answers");
    stray_pair(SRSP_STASH_DECLINE, {HOME_SNOOP, 6'h3F}, 1'b0, 1, "two stray offer answers");
    stray_pair(SRSP_ACK, {HOME_RANGE, 6'h01}, 1'b0, 1, "two stray range answers");
    stray_pair(3'd0, {HOME_GRANT, 6'h05}, 1'b1, 0, "WDAT beat with a grant home");
    stray_pair(3'd0, {HOME_RANGE, 6'h21}, 1'b1, 0, "WDAT beat with a range home");
    stray_mixed(SRSP_COMP_ACK, {HOME_GRANT, 6'h3F}, SRSP_ACK, {HOME_SNOOP, 6'h3F},
                "CompAck below a snoop answer");
    stray_mixed(SRSP_ACK, {HOME_SNOOP, 6'h3F}, SRSP_COMP_ACK, {HOME_GRANT, 6'h3F},
                "snoop answer below a CompAck");
    stray_mixed(SRSP_STASH_DECLINE, {HOME_SNOOP, 6'h3F}, SRSP_COMP_ACK, {HOME_GRANT, 6'h3F},
                "offer answer below a CompAck");
    stray_mixed(SRSP_ACK, {HOME_RANGE, 6'h01}, SRSP_STASH_ACCEPT, {HOME_SNOOP, 6'h3F},
                "range answer below an offer answer");
  endtask

  // Random traffic from every core at once over two sets
  // Each core runs several workers, each on a line that no other worker of
  // that core is using, so a core has up to WORKERS requests outstanding.
  task automatic core_worker(input int core, input int count);
    for (int n = 0; n < count && fails < 20; n++) begin
      int txid;
      int pick;
      int state;
      logic [LINE_W-1:0] line;
      line = make_line(60 + $urandom_range(1), 20 + $urandom_range(P_WAYS + 3));
      if (line_in_use.exists(key(core, line))) begin
        @(posedge clk);
        continue;
      end
      line_in_use[key(core, line)] = 1;
      state = state_of(core, line);
      pick = $urandom_range(9);
      if (state == L2_E && pick < 5) begin
        modify(core, line);
        repeat ($urandom_range(1, 4)) @(posedge clk);
        line_in_use.delete(key(core, line));
        continue;
      end
      if (state == L2_I) begin
        send_req(core, (pick < 7) ? REQ_READ_SHARED : REQ_READ_UNIQUE, line, $urandom, txid,
                 core % PARTS);
      end else if (state == L2_S) begin
        send_req(core, (pick < 5) ? REQ_EVICT : REQ_CLEAN_UNIQUE, line, 0, txid, core % PARTS);
      end else if (state == L2_M) begin
        send_req(core, REQ_WRITE_BACK, line, 0, txid, core % PARTS);
      end else begin
        send_req(core, REQ_EVICT, line, 0, txid, core % PARTS);
      end
      if (txid >= 0) wait_req(core, txid, "random request");
      line_in_use.delete(key(core, line));
    end
  endtask

  task automatic core_thread(input int core, input int count);
    for (int w = 0; w < WORKERS; w++) begin
      fork
        core_worker(core, count / WORKERS);
      join_none
    end
    wait fork;
  endtask

  task automatic stash_thread(input int count);
    for (int n = 0; n < count && fails < 20; n++) begin
      logic [LINE_W-1:0] line;
      logic [LINE_BYTES-1:0] mask;
      line = make_line(60 + $urandom_range(1), 20 + $urandom_range(P_WAYS + 3));
      mask = ($urandom_range(1) == 0) ? '1 : {$urandom, $urandom};
      stash(line, rand_line(), mask, $urandom_range(3) == 0, "random stash",
            ($urandom_range(1) == 0) ? $urandom_range(P_CORES - 1) : -1, $urandom_range(PARTS - 1));
      random_stashes++;
      repeat ($urandom_range(1, 30)) @(posedge clk);
    end
  endtask

  task automatic test_random();
    $display("tb_isl_slice: %0d random requests per core with stashes", RANDOM_OPS / P_CORES);
    strict = 0;
    for (int c = 0; c < P_CORES; c++) begin
      fork
        automatic int core = c;
        core_thread(core, RANDOM_OPS / P_CORES);
      join_none
    end
    fork
      stash_thread(RANDOM_OPS / 8);
    join_none
    wait fork;
    settle();
    check_offers("random traffic");
  endtask

  // Reset in the middle of traffic, then serve a request presented at once
  task automatic test_reset();
    int txid;
    $display("tb_isl_slice: reset during random traffic");
    strict = 0;
    fork
      begin
        for (int c = 0; c < P_CORES; c++) begin
          fork
            automatic int core = c;
            core_thread(core, 1000);
          join_none
        end
        wait fork;
      end
      repeat (300) @(posedge clk);
    join_any
    disable fork;
    rst_n <= 0;
    @(posedge clk);
    check(!xb_rq_ready && !st_sw_ready, "ports accept transfers in reset");

    // Forget every private copy and all state the slice lost
    for (int c = 0; c < P_CORES; c++) begin
      for (int t = 0; t < (1 << TXID_W); t++) pend[c][t] = '{default: 0};
      sr_q[c].delete();
    end
    l2_state.delete();
    l2_data.delete();
    ack_owed.delete();
    ref_line.delete();
    pinned_line.delete();
    rq_q.delete();
    wd_q.delete();
    l2s_expect.delete();
    l2s_hint.delete();
    l2s_pulled.delete();
    line_in_use.delete();
    repeat (4) @(posedge clk);
    strict = 1;
    send_req(0, REQ_READ_SHARED, make_line(7, 9), 1, txid);
    rst_n <= 1;
    wait_req(0, txid, "request presented as reset ends");
    check(pend[0][txid].grant == GNT_E, "first request after reset not granted E");
  endtask

  initial begin
    passes = 0;
    fails = 0;
    cycle = 0;
    stash_tag_next = 0;
    snoops_seen = 0;
    snoop_data_sent = 0;
    snoop_data_delay = 0;
    stall_pct = STALL_PCT;
    strict = 1;
    dr8_ran = 0;
    late_reads = 0;
    r_first_cycle = 0;
    r_in_burst = 0;
    random_stashes = 0;
    watch_set = -1;
    l2s_offers = 0;
    l2s_accepts = 0;
    l2s_declines = 0;
    l2s_pulls = 0;
    l2s_cnt_offer = 0;
    l2s_cnt_accept = 0;
    l2s_cnt_skip = 0;
    l2s_answer_delay = 0;
    l2s_decline_all = 0;
    proto_sent = 0;
    bw_cycle = 0;
    port_beats = 0;
    mon_beats = 0;
    lost_beats = 0;
    port_d1 = 0;
    port_d2 = 0;
    mon_checks = 0;
    for (int k = 0; k < 8; k++) begin
      err_events[k] = 0;
      rsp_count[k]  = 0;
    end
    for (int c = 0; c < P_CORES; c++)
    for (int t = 0; t < (1 << TXID_W); t++) pend[c][t] = '{default: 0};
    xb_rq_valid = 0;
    xb_rq_core = 0;
    xb_rq_op = 0;
    xb_rq_addr = 0;
    xb_rq_beat = 0;
    xb_rq_txid = 0;
    xb_rq_part = 0;
    xb_sr_valid = 0;
    xb_sr_op = 0;
    xb_sr_home = 0;
    xb_sr_txid = 0;
    xb_wd_valid = 0;
    xb_wd_core = 0;
    xb_wd_home = 0;
    xb_wd_beat = 0;
    xb_wd_last = 0;
    xb_wd_poison = 0;
    xb_wd_data = 0;
    st_sw_valid = 0;
    st_sw_addr = 0;
    st_sw_data = 0;
    st_sw_mask = 0;
    st_sw_pin = 0;
    st_sw_part = 0;
    st_sw_tag = 0;
    pf_pq_valid = 0;
    pf_pq_addr = 0;
    pf_pq_part = 0;
    cf_gen = 1;
    cf_masks = '1;
    cf_pinned = 0;
    for (int w = 0; w < PINNED_WAYS; w++) cf_pinned[P_WAYS-1-w] = 1'b1;
    for (int p = 0; p < PARTS; p++)
    for (int w = 0; w < PINNED_WAYS; w++) cf_masks[p*P_WAYS+P_WAYS-1-w] = 1'b0;
    cf_win_base = 0;
    cf_win_limit = 0;
    cf_win_en = 0;
    cf_bw_en = 0;
    cf_bw_rate = 0;
    cf_bw_burst = 0;
    mt_slice_busy = 0;
    mt_hold = 0;
    mt_op_valid = 0;
    mt_op = 0;
    mt_set = 0;
    mt_way = 0;
    mt_by_range = 0;
    mt_base = 0;
    mt_limit = 0;
    mt_open_go = 0;
    mt_sweep_done = 0;
    rd_stall = 0;
    snp_stall = 0;

    $display("tb_isl_slice: reset");
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (P_SETS * 2 + 20) @(posedge clk);
    check(tp_gen == cf_gen, "configuration generation not adopted");

    test_basic();
    if (fails == 0) test_dr3();
    if (fails == 0) test_dr1();
    if (fails == 0) test_dr2();
`ifdef ISL_GATE_LEVEL
    $display("tb_isl_slice: DR8 skipped, because it flips a bit inside the RTL data array");
`else
    if (fails == 0) test_dr8();
`endif
    if (fails == 0) test_maint();
    if (fails == 0) test_stash_recall();
    if (fails == 0) test_l2_stash();
    if (fails == 0) test_charges();
    if (fails == 0) test_prefetch();
    if (fails == 0) test_stray_srsp();
    if (fails == 0) test_stray_several();
    if (fails == 0) test_random();
    if (fails == 0) test_reset();
    if (fails == 0) test_basic();
    settle();

    $display(
        "tb_isl_slice: responses data %0d grant %0d writego %0d stale %0d evictack %0d error %0d",
        rsp_count[RSP_DATA], rsp_count[RSP_GRANT], rsp_count[RSP_WRITE_GO],
        rsp_count[RSP_WRITE_STALE], rsp_count[RSP_EVICT_ACK], rsp_count[RSP_ERROR]);
    $display("tb_isl_slice: error events by kind %0d %0d %0d %0d %0d %0d %0d %0d", err_events[0],
             err_events[1], err_events[2], err_events[3], err_events[4], err_events[5],
             err_events[6], err_events[7]);
    check(err_events[ERR_PROTO] == proto_sent, $sformatf(
          "%0d protocol error events, %0d stray messages sent", err_events[ERR_PROTO], proto_sent));
    check(err_events[ERR_CORR] == dr8_ran, $sformatf(
          "%0d corrected-error events, expected %0d", err_events[ERR_CORR], dr8_ran));
    if (dr8_ran) begin
      check(corr_addr == dr8_line, $sformatf(
            "corrected-error event names line %h, expected %h", corr_addr, dr8_line));
    end
    check(u_mem.errors == 0, $sformatf("%0d memory protocol errors", u_mem.errors));
    check(mon_beats == port_beats - lost_beats, $sformatf(
          "monitors counted %0d beats, memory port moved %0d, %0d cut off by reset",
          mon_beats,
          port_beats,
          lost_beats
          ));
    $display(
        "tb_isl_slice: %0d beats at the memory port, %0d in the monitors, %0d cut off by reset",
        port_beats, mon_beats, lost_beats);
    $display("tb_isl_slice: %0d cycles of monitor pulses matched to handshakes", mon_checks);
`ifdef ISL_GATE_LEVEL
    check(gate_unknown == 0, $sformatf("%0d cycles with a control output unknown", gate_unknown));
`endif
    $display("tb_isl_slice: %0d random stashes, %0d reads served just before a stash",
             random_stashes, late_reads);
    $display("tb_isl_slice: %0d snoops, %0d with data, %0d memory reads, %0d memory writes",
             snoops_seen, snoop_data_sent, u_mem.reads_done, u_mem.writes_done);
    if (fails == 0) $display("TEST PASSED");
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "tb_isl_slice failed");
    $finish;
  end

endmodule
