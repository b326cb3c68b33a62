// Slice front end

module isl_slice_fe (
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
    xb_rq_pull,
    st_sw_valid,
    st_sw_ready,
    st_sw_addr,
    st_sw_data,
    st_sw_mask,
    st_sw_pin,
    st_sw_part,
    st_sw_tag,
    mt_slice_busy,
    mt_op_valid,
    fe_mt_ready,
    mt_op,
    mt_set,
    mt_way,
    mt_by_range,
    mt_base,
    mt_limit,
    ms_in_valid,
    fe_in_ready,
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
    fe_cp_ready,
    sn_cp_addr,
    sn_cp_op,
    sn_cp_tgt,
    sn_cp_hasdata,
    sn_cp_data,
    sn_cp_poison,
    sn_sa_wait,
    wb_wd_valid,
    fe_wd_ready,
    wb_wd_addr,
    wb_wd_core,
    wb_wd_data,
    wb_wd_poison,
    dc_sc_valid,
    fe_sc_ready,
    dc_sc_addr,
    dc_sc_data,
    dc_sc_poison,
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
    rs_room,
    fe_rs_resv,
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
    fe_pq_ready,
    pf_pq_addr,
    pf_pq_part,
    ms_pf_open,
    tp_pf_alloc,
    tp_ms_cancel_valid,
    fe_op_pf_p1,
    fe_pf_drop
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
  parameter P_PF_QUEUE = 4;
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  // Response room count width
  localparam ROOM_W = 6;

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
  input wire xb_rq_pull;

  // Stash line writes
  input wire st_sw_valid;
  output wire st_sw_ready;
  input wire [LINE_W-1:0] st_sw_addr;
  input wire [LINE_BITS-1:0] st_sw_data;
  input wire [LINE_BYTES-1:0] st_sw_mask;
  input wire st_sw_pin;
  input wire [PART_W-1:0] st_sw_part;
  input wire [STASH_TAG_W-1:0] st_sw_tag;

  // Maintenance operations
  input wire mt_slice_busy;
  input wire mt_op_valid;
  output wire fe_mt_ready;
  input wire [MNT_OP_W-1:0] mt_op;
  input wire [SET_W-1:0] mt_set;
  input wire [WAY_W-1:0] mt_way;
  input wire mt_by_range;
  input wire [PAGE_W-1:0] mt_base;
  input wire [PAGE_W-1:0] mt_limit;

  // Fill installs
  input wire ms_in_valid;
  output wire fe_in_ready;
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

  // Snoop completions
  input wire sn_cp_valid;
  output wire fe_cp_ready;
  input wire [LINE_W-1:0] sn_cp_addr;
  input wire [SNP_OP_W-1:0] sn_cp_op;
  input wire [P_CORES-1:0] sn_cp_tgt;
  input wire sn_cp_hasdata;
  input wire [LINE_BITS-1:0] sn_cp_data;
  input wire [1:0] sn_cp_poison;

  // Stash recall acknowledgment waiting for the port
  input wire sn_sa_wait;

  // WriteBack data writes
  input wire wb_wd_valid;
  output wire fe_wd_ready;
  input wire [LINE_W-1:0] wb_wd_addr;
  input wire [CORE_W-1:0] wb_wd_core;
  input wire [LINE_BITS-1:0] wb_wd_data;
  input wire [1:0] wb_wd_poison;

  // Scrub writes
  input wire dc_sc_valid;
  output wire fe_sc_ready;
  input wire [LINE_W-1:0] dc_sc_addr;
  input wire [LINE_BITS-1:0] dc_sc_data;
  input wire [1:0] dc_sc_poison;

  // Op into P1
  output reg fe_op_valid_p1;
  output reg [OPK_W-1:0] fe_op_kind_p1;
  output reg [WAIT_W-1:0] fe_op_slot_p1;
  output reg fe_op_replay_p1;
  output reg [LINE_W-1:0] fe_op_addr_p1;
  output reg [CORE_W-1:0] fe_op_core_p1;
  output reg [REQ_OP_W-1:0] fe_op_req_p1;
  output reg fe_op_beat_p1;
  output reg [TXID_W-1:0] fe_op_txid_p1;
  output reg [PART_W-1:0] fe_op_part_p1;
  output reg fe_op_pin_p1;
  output reg [STASH_TAG_W-1:0] fe_op_stag_p1;
  output wire [LINE_BYTES-1:0] fe_op_mask_p1;
  output wire [LINE_BITS-1:0] fe_op_data_p1;
  output reg [1:0] fe_op_poison_p1;
  output reg [P_CORES-1:0] fe_op_tgt_p1;
  output reg [GNT_W-1:0] fe_op_grant_p1;
  output reg fe_op_dirty_p1;
  output reg fe_op_err_p1;
  output reg fe_op_sack_p1;
  output reg [SNP_OP_W-1:0] fe_op_snp_p1;
  output reg fe_op_hasdata_p1;
  output reg [P_GRANTS-1:0] fe_op_gdrop_p1;
  output reg [MNT_OP_W-1:0] fe_op_mnt_p1;
  output reg [WAY_W-1:0] fe_op_way_p1;
  output reg fe_op_range_p1;
  output reg [PAGE_W-1:0] fe_op_base_p1;
  output reg [PAGE_W-1:0] fe_op_limit_p1;

  // Response room
  input wire [ROOM_W-1:0] rs_room;
  output wire fe_rs_resv;

  // Park, done and release from the tag pipeline
  input wire tp_pk_valid;
  input wire [WAIT_W-1:0] tp_pk_slot;
  input wire [PK_W-1:0] tp_pk_reason;
  input wire tp_pk_wake;
  input wire tp_dn_valid;
  input wire [WAIT_W-1:0] tp_dn_slot;
  input wire tp_rel_valid;
  input wire [LINE_W-1:0] tp_rel_addr;

  // Releases from the other units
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

  // Resource free vectors
  input wire [P_MSHRS-1:0] ms_free;
  input wire [P_SNPS-1:0] sn_free;
  input wire [P_WBS-1:0] wb_free;
  input wire [P_GRANTS-1:0] tp_gt_free;

  // Window close
  input wire wc_win_wake;
  input wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;

  // Prefetch queue, prefetch MSHRs and a cancelled fill at P5
  input wire pf_pq_valid;
  output wire fe_pq_ready;
  input wire [LINE_W-1:0] pf_pq_addr;
  input wire [PART_W-1:0] pf_pq_part;
  input wire [MSHR_W:0] ms_pf_open;
  input wire tp_pf_alloc;
  input wire tp_ms_cancel_valid;
  output reg fe_op_pf_p1;
  output wire fe_pf_drop;

  // Input queue depths and entry layouts
  localparam RQ_DEPTH = 4;
  localparam ST_DEPTH = 2;
  localparam MT_DEPTH = 2;
  localparam RQ_W = CORE_W + REQ_OP_W + LINE_W + 1 + TXID_W + PART_W + 1;
  localparam ST_W = LINE_W + LINE_BITS + LINE_BYTES + 1 + PART_W + STASH_TAG_W;
  localparam MT_W = MNT_OP_W + SET_W + WAY_W + 1 + 2 * PAGE_W;
  localparam [ROOM_W-1:0] ROOM_RESV = 2;
  localparam PQ_W = LINE_W + PART_W;
  localparam PF_CNT_W = MSHR_W + 1;
  // A cap above the MSHR count never binds
  localparam [31:0] PF_CAP_INT = (P_PF_MSHRS < P_MSHRS) ? P_PF_MSHRS : P_MSHRS;
  localparam [PF_CNT_W-1:0] PF_CAP = PF_CAP_INT[PF_CNT_W-1:0];

  // Ports open after reset
  reg                       fe_alive;
  reg                       fe_sa_hold;

  // Queue state read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      fe_rq_full;
  wire                      fe_rq_fifo_empty;
  wire                      fe_rq_bypass;
  wire                      fe_st_full;
  wire                      fe_st_fifo_empty;
  wire                      fe_st_bypass;
  wire                      fe_mt_full;
  wire                      fe_mt_fifo_empty;
  wire                      fe_mt_bypass;
  wire                      fe_init_active;
  wire                      fe_pq_full;
  wire                      fe_pq_fifo_empty;
  wire                      fe_pq_bypass;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefetch queue
  wire    [       PQ_W-1:0] fe_pq_head;
  wire                      fe_pq_head_valid;
  wire                      fe_pq_pop;
  wire    [     LINE_W-1:0] fe_pq_addr;
  wire    [     PART_W-1:0] fe_pq_part;
  wire                      fe_pq_behind_p0;
  wire                      fe_pf_win_p0;
  wire                      fe_pf_go;
  reg                       fe_pf_hush;
  reg                       fe_pf_p2;
  reg                       fe_pf_p3;
  reg                       fe_pf_p4;
  reg     [   PF_CNT_W-1:0] fe_pf_busy;
  reg                       fe_win_moving;
  integer                   win;

  // Core request queue
  wire    [       RQ_W-1:0] fe_rq_in;
  wire    [       RQ_W-1:0] fe_rq_head;
  wire    [       RQ_W-1:0] fe_rq_fifo_head;
  wire                      fe_rq_head_valid;
  wire                      fe_rq_next_valid;
  wire                      fe_rq_empty;
  wire                      fe_rq_pop;
  wire    [     CORE_W-1:0] fe_rq_core;
  wire    [   REQ_OP_W-1:0] fe_rq_op;
  wire    [     LINE_W-1:0] fe_rq_addr;
  wire                      fe_rq_beat;
  wire    [     TXID_W-1:0] fe_rq_txid;
  wire    [     PART_W-1:0] fe_rq_part;
  wire                      fe_rq_pull;
  wire    [     CORE_W-1:0] fe_rq2_core;
  wire    [   REQ_OP_W-1:0] fe_rq2_op;
  wire    [     LINE_W-1:0] fe_rq2_addr;
  wire                      fe_rq2_beat;
  wire    [     TXID_W-1:0] fe_rq2_txid;
  wire    [     PART_W-1:0] fe_rq2_part;
  wire                      fe_rq2_pull;
  wire                      fe_rq_behind_p0;
  wire                      fe_rq2_behind_p0;
  wire                      fe_rq_take2;
  wire                      fe_rq_divert;
  wire                      fe_rq_sel_behind;
  wire    [     CORE_W-1:0] fe_rq_sel_core;
  wire    [   REQ_OP_W-1:0] fe_rq_sel_op;
  wire    [     LINE_W-1:0] fe_rq_sel_addr;
  wire                      fe_rq_sel_beat;
  wire    [     TXID_W-1:0] fe_rq_sel_txid;
  wire    [     PART_W-1:0] fe_rq_sel_part;
  wire                      fe_rq_sel_pull;

  // Stash queue
  wire    [       ST_W-1:0] fe_st_head;
  wire                      fe_st_head_valid;
  wire                      fe_st_empty;
  wire                      fe_st_pop;
  wire    [     LINE_W-1:0] fe_st_addr;
  wire    [  LINE_BITS-1:0] fe_st_data;
  wire    [ LINE_BYTES-1:0] fe_st_mask;
  wire                      fe_st_pin;
  wire    [     PART_W-1:0] fe_st_part;
  wire    [STASH_TAG_W-1:0] fe_st_tag;
  wire                      fe_st_behind_p0;

  // Maintenance queue
  wire    [       MT_W-1:0] fe_mt_head;
  wire                      fe_mt_head_valid;
  wire                      fe_mt_empty;
  wire                      fe_mt_pop;
  wire    [   MNT_OP_W-1:0] fe_mt_op;
  wire    [      SET_W-1:0] fe_mt_set;
  wire    [      WAY_W-1:0] fe_mt_way;
  wire                      fe_mt_by_range;
  wire    [     PAGE_W-1:0] fe_mt_base;
  wire    [     PAGE_W-1:0] fe_mt_limit;

  // Tag walk and winners
  wire    [      SET_W-1:0] fe_init_set;
  wire                      fe_init_win_p0;
  wire                      fe_in_win_p0;
  wire                      fe_cp_win_p0;
  wire                      fe_wd_win_p0;
  wire                      fe_sc_win_p0;
  wire                      fe_rp_win_p0;
  wire                      fe_mt_win_p0;
  wire                      fe_st_win_p0;
  wire                      fe_rq_win_p0;
  wire                      fe_issue_p0;
  wire    [     LINE_W-1:0] fe_issue_addr_p0;
  wire                      fe_room_ok;

  // MSHR gate
  wire                      fe_ms_open;
  wire    [    P_MSHRS-1:0] fe_ms_wake_due;
  wire                      fe_claim_wait;
  wire                      fe_rq_claim;
  wire                      fe_rq2_claim;
  wire                      fe_wt_rp_claim;
  wire                      fe_claim_p0;
  reg                       fe_claim_p1;
  reg                       fe_claim_p2;
  reg                       fe_claim_p3;
  reg                       fe_claim_p4;
  reg                       fe_claim_p5;

  // Ops in P2 to P4
  reg                       fe_valid_p2;
  reg                       fe_valid_p3;
  reg                       fe_valid_p4;
  reg     [      SET_W-1:0] fe_set_p2;
  reg     [      SET_W-1:0] fe_set_p3;
  reg     [      SET_W-1:0] fe_set_p4;
  reg                       fe_stash_p2;
  reg                       fe_stash_p3;
  reg                       fe_stash_p4;
  wire    [            3:0] fe_hist_valid;
  wire    [    4*SET_W-1:0] fe_hist_set;
  wire    [            3:0] fe_hist_stash;

  // Wait buffer
  wire                      fe_wt_free_any;
  wire    [     WAIT_W-1:0] fe_wt_free_slot;
  wire                      fe_wt_rp_valid;
  wire    [     WAIT_W-1:0] fe_wt_rp_slot;
  wire                      fe_wt_rp_stash;
  wire    [     LINE_W-1:0] fe_wt_rp_addr;
  wire    [     CORE_W-1:0] fe_wt_rp_core;
  wire    [   REQ_OP_W-1:0] fe_wt_rp_req;
  wire                      fe_wt_rp_beat;
  wire    [     TXID_W-1:0] fe_wt_rp_txid;
  wire    [     PART_W-1:0] fe_wt_rp_part;
  wire                      fe_wt_rp_pin;
  wire    [STASH_TAG_W-1:0] fe_wt_rp_stag;
  wire    [  LINE_BITS-1:0] fe_wt_rd_data;
  wire    [ LINE_BYTES-1:0] fe_wt_rd_mask;

  // Payload registers for P1
  reg                       fe_saved_p1;
  reg     [  LINE_BITS-1:0] fe_data_p1;
  reg     [ LINE_BYTES-1:0] fe_mask_p1;

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_alive <= 1'b0;
    else fe_alive <= 1'b1;
  end

  // Hold stash issue while a recall acknowledgment waits
  // P5 owns the stash acknowledgment port whenever it acknowledges, so a waiting recall would
  // starve under back-to-back stash hits. Stopping stash issue frees a P5 slot within the
  // pipeline depth. The flag is registered to keep it off the arbitration path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_sa_hold <= 1'b0;
    else fe_sa_hold <= sn_sa_wait;
  end

  // Queue core requests and pulls
  assign fe_rq_in = {
    xb_rq_core, xb_rq_op, xb_rq_addr, xb_rq_beat, xb_rq_txid, xb_rq_part, xb_rq_pull
  };

  isl_fe_queue #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_rq_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .q_in_valid  (xb_rq_valid),
      .q_in_ready  (xb_rq_ready),
      .q_in_data   (fe_rq_in),
      .q_head_valid(fe_rq_head_valid),
      .q_head      (fe_rq_head),
      .q_pop       (fe_rq_pop),
      .q_next      (fe_rq_fifo_head),
      .q_next_valid(fe_rq_next_valid),
      .q_take_next (fe_rq_take2),
      .q_full      (fe_rq_full),
      .q_fifo_empty(fe_rq_fifo_empty),
      .q_bypass    (fe_rq_bypass)
  );

  assign fe_rq_empty = !fe_rq_head_valid;
  assign {fe_rq_core, fe_rq_op, fe_rq_addr, fe_rq_beat, fe_rq_txid, fe_rq_part, fe_rq_pull} =
      fe_rq_head;
  assign {fe_rq2_core, fe_rq2_op, fe_rq2_addr, fe_rq2_beat, fe_rq2_txid, fe_rq2_part, fe_rq2_pull} =
      fe_rq_fifo_head;

  // Queue stash line writes
  isl_fe_queue #(
      .WIDTH     (ST_W),
      .DEPTH     (ST_DEPTH),
      .RESET_HEAD(0)
  ) u_st_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .q_in_valid  (st_sw_valid),
      .q_in_ready  (st_sw_ready),
      .q_in_data   ({st_sw_addr, st_sw_data, st_sw_mask, st_sw_pin, st_sw_part, st_sw_tag}),
      .q_head_valid(fe_st_head_valid),
      .q_head      (fe_st_head),
      .q_pop       (fe_st_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the core request queue lets its second entry pass the head
      .q_next      (),
      .q_next_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .q_take_next (1'b0),
      .q_full      (fe_st_full),
      .q_fifo_empty(fe_st_fifo_empty),
      .q_bypass    (fe_st_bypass)
  );

  assign fe_st_empty = !fe_st_head_valid;
  assign {fe_st_addr, fe_st_data, fe_st_mask, fe_st_pin, fe_st_part, fe_st_tag} = fe_st_head;

  // Queue maintenance operations
  isl_fe_queue #(
      .WIDTH(MT_W),
      .DEPTH(MT_DEPTH)
  ) u_mt_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .q_in_valid  (mt_op_valid),
      .q_in_ready  (fe_mt_ready),
      .q_in_data   ({mt_op, mt_set, mt_way, mt_by_range, mt_base, mt_limit}),
      .q_head_valid(fe_mt_head_valid),
      .q_head      (fe_mt_head),
      .q_pop       (fe_mt_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .q_next      (),
      .q_next_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .q_take_next (1'b0),
      .q_full      (fe_mt_full),
      .q_fifo_empty(fe_mt_fifo_empty),
      .q_bypass    (fe_mt_bypass)
  );

  assign fe_mt_empty = !fe_mt_head_valid;
  assign {fe_mt_op, fe_mt_set, fe_mt_way, fe_mt_by_range, fe_mt_base, fe_mt_limit} = fe_mt_head;

  // Queue prefetches, the head register holding one of them
  isl_fe_queue #(
      .WIDTH(PQ_W),
      .DEPTH(P_PF_QUEUE - 1)
  ) u_pq_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .q_in_valid  (pf_pq_valid),
      .q_in_ready  (fe_pq_ready),
      .q_in_data   ({pf_pq_addr, pf_pq_part}),
      .q_head_valid(fe_pq_head_valid),
      .q_head      (fe_pq_head),
      .q_pop       (fe_pq_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .q_next      (),
      .q_next_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .q_take_next (1'b0),
      .q_full      (fe_pq_full),
      .q_fifo_empty(fe_pq_fifo_empty),
      .q_bypass    (fe_pq_bypass)
  );

  assign {fe_pq_addr, fe_pq_part} = fe_pq_head;

  // Note maintenance work or a window transition
  // The engine's busy bit and the window state are registered again here, which keeps the drop
  // off the arbitration path.
  always @* begin
    fe_win_moving = 1'b0;
    for (win = 0; win < WINDOWS; win = win + 1) begin
      if ((wc_win_state[win*WIN_ST_W+:WIN_ST_W] == WIN_OPENING) ||
          (wc_win_state[win*WIN_ST_W+:WIN_ST_W] == WIN_CLOSING))
        fe_win_moving = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_pf_hush <= 1'b0;
    else fe_pf_hush <= mt_slice_busy || fe_win_moving;
  end

  // Count prefetch MSHRs open or on their way
  // The MSHR count shows an allocation of P5 a cycle later, so P5 is counted here.
  always @* begin
    fe_pf_busy = ms_pf_open +
        {{(PF_CNT_W - 1) {1'b0}}, fe_op_valid_p1 && fe_op_pf_p1} +
        {{(PF_CNT_W - 1) {1'b0}}, fe_pf_p2} +
        {{(PF_CNT_W - 1) {1'b0}}, fe_pf_p3} +
        {{(PF_CNT_W - 1) {1'b0}}, fe_pf_p4} +
        {{(PF_CNT_W - 1) {1'b0}}, tp_pf_alloc};
  end

  // Drop the head under maintenance or behind parked requests, else offer it
  assign fe_pf_drop = fe_pq_head_valid && (fe_pf_hush || fe_pq_behind_p0);
  assign fe_pf_go = fe_pq_head_valid && !fe_pf_hush && !fe_pq_behind_p0 && fe_ms_open &&
      (fe_pf_busy < PF_CAP);
  assign fe_pq_pop = fe_pf_drop || fe_pf_win_p0;

  // Gather the ops in P1 to P4
  assign fe_hist_valid = {fe_valid_p4, fe_valid_p3, fe_valid_p2, fe_op_valid_p1};
  assign fe_hist_set = {fe_set_p4, fe_set_p3, fe_set_p2, fe_op_addr_p1[SET_W-1:0]};
  assign fe_hist_stash = {fe_stash_p4, fe_stash_p3, fe_stash_p2, (fe_op_kind_p1 == OPK_STASH)};

  assign fe_room_ok = (rs_room >= ROOM_RESV);

  // Hold reads that could miss until an MSHR is expected at P4
  // A read takes one slot and its fill another, so at full fill bandwidth there is no slot
  // left for a read that parks for an MSHR and replays.
  assign fe_rq_claim = (fe_rq_op == REQ_READ_SHARED) || (fe_rq_op == REQ_READ_UNIQUE) ||
      (fe_rq_op == REQ_CLEAN_UNIQUE);
  assign fe_rq2_claim = (fe_rq2_op == REQ_READ_SHARED) || (fe_rq2_op == REQ_READ_UNIQUE) ||
      (fe_rq2_op == REQ_CLEAN_UNIQUE);
  assign fe_wt_rp_claim = !fe_wt_rp_stash && ((fe_wt_rp_req == REQ_READ_SHARED) ||
      (fe_wt_rp_req == REQ_READ_UNIQUE) || (fe_wt_rp_req == REQ_CLEAN_UNIQUE));
  assign fe_claim_wait = (!fe_rq_empty && fe_rq_claim && !fe_rq_behind_p0) ||
      (fe_wt_rp_valid && fe_wt_rp_claim);
  assign fe_claim_p0 = (fe_rq_win_p0 && !fe_rq_sel_behind && (fe_rq_take2 ? fe_rq2_claim :
      fe_rq_claim)) || (fe_rp_win_p0 && fe_wt_rp_claim) || fe_pf_win_p0;

  isl_fe_ms_gate #(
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
  ) u_ms_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_free       (ms_free),
      .fe_claim_hist ({fe_claim_p5, fe_claim_p4, fe_claim_p3, fe_claim_p2, fe_claim_p1}),
      .fe_claim_p1   (fe_claim_p1),
      .fe_claim_wait (fe_claim_wait),
      .fe_ms_wake_due(fe_ms_wake_due),
      .fe_ms_open    (fe_ms_open)
  );

  // Grant the pipeline slot
  isl_fe_arb #(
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
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .fe_alive        (fe_alive),
      .ms_in_valid     (ms_in_valid),
      .ms_in_set       (ms_in_addr[SET_W-1:0]),
      .sn_cp_valid     (sn_cp_valid),
      .sn_cp_set       (sn_cp_addr[SET_W-1:0]),
      .wb_wd_valid     (wb_wd_valid),
      .wb_wd_set       (wb_wd_addr[SET_W-1:0]),
      .dc_sc_valid     (dc_sc_valid),
      .dc_sc_set       (dc_sc_addr[SET_W-1:0]),
      .fe_wt_rp_valid  (fe_wt_rp_valid),
      .fe_wt_rp_stash  (fe_wt_rp_stash),
      .fe_wt_rp_claim  (fe_wt_rp_claim),
      .fe_wt_rp_addr   (fe_wt_rp_addr),
      .fe_mt_empty     (fe_mt_empty),
      .fe_mt_set       (fe_mt_set),
      .fe_st_empty     (fe_st_empty),
      .fe_st_set       (fe_st_addr[SET_W-1:0]),
      .fe_st_behind_p0 (fe_st_behind_p0),
      .fe_rq_empty     (fe_rq_empty),
      .fe_rq_addr      (fe_rq_addr),
      .fe_rq_claim     (fe_rq_claim),
      .fe_rq_behind_p0 (fe_rq_behind_p0),
      .fe_rq_next_valid(fe_rq_next_valid),
      .fe_rq2_addr     (fe_rq2_addr),
      .fe_rq2_claim    (fe_rq2_claim),
      .fe_rq2_behind_p0(fe_rq2_behind_p0),
      .fe_wt_free_any  (fe_wt_free_any),
      .fe_room_ok      (fe_room_ok),
      .fe_ms_open      (fe_ms_open),
      .fe_hist_valid   (fe_hist_valid),
      .fe_hist_set     (fe_hist_set),
      .fe_hist_stash   (fe_hist_stash),
      .fe_sa_hold      (fe_sa_hold),
      .fe_pf_go        (fe_pf_go),
      .fe_pf_set       (fe_pq_addr[SET_W-1:0]),
      .fe_in_hold      (tp_ms_cancel_valid),
      .fe_init_active  (fe_init_active),
      .fe_init_set     (fe_init_set),
      .fe_init_win_p0  (fe_init_win_p0),
      .fe_in_win_p0    (fe_in_win_p0),
      .fe_cp_win_p0    (fe_cp_win_p0),
      .fe_wd_win_p0    (fe_wd_win_p0),
      .fe_sc_win_p0    (fe_sc_win_p0),
      .fe_rp_win_p0    (fe_rp_win_p0),
      .fe_mt_win_p0    (fe_mt_win_p0),
      .fe_st_win_p0    (fe_st_win_p0),
      .fe_rq_win_p0    (fe_rq_win_p0),
      .fe_rq_take2     (fe_rq_take2),
      .fe_rq_divert    (fe_rq_divert),
      .fe_rq_sel_behind(fe_rq_sel_behind),
      .fe_pf_win_p0    (fe_pf_win_p0),
      .fe_issue_p0     (fe_issue_p0)
  );

  // Select the head or the second request
  assign fe_rq_sel_core = fe_rq_take2 ? fe_rq2_core : fe_rq_core;
  assign fe_rq_sel_op = fe_rq_take2 ? fe_rq2_op : fe_rq_op;
  assign fe_rq_sel_addr = fe_rq_take2 ? fe_rq2_addr : fe_rq_addr;
  assign fe_rq_sel_beat = fe_rq_take2 ? fe_rq2_beat : fe_rq_beat;
  assign fe_rq_sel_txid = fe_rq_take2 ? fe_rq2_txid : fe_rq_txid;
  assign fe_rq_sel_part = fe_rq_take2 ? fe_rq2_part : fe_rq_part;
  assign fe_rq_sel_pull = fe_rq_take2 ? fe_rq2_pull : fe_rq_pull;

  // Hand back the sources
  assign fe_in_ready = fe_in_win_p0;
  assign fe_cp_ready = fe_cp_win_p0;
  assign fe_wd_ready = fe_wd_win_p0;
  assign fe_sc_ready = fe_sc_win_p0;
  assign fe_rq_pop = (fe_rq_win_p0 && !fe_rq_take2) || fe_rq_divert;
  assign fe_st_pop = fe_st_win_p0;
  assign fe_mt_pop = fe_mt_win_p0;

  // Reserve response room for core ops
  assign fe_rs_resv = (fe_rq_win_p0 && !fe_rq_sel_behind) || (fe_rp_win_p0 && !fe_wt_rp_stash);

  // Hold the wait-buffer slots
  isl_wait_buf #(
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
  ) u_wait_buf (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_wt_alloc       (fe_st_win_p0 || fe_rq_win_p0 || fe_rq_divert),
      .fe_wt_alloc_park  (fe_st_win_p0 ? fe_st_behind_p0 : fe_rq_sel_behind),
      .fe_wt_alloc_ready (fe_rq_divert),
      .fe_wt_alloc_stash (fe_st_win_p0),
      .fe_wt_alloc_addr  (fe_st_win_p0 ? fe_st_addr : fe_rq_sel_addr),
      .fe_wt_alloc_core  (fe_rq_sel_core),
      .fe_wt_alloc_req   (fe_rq_sel_op),
      .fe_wt_alloc_beat  (fe_rq_sel_beat),
      .fe_wt_alloc_txid  (fe_rq_sel_txid),
      .fe_wt_alloc_part  (fe_st_win_p0 ? fe_st_part : fe_rq_sel_part),
      .fe_wt_alloc_pin   (fe_st_win_p0 ? fe_st_pin : fe_rq_sel_pull),
      .fe_wt_alloc_stag  (fe_st_tag),
      .fe_wt_alloc_data  (fe_st_data),
      .fe_wt_alloc_mask  (fe_st_mask),
      .fe_wt_free_any    (fe_wt_free_any),
      .fe_wt_free_slot   (fe_wt_free_slot),
      .fe_wt_core_addr   (fe_rq_addr),
      .fe_wt_core_behind (fe_rq_behind_p0),
      .fe_wt_next_addr   (fe_rq2_addr),
      .fe_wt_next_behind (fe_rq2_behind_p0),
      .fe_wt_stash_addr  (fe_st_addr),
      .fe_wt_stash_behind(fe_st_behind_p0),
      .fe_wt_pf_addr     (fe_pq_addr),
      .fe_wt_pf_behind   (fe_pq_behind_p0),
      .fe_wt_rp_valid    (fe_wt_rp_valid),
      .fe_wt_rp_slot     (fe_wt_rp_slot),
      .fe_wt_rp_stash    (fe_wt_rp_stash),
      .fe_wt_rp_addr     (fe_wt_rp_addr),
      .fe_wt_rp_core     (fe_wt_rp_core),
      .fe_wt_rp_req      (fe_wt_rp_req),
      .fe_wt_rp_beat     (fe_wt_rp_beat),
      .fe_wt_rp_txid     (fe_wt_rp_txid),
      .fe_wt_rp_part     (fe_wt_rp_part),
      .fe_wt_rp_pin      (fe_wt_rp_pin),
      .fe_wt_rp_stag     (fe_wt_rp_stag),
      .fe_wt_rp_take     (fe_rp_win_p0),
      .fe_wt_rd_data     (fe_wt_rd_data),
      .fe_wt_rd_mask     (fe_wt_rd_mask),
      .fe_hist_valid     (fe_hist_valid),
      .fe_hist_set       (fe_hist_set),
      .fe_hist_stash     (fe_hist_stash),
      .fe_room_ok        (fe_room_ok),
      .fe_wt_issue       (fe_issue_p0),
      .fe_wt_issue_bank  (fe_issue_addr_p0[BANK_W-1:0]),
      .tp_pk_valid       (tp_pk_valid),
      .tp_pk_slot        (tp_pk_slot),
      .tp_pk_reason      (tp_pk_reason),
      .tp_pk_wake        (tp_pk_wake),
      .tp_dn_valid       (tp_dn_valid),
      .tp_dn_slot        (tp_dn_slot),
      .tp_rel_valid      (tp_rel_valid),
      .tp_rel_addr       (tp_rel_addr),
      .ms_rel_valid      (ms_rel_valid),
      .ms_rel_addr       (ms_rel_addr),
      .sn_rel_valid      (sn_rel_valid),
      .sn_rel_addr       (sn_rel_addr),
      .wb_rel_valid      (wb_rel_valid),
      .wb_rel_addr       (wb_rel_addr),
      .wat_rel_valid     (wat_rel_valid),
      .wat_rel_addr      (wat_rel_addr),
      .dc_rel_valid      (dc_rel_valid),
      .dc_rel_addr       (dc_rel_addr),
      .ms_free           (ms_free),
      .sn_free           (sn_free),
      .wb_free           (wb_free),
      .tp_gt_free        (tp_gt_free),
      .fe_ms_due         (fe_ms_wake_due),
      .wc_win_wake       (wc_win_wake)
  );

  // Select the line or set of the op
  assign fe_issue_addr_p0 =
      ({LINE_W{fe_init_win_p0}} & {{(LINE_W - SET_W) {1'b0}}, fe_init_set}) |
      ({LINE_W{fe_in_win_p0}} & ms_in_addr) |
      ({LINE_W{fe_cp_win_p0}} & sn_cp_addr) |
      ({LINE_W{fe_wd_win_p0}} & wb_wd_addr) |
      ({LINE_W{fe_sc_win_p0}} & dc_sc_addr) |
      ({LINE_W{fe_rp_win_p0}} & fe_wt_rp_addr) |
      ({LINE_W{fe_mt_win_p0}} & {{(LINE_W - SET_W) {1'b0}}, fe_mt_set}) |
      ({LINE_W{fe_st_win_p0}} & fe_st_addr) |
      ({LINE_W{fe_rq_win_p0}} & fe_rq_sel_addr) |
      ({LINE_W{fe_pf_win_p0}} & fe_pq_addr);

  // Register the op into P1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_op_valid_p1   <= 1'b0;
      fe_op_kind_p1    <= OPK_CORE;
      fe_op_slot_p1    <= {WAIT_W{1'b0}};
      fe_op_replay_p1  <= 1'b0;
      fe_op_addr_p1    <= {LINE_W{1'b0}};
      fe_op_core_p1    <= {CORE_W{1'b0}};
      fe_op_req_p1     <= {REQ_OP_W{1'b0}};
      fe_op_beat_p1    <= 1'b0;
      fe_op_txid_p1    <= {TXID_W{1'b0}};
      fe_op_part_p1    <= {PART_W{1'b0}};
      fe_op_pin_p1     <= 1'b0;
      fe_op_stag_p1    <= {STASH_TAG_W{1'b0}};
      fe_op_poison_p1  <= 2'b00;
      fe_op_tgt_p1     <= {P_CORES{1'b0}};
      fe_op_grant_p1   <= GNT_NONE;
      fe_op_dirty_p1   <= 1'b0;
      fe_op_err_p1     <= 1'b0;
      fe_op_sack_p1    <= 1'b0;
      fe_op_snp_p1     <= SNP_SHARED;
      fe_op_hasdata_p1 <= 1'b0;
      fe_op_gdrop_p1   <= {P_GRANTS{1'b0}};
      fe_op_mnt_p1     <= MNT_NONE;
      fe_op_way_p1     <= {WAY_W{1'b0}};
      fe_op_range_p1   <= 1'b0;
      fe_op_base_p1    <= {PAGE_W{1'b0}};
      fe_op_limit_p1   <= {PAGE_W{1'b0}};
      fe_op_pf_p1      <= 1'b0;
      fe_saved_p1      <= 1'b0;
    end else begin
      fe_op_valid_p1  <= fe_issue_p0;
      fe_op_replay_p1 <= fe_rp_win_p0;
      fe_op_pf_p1     <= fe_pf_win_p0;
      fe_saved_p1     <= fe_rp_win_p0 && fe_wt_rp_stash;

      // Select the kind
      if (fe_init_win_p0) fe_op_kind_p1 <= OPK_INIT;
      else if (fe_in_win_p0) fe_op_kind_p1 <= OPK_INSTALL;
      else if (fe_cp_win_p0) fe_op_kind_p1 <= OPK_SNP_DONE;
      else if (fe_wd_win_p0) fe_op_kind_p1 <= OPK_WB_DATA;
      else if (fe_sc_win_p0) fe_op_kind_p1 <= OPK_SCRUB;
      else if (fe_rp_win_p0) fe_op_kind_p1 <= fe_wt_rp_stash ? OPK_STASH : OPK_CORE;
      else if (fe_mt_win_p0) fe_op_kind_p1 <= OPK_MAINT;
      else if (fe_st_win_p0) fe_op_kind_p1 <= OPK_STASH;
      else fe_op_kind_p1 <= OPK_CORE;

      fe_op_addr_p1 <= fe_issue_addr_p0;

      // Select the request fields
      fe_op_slot_p1 <= fe_rp_win_p0 ? fe_wt_rp_slot : fe_wt_free_slot;
      // A prefetch rides as a ReadShared of core 0 for beat 0 with no transaction
      fe_op_core_p1 <= fe_rp_win_p0 ? fe_wt_rp_core : (fe_wd_win_p0 ? wb_wd_core :
          (fe_pf_win_p0 ? {CORE_W{1'b0}} : fe_rq_sel_core));
      fe_op_req_p1 <= fe_rp_win_p0 ? fe_wt_rp_req : (fe_pf_win_p0 ? REQ_READ_SHARED : fe_rq_sel_op);
      fe_op_beat_p1 <= fe_rp_win_p0 ? fe_wt_rp_beat : (!fe_pf_win_p0 && fe_rq_sel_beat);
      fe_op_txid_p1 <= fe_rp_win_p0 ? fe_wt_rp_txid :
          (fe_pf_win_p0 ? {TXID_W{1'b0}} : fe_rq_sel_txid);
      // A core op carries its pull flag in the pin bit, which only stash ops read as a pin.
      fe_op_pin_p1 <=
          (fe_rp_win_p0 && fe_wt_rp_pin) ||
          (fe_st_win_p0 && fe_st_pin) ||
          (fe_rq_win_p0 && fe_rq_sel_pull);
      fe_op_part_p1 <=
          ({PART_W{fe_rp_win_p0}} & fe_wt_rp_part) |
          ({PART_W{fe_in_win_p0}} & ms_in_part) |
          ({PART_W{fe_st_win_p0}} & fe_st_part) |
          ({PART_W{fe_rq_win_p0}} & fe_rq_sel_part) |
          ({PART_W{fe_pf_win_p0}} & fe_pq_part);
      fe_op_stag_p1 <=
          ({STASH_TAG_W{fe_rp_win_p0}} & fe_wt_rp_stag) |
          ({STASH_TAG_W{fe_in_win_p0}} & ms_in_stag) |
          ({STASH_TAG_W{fe_st_win_p0}} & fe_st_tag);

      // Select the completion fields
      fe_op_poison_p1 <=
          ({2{fe_in_win_p0}} & ms_in_poison) |
          ({2{fe_cp_win_p0}} & sn_cp_poison) |
          ({2{fe_wd_win_p0}} & wb_wd_poison) |
          ({2{fe_sc_win_p0}} & dc_sc_poison);
      fe_op_tgt_p1 <= ({P_CORES{fe_in_win_p0}} & ms_in_tgt) | ({P_CORES{fe_cp_win_p0}} & sn_cp_tgt);
      fe_op_grant_p1 <= fe_in_win_p0 ? ms_in_grant : GNT_NONE;
      fe_op_dirty_p1 <= fe_in_win_p0 && ms_in_dirty;
      fe_op_err_p1 <= fe_in_win_p0 && ms_in_err;
      fe_op_sack_p1 <= fe_in_win_p0 && ms_in_sack;
      fe_op_gdrop_p1 <= {P_GRANTS{fe_in_win_p0}} & ms_in_gdrop;
      fe_op_snp_p1 <= sn_cp_op;
      fe_op_hasdata_p1 <= fe_cp_win_p0 && sn_cp_hasdata;

      // Select the maintenance fields
      fe_op_mnt_p1 <= fe_mt_win_p0 ? fe_mt_op : MNT_NONE;
      fe_op_way_p1 <= fe_mt_way;
      fe_op_range_p1 <= fe_mt_by_range;
      fe_op_base_p1 <= fe_mt_base;
      fe_op_limit_p1 <= fe_mt_limit;
    end
  end

  // Register the line payload
  always @(posedge clk) begin
    fe_data_p1 <=
        ({LINE_BITS{fe_in_win_p0}} & ms_in_data) |
        ({LINE_BITS{fe_cp_win_p0}} & sn_cp_data) |
        ({LINE_BITS{fe_wd_win_p0}} & wb_wd_data) |
        ({LINE_BITS{fe_sc_win_p0}} & dc_sc_data) |
        ({LINE_BITS{fe_st_win_p0}} & fe_st_data);
    fe_mask_p1 <= {LINE_BYTES{fe_st_win_p0}} & fe_st_mask;
  end

  // Take a replayed stash payload from the slot RAM
  assign fe_op_data_p1 = fe_saved_p1 ? fe_wt_rd_data : fe_data_p1;
  assign fe_op_mask_p1 = fe_saved_p1 ? fe_wt_rd_mask : fe_mask_p1;

  // Follow the ops through P2 to P5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_p2 <= 1'b0;
      fe_valid_p3 <= 1'b0;
      fe_valid_p4 <= 1'b0;
      fe_set_p2 <= {SET_W{1'b0}};
      fe_set_p3 <= {SET_W{1'b0}};
      fe_set_p4 <= {SET_W{1'b0}};
      fe_stash_p2 <= 1'b0;
      fe_stash_p3 <= 1'b0;
      fe_stash_p4 <= 1'b0;
      fe_claim_p1 <= 1'b0;
      fe_claim_p2 <= 1'b0;
      fe_claim_p3 <= 1'b0;
      fe_claim_p4 <= 1'b0;
      fe_claim_p5 <= 1'b0;
      fe_pf_p2 <= 1'b0;
      fe_pf_p3 <= 1'b0;
      fe_pf_p4 <= 1'b0;
    end else begin
      fe_pf_p2 <= fe_op_valid_p1 && fe_op_pf_p1;
      fe_pf_p3 <= fe_pf_p2;
      fe_pf_p4 <= fe_pf_p3;
      fe_claim_p1 <= fe_claim_p0;
      fe_claim_p2 <= fe_claim_p1;
      fe_claim_p3 <= fe_claim_p2;
      fe_claim_p4 <= fe_claim_p3;
      fe_claim_p5 <= fe_claim_p4;
      fe_valid_p2 <= fe_op_valid_p1;
      fe_valid_p3 <= fe_valid_p2;
      fe_valid_p4 <= fe_valid_p3;
      fe_set_p2 <= fe_op_addr_p1[SET_W-1:0];
      fe_set_p3 <= fe_set_p2;
      fe_set_p4 <= fe_set_p3;
      fe_stash_p2 <= fe_op_valid_p1 && (fe_op_kind_p1 == OPK_STASH);
      fe_stash_p3 <= fe_stash_p2;
      fe_stash_p4 <= fe_stash_p3;
    end
  end

endmodule
