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
    st_sw_valid,
    st_sw_ready,
    st_sw_addr,
    st_sw_data,
    st_sw_mask,
    st_sw_pin,
    st_sw_part,
    st_sw_tag,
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
    tp_gt_free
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

  // Input queue depths
  localparam RQ_DEPTH = 4;
  localparam ST_DEPTH = 2;
  localparam MT_DEPTH = 2;
  localparam RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam ST_COUNT_W = $clog2(ST_DEPTH + 1);
  localparam MT_COUNT_W = $clog2(MT_DEPTH + 1);
  localparam [31:0] RQ_LAST_INT = RQ_DEPTH - 1;
  localparam [31:0] ST_LAST_INT = ST_DEPTH - 1;
  localparam [31:0] MT_LAST_INT = MT_DEPTH - 1;
  localparam [RQ_COUNT_W-1:0] RQ_LAST = RQ_LAST_INT[RQ_COUNT_W-1:0];
  localparam [ST_COUNT_W-1:0] ST_LAST = ST_LAST_INT[ST_COUNT_W-1:0];
  localparam [MT_COUNT_W-1:0] MT_LAST = MT_LAST_INT[MT_COUNT_W-1:0];

  // Queue entry layouts
  localparam RQ_W = CORE_W + REQ_OP_W + LINE_W + 1 + TXID_W + PART_W;
  localparam ST_W = LINE_W + LINE_BITS + LINE_BYTES + 1 + PART_W + STASH_TAG_W;
  localparam MT_W = MNT_OP_W + SET_W + WAY_W + 1 + 2 * PAGE_W;

  localparam [31:0] SET_LAST_INT = P_SETS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_INT[SET_W-1:0];
  localparam [ROOM_W-1:0] ROOM_RESV = 2;
  localparam [SET_W-1:0] SET_ONE = 1;
  localparam INIT_PHASE_W = 3;
  localparam [INIT_PHASE_W-1:0] INIT_SKIP = 3'd4;
  localparam [INIT_PHASE_W-1:0] INIT_PHASE_ONE = 3'd1;
  localparam STARVE_W = 3;
  localparam [STARVE_W-1:0] STARVE_MAX = 3'd7;
  localparam [STARVE_W-1:0] STARVE_ONE = 3'd1;

  // Ports open after reset
  reg                        fe_alive;

  // Queue readies, registered
  reg                        fe_rq_open;
  reg                        fe_st_open;
  reg                        fe_mt_open;
  wire    [  RQ_COUNT_W-1:0] fe_rq_count;
  wire    [  ST_COUNT_W-1:0] fe_st_count;
  wire    [  MT_COUNT_W-1:0] fe_mt_count;
  wire                       fe_rq_fifo_push;
  wire                       fe_rq_fifo_pop;
  wire                       fe_st_fifo_push;
  wire                       fe_mt_fifo_push;
  wire                       fe_rq_full_next;
  wire                       fe_st_full_next;
  wire                       fe_mt_full_next;

  // Core request queue
  wire    [        RQ_W-1:0] fe_rq_fifo_head;
  wire                       fe_rq_full;
  wire                       fe_rq_fifo_empty;
  wire                       fe_rq_load;
  wire                       fe_rq_push;
  wire                       fe_rq_bypass;
  wire    [        RQ_W-1:0] fe_rq_in;
  reg                        fe_rq_head_valid;
  reg     [        RQ_W-1:0] fe_rq_head;
  wire                       fe_rq_empty;
  wire                       fe_rq_pop;
  wire    [      CORE_W-1:0] fe_rq_core;
  wire    [    REQ_OP_W-1:0] fe_rq_op;
  wire    [      LINE_W-1:0] fe_rq_addr;
  wire                       fe_rq_beat;
  wire    [      TXID_W-1:0] fe_rq_txid;
  wire    [      PART_W-1:0] fe_rq_part;

  // Second request, taken when the head is blocked
  wire    [      CORE_W-1:0] fe_rq2_core;
  wire    [    REQ_OP_W-1:0] fe_rq2_op;
  wire    [      LINE_W-1:0] fe_rq2_addr;
  wire                       fe_rq2_beat;
  wire    [      TXID_W-1:0] fe_rq2_txid;
  wire    [      PART_W-1:0] fe_rq2_part;
  wire                       fe_rq2_block_p0;
  wire                       fe_rq2_behind_p0;
  wire                       fe_rq2_cand_p0;
  wire                       fe_rq_take2;
  wire                       fe_rq_issue_pop;
  wire                       fe_rq_divert;
  reg                        fe_rq_set_held_p0;
  integer                    hist;
  wire                       fe_rq_any_cand_p0;
  wire                       fe_rq_sel_behind;
  wire    [      CORE_W-1:0] fe_rq_sel_core;
  wire    [    REQ_OP_W-1:0] fe_rq_sel_op;
  wire    [      LINE_W-1:0] fe_rq_sel_addr;
  wire                       fe_rq_sel_beat;
  wire    [      TXID_W-1:0] fe_rq_sel_txid;
  wire    [      PART_W-1:0] fe_rq_sel_part;

  // Stash queue
  wire    [        ST_W-1:0] fe_st_fifo_head;
  wire                       fe_st_full;
  wire                       fe_st_fifo_empty;
  wire                       fe_st_load;
  wire                       fe_st_push;
  wire                       fe_st_bypass;
  wire    [        ST_W-1:0] fe_st_in;
  reg                        fe_st_head_valid;
  reg     [        ST_W-1:0] fe_st_head;
  wire                       fe_st_empty;
  wire                       fe_st_pop;
  wire    [      LINE_W-1:0] fe_st_addr;
  wire    [   LINE_BITS-1:0] fe_st_data;
  wire    [  LINE_BYTES-1:0] fe_st_mask;
  wire                       fe_st_pin;
  wire    [      PART_W-1:0] fe_st_part;
  wire    [ STASH_TAG_W-1:0] fe_st_tag;

  // Maintenance queue
  wire    [        MT_W-1:0] fe_mt_fifo_head;
  wire                       fe_mt_full;
  wire                       fe_mt_fifo_empty;
  wire                       fe_mt_load;
  wire                       fe_mt_push;
  wire                       fe_mt_bypass;
  wire    [        MT_W-1:0] fe_mt_in;
  reg                        fe_mt_head_valid;
  reg     [        MT_W-1:0] fe_mt_head;
  wire                       fe_mt_empty;
  wire                       fe_mt_pop;
  wire    [    MNT_OP_W-1:0] fe_mt_op;
  wire    [       SET_W-1:0] fe_mt_set;
  wire    [       WAY_W-1:0] fe_mt_way;
  wire                       fe_mt_by_range;
  wire    [      PAGE_W-1:0] fe_mt_base;
  wire    [      PAGE_W-1:0] fe_mt_limit;

  // Tag initialization walk
  reg                        fe_init_active;
  reg     [       SET_W-1:0] fe_init_set;
  reg     [INIT_PHASE_W-1:0] fe_init_phase;

  // Arbitration state
  reg                        fe_st_turn;
  reg     [    STARVE_W-1:0] fe_mt_starve;

  // Ops in P2 to P4
  reg                        fe_valid_p2;
  reg                        fe_valid_p3;
  reg                        fe_valid_p4;
  reg     [       SET_W-1:0] fe_set_p2;
  reg     [       SET_W-1:0] fe_set_p3;
  reg     [       SET_W-1:0] fe_set_p4;
  reg                        fe_stash_p2;
  reg                        fe_stash_p3;
  reg                        fe_stash_p4;
  wire    [             3:0] fe_hist_valid;
  wire    [     4*SET_W-1:0] fe_hist_set;
  wire    [             3:0] fe_hist_stash;

  // Candidate checks
  wire                       fe_room_ok;
  wire                       fe_in_block_p0;
  wire                       fe_cp_block_p0;
  wire                       fe_wd_block_p0;
  wire                       fe_sc_block_p0;
  wire                       fe_mt_block_p0;
  wire                       fe_st_block_p0;
  wire                       fe_rq_block_p0;
  wire                       fe_st_behind_p0;
  wire                       fe_rq_behind_p0;

  // Candidates and winners
  wire                       fe_serve_p0;
  wire                       fe_in_cand_p0;
  wire                       fe_cp_cand_p0;
  wire                       fe_wd_cand_p0;
  wire                       fe_sc_cand_p0;
  wire                       fe_rp_cand_p0;
  wire                       fe_mt_cand_p0;
  wire                       fe_st_cand_p0;
  wire                       fe_rq_cand_p0;
  wire                       fe_done_any_p0;
  wire                       fe_mt_force_p0;
  wire                       fe_upper_p0;
  wire                       fe_rp_yield_p0;
  wire                       fe_rp_go_p0;
  wire                       fe_init_win_p0;
  wire                       fe_in_win_p0;
  wire                       fe_cp_win_p0;
  wire                       fe_wd_win_p0;
  wire                       fe_sc_win_p0;
  wire                       fe_rp_win_p0;
  wire                       fe_mt_win_p0;
  wire                       fe_st_win_p0;
  wire                       fe_rq_win_p0;
  wire                       fe_issue_p0;

  // Wait buffer
  wire                       fe_wt_free_any;
  wire    [      WAIT_W-1:0] fe_wt_free_slot;
  wire                       fe_wt_rp_valid;
  wire    [      WAIT_W-1:0] fe_wt_rp_slot;
  wire                       fe_wt_rp_stash;
  wire    [      LINE_W-1:0] fe_wt_rp_addr;
  wire    [      CORE_W-1:0] fe_wt_rp_core;
  wire    [    REQ_OP_W-1:0] fe_wt_rp_req;
  wire                       fe_wt_rp_beat;
  wire    [      TXID_W-1:0] fe_wt_rp_txid;
  wire    [      PART_W-1:0] fe_wt_rp_part;
  wire                       fe_wt_rp_pin;
  wire    [ STASH_TAG_W-1:0] fe_wt_rp_stag;
  wire    [   LINE_BITS-1:0] fe_wt_rd_data;
  wire    [  LINE_BYTES-1:0] fe_wt_rd_mask;

  // Payload registers for P1
  reg                        fe_saved_p1;
  reg     [   LINE_BITS-1:0] fe_data_p1;
  reg     [  LINE_BYTES-1:0] fe_mask_p1;

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_alive <= 1'b0;
    else fe_alive <= 1'b1;
  end

  // Queue core requests
  isl_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_rq_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (fe_rq_fifo_push),
      .fifo_push_data(fe_rq_in),
      .fifo_pop      (fe_rq_fifo_pop),
      .fifo_pop_data (fe_rq_fifo_head),
      .fifo_full     (fe_rq_full),
      .fifo_empty    (fe_rq_fifo_empty),
      .fifo_count    (fe_rq_count)
  );

  assign fe_rq_fifo_push = fe_rq_push && !fe_rq_bypass;
  assign fe_rq_fifo_pop = fe_rq_load || fe_rq_take2;
  assign xb_rq_ready = fe_rq_open;
  assign {fe_rq_core, fe_rq_op, fe_rq_addr, fe_rq_beat, fe_rq_txid, fe_rq_part} = fe_rq_head;
  assign {fe_rq2_core, fe_rq2_op, fe_rq2_addr, fe_rq2_beat, fe_rq2_txid, fe_rq2_part} =
      fe_rq_fifo_head;

  // Hold each queue head in a register
  // The arbiter and the line compares then start from flops instead of the
  // queue read multiplexer. An arrival that finds the queue empty goes
  // straight into the head register, so the register adds no latency.
  assign fe_rq_push = xb_rq_valid && xb_rq_ready;
  assign fe_st_push = st_sw_valid && st_sw_ready;
  assign fe_mt_push = mt_op_valid && fe_mt_ready;
  assign fe_rq_in = {xb_rq_core, xb_rq_op, xb_rq_addr, xb_rq_beat, xb_rq_txid, xb_rq_part};
  assign fe_st_in = {st_sw_addr, st_sw_data, st_sw_mask, st_sw_pin, st_sw_part, st_sw_tag};
  assign fe_mt_in = {mt_op, mt_set, mt_way, mt_by_range, mt_base, mt_limit};
  assign fe_rq_bypass = fe_rq_push && fe_rq_fifo_empty && (!fe_rq_head_valid || fe_rq_pop);
  assign fe_st_bypass = fe_st_push && fe_st_fifo_empty && (!fe_st_head_valid || fe_st_pop);
  assign fe_mt_bypass = fe_mt_push && fe_mt_fifo_empty && (!fe_mt_head_valid || fe_mt_pop);
  assign fe_rq_load = !fe_rq_fifo_empty && (!fe_rq_head_valid || fe_rq_pop);
  assign fe_st_load = !fe_st_fifo_empty && (!fe_st_head_valid || fe_st_pop);
  assign fe_mt_load = !fe_mt_fifo_empty && (!fe_mt_head_valid || fe_mt_pop);
  assign fe_rq_empty = !fe_rq_head_valid;
  assign fe_st_empty = !fe_st_head_valid;
  assign fe_mt_empty = !fe_mt_head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_rq_head_valid <= 1'b0;
      fe_st_head_valid <= 1'b0;
      fe_mt_head_valid <= 1'b0;
      fe_rq_head       <= {RQ_W{1'b0}};
      fe_mt_head       <= {MT_W{1'b0}};
    end else begin
      if (fe_rq_load || fe_rq_bypass) fe_rq_head_valid <= 1'b1;
      else if (fe_rq_pop) fe_rq_head_valid <= 1'b0;
      if (fe_st_load || fe_st_bypass) fe_st_head_valid <= 1'b1;
      else if (fe_st_pop) fe_st_head_valid <= 1'b0;
      if (fe_mt_load || fe_mt_bypass) fe_mt_head_valid <= 1'b1;
      else if (fe_mt_pop) fe_mt_head_valid <= 1'b0;
      if (fe_rq_load) fe_rq_head <= fe_rq_fifo_head;
      else if (fe_rq_bypass) fe_rq_head <= fe_rq_in;
      if (fe_mt_load) fe_mt_head <= fe_mt_fifo_head;
      else if (fe_mt_bypass) fe_mt_head <= fe_mt_in;
    end
  end

  // Keep the stash payload out of reset
  always @(posedge clk) begin
    if (fe_st_load) fe_st_head <= fe_st_fifo_head;
    else if (fe_st_bypass) fe_st_head <= fe_st_in;
  end

  // Queue stash line writes
  isl_fifo #(
      .WIDTH(ST_W),
      .DEPTH(ST_DEPTH)
  ) u_st_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (fe_st_fifo_push),
      .fifo_push_data(fe_st_in),
      .fifo_pop      (fe_st_load),
      .fifo_pop_data (fe_st_fifo_head),
      .fifo_full     (fe_st_full),
      .fifo_empty    (fe_st_fifo_empty),
      .fifo_count    (fe_st_count)
  );

  assign fe_st_fifo_push = fe_st_push && !fe_st_bypass;
  assign st_sw_ready = fe_st_open;
  assign {fe_st_addr, fe_st_data, fe_st_mask, fe_st_pin, fe_st_part, fe_st_tag} = fe_st_head;

  // Queue maintenance operations
  isl_fifo #(
      .WIDTH(MT_W),
      .DEPTH(MT_DEPTH)
  ) u_mt_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (fe_mt_fifo_push),
      .fifo_push_data(fe_mt_in),
      .fifo_pop      (fe_mt_load),
      .fifo_pop_data (fe_mt_fifo_head),
      .fifo_full     (fe_mt_full),
      .fifo_empty    (fe_mt_fifo_empty),
      .fifo_count    (fe_mt_count)
  );

  assign fe_mt_fifo_push = fe_mt_push && !fe_mt_bypass;
  assign fe_mt_ready = fe_mt_open;

  // Predict a full queue for the next cycle
  // The readies come straight from flops rather than from the alive flag,
  // whose fan-out is too slow for the port budget. Each prediction follows
  // the queue's own push and pop rules.
  assign fe_rq_full_next = fe_rq_full ? !(fe_rq_fifo_pop && !fe_rq_fifo_empty) :
      (fe_rq_count == RQ_LAST) && fe_rq_fifo_push && !(fe_rq_fifo_pop && !fe_rq_fifo_empty);
  assign fe_st_full_next = fe_st_full ? !(fe_st_load && !fe_st_fifo_empty) :
      (fe_st_count == ST_LAST) && fe_st_fifo_push && !(fe_st_load && !fe_st_fifo_empty);
  assign fe_mt_full_next = fe_mt_full ? !(fe_mt_load && !fe_mt_fifo_empty) :
      (fe_mt_count == MT_LAST) && fe_mt_fifo_push && !(fe_mt_load && !fe_mt_fifo_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_rq_open <= 1'b0;
      fe_st_open <= 1'b0;
      fe_mt_open <= 1'b0;
    end else begin
      fe_rq_open <= !fe_rq_full_next;
      fe_st_open <= !fe_st_full_next;
      fe_mt_open <= !fe_mt_full_next;
    end
  end
  assign {fe_mt_op, fe_mt_set, fe_mt_way, fe_mt_by_range, fe_mt_base, fe_mt_limit} = fe_mt_head;

  // Gather the ops in P1 to P4
  assign fe_hist_valid = {fe_valid_p4, fe_valid_p3, fe_valid_p2, fe_op_valid_p1};
  assign fe_hist_set = {fe_set_p4, fe_set_p3, fe_set_p2, fe_op_addr_p1[SET_W-1:0]};
  assign fe_hist_stash = {fe_stash_p4, fe_stash_p3, fe_stash_p2, (fe_op_kind_p1 == OPK_STASH)};

  // Check bank and set rules per candidate
  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_in_chk (
      .chk_set       (ms_in_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_in_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_cp_chk (
      .chk_set       (sn_cp_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_cp_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_wd_chk (
      .chk_set       (wb_wd_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_wd_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_sc_chk (
      .chk_set       (dc_sc_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_sc_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_mt_chk (
      .chk_set       (fe_mt_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_mt_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_st_chk (
      .chk_set       (fe_st_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_st_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_rq_chk (
      .chk_set       (fe_rq_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_rq_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_rq2_chk (
      .chk_set       (fe_rq2_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_rq2_block_p0)
  );

  assign fe_room_ok = (rs_room >= ROOM_RESV);

  // Find candidates
  // A request to a line with parked ops needs no pipeline slot, because it
  // goes straight into its wait-buffer slot behind them.
  assign fe_serve_p0 = fe_alive && !fe_init_active;
  assign fe_in_cand_p0 = fe_serve_p0 && ms_in_valid && !fe_in_block_p0;
  assign fe_cp_cand_p0 = fe_serve_p0 && sn_cp_valid && !fe_cp_block_p0;
  assign fe_wd_cand_p0 = fe_serve_p0 && wb_wd_valid && !fe_wd_block_p0;
  assign fe_sc_cand_p0 = fe_serve_p0 && dc_sc_valid && !fe_sc_block_p0;
  assign fe_rp_cand_p0 = fe_serve_p0 && fe_wt_rp_valid;
  assign fe_mt_cand_p0 = fe_serve_p0 && !fe_mt_empty && !fe_mt_block_p0;
  assign fe_st_cand_p0 = fe_serve_p0 && !fe_st_empty && fe_wt_free_any &&
      (fe_st_behind_p0 || !fe_st_block_p0);
  assign fe_rq_cand_p0 = fe_serve_p0 && !fe_rq_empty && fe_wt_free_any &&
      (fe_rq_behind_p0 || (!fe_rq_block_p0 && fe_room_ok));

  // Let the next request pass a head held by the bank or set rules
  // Only a request to another line with no waiting op passes, which keeps
  // per-line order. Parks already reorder requests to different lines.
  assign fe_rq2_cand_p0 = fe_serve_p0 && !fe_rq_empty && !fe_rq_fifo_empty && fe_wt_free_any &&
      fe_room_ok && fe_rq_block_p0 && !fe_rq_behind_p0 && !fe_rq2_block_p0 &&
      !fe_rq2_behind_p0 && (fe_rq2_addr != fe_rq_addr);
  assign fe_rq_any_cand_p0 = fe_rq_cand_p0 || fe_rq2_cand_p0;

  // Grant one op by priority
  // Completions go first because they free entries and never park. Maintenance
  // takes idle slots and jumps ahead of replays and requests after seven
  // slots without a turn. A core replay takes turns with stash requests like
  // a new core request, since blocked requests also replay.
  assign fe_done_any_p0 = fe_in_cand_p0 || fe_cp_cand_p0 || fe_wd_cand_p0 || fe_sc_cand_p0;
  assign fe_mt_force_p0 = fe_mt_cand_p0 && (fe_mt_starve == STARVE_MAX);
  assign fe_rp_yield_p0 = fe_st_cand_p0 && fe_st_turn && !fe_wt_rp_stash;
  assign fe_rp_go_p0 = fe_rp_cand_p0 && !fe_rp_yield_p0;
  assign fe_upper_p0 = fe_done_any_p0 || fe_mt_force_p0 || fe_rp_go_p0;

  assign fe_init_win_p0 = fe_alive && fe_init_active && (fe_init_phase != INIT_SKIP);
  assign fe_in_win_p0 = fe_in_cand_p0;
  assign fe_cp_win_p0 = fe_cp_cand_p0 && !fe_in_cand_p0;
  assign fe_wd_win_p0 = fe_wd_cand_p0 && !fe_in_cand_p0 && !fe_cp_cand_p0;
  assign fe_sc_win_p0 = fe_sc_cand_p0 && !fe_in_cand_p0 && !fe_cp_cand_p0 && !fe_wd_cand_p0;
  assign fe_rp_win_p0 = fe_rp_go_p0 && !fe_done_any_p0 && !fe_mt_force_p0;
  assign fe_st_win_p0 = fe_st_cand_p0 && !fe_upper_p0 && (!fe_rq_any_cand_p0 || fe_st_turn);
  assign fe_rq_win_p0 = fe_rq_any_cand_p0 && !fe_upper_p0 && (!fe_st_cand_p0 || !fe_st_turn);
  assign fe_mt_win_p0 = fe_mt_cand_p0 && !fe_done_any_p0 &&
      (fe_mt_force_p0 || !(fe_rp_cand_p0 || fe_st_cand_p0 || fe_rq_any_cand_p0));

  // Select the head or the second request
  assign fe_rq_take2 = fe_rq_win_p0 && !fe_rq_cand_p0;
  assign fe_rq_sel_behind = fe_rq_behind_p0 && !fe_rq_take2;
  assign fe_rq_sel_core = fe_rq_take2 ? fe_rq2_core : fe_rq_core;
  assign fe_rq_sel_op = fe_rq_take2 ? fe_rq2_op : fe_rq_op;
  assign fe_rq_sel_addr = fe_rq_take2 ? fe_rq2_addr : fe_rq_addr;
  assign fe_rq_sel_beat = fe_rq_take2 ? fe_rq2_beat : fe_rq_beat;
  assign fe_rq_sel_txid = fe_rq_take2 ? fe_rq2_txid : fe_rq_txid;
  assign fe_rq_sel_part = fe_rq_take2 ? fe_rq2_part : fe_rq_part;

  assign fe_issue_p0 = fe_init_win_p0 || fe_done_any_p0 || fe_rp_win_p0 || fe_mt_win_p0 ||
      (fe_st_win_p0 && !fe_st_behind_p0) || (fe_rq_win_p0 && !fe_rq_sel_behind);

  // Hand back the sources
  assign fe_in_ready = fe_in_win_p0;
  assign fe_cp_ready = fe_cp_win_p0;
  assign fe_wd_ready = fe_wd_win_p0;
  assign fe_sc_ready = fe_sc_win_p0;
  assign fe_rq_issue_pop = fe_rq_win_p0 && !fe_rq_take2;
  assign fe_rq_pop = fe_rq_issue_pop || fe_rq_divert;

  // Find a held set for the head
  always @* begin
    fe_rq_set_held_p0 = 1'b0;
    for (hist = 0; hist < 4; hist = hist + 1) begin
      if (fe_hist_valid[hist] && (fe_hist_set[hist*SET_W+:SET_W] == fe_rq_addr[SET_W-1:0])) begin
        fe_rq_set_held_p0 = 1'b1;
      end
    end
  end

  // Move a head held only by the bank rules into the wait buffer
  // It then replays with the ready slots instead of holding the requests
  // behind it. No stage holds its set and no replay of its line starts now,
  // which means no older op on its line is in flight. A later request to the
  // line queues behind its slot.
  assign fe_rq_divert = fe_serve_p0 && !fe_rq_empty && fe_wt_free_any && fe_rq_block_p0 &&
      !fe_rq_behind_p0 && !fe_rq_set_held_p0 && !fe_rq_win_p0 && !fe_st_win_p0 &&
      !(fe_rp_win_p0 && (fe_wt_rp_addr == fe_rq_addr));
  assign fe_st_pop = fe_st_win_p0;
  assign fe_mt_pop = fe_mt_win_p0;

  // Reserve response room for core ops
  assign fe_rs_resv = (fe_rq_win_p0 && !fe_rq_sel_behind) || (fe_rp_win_p0 && !fe_wt_rp_stash);

  // Track fairness and the maintenance share
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_st_turn   <= 1'b0;
      fe_mt_starve <= {STARVE_W{1'b0}};
    end else begin
      if (fe_st_win_p0) fe_st_turn <= 1'b0;
      else if (fe_rq_win_p0 || (fe_rp_win_p0 && !fe_wt_rp_stash)) fe_st_turn <= 1'b1;

      if (fe_mt_win_p0) fe_mt_starve <= {STARVE_W{1'b0}};
      else if (fe_serve_p0 && !fe_mt_empty && fe_mt_starve != STARVE_MAX)
        fe_mt_starve <= fe_mt_starve + STARVE_ONE;
    end
  end

  // Walk every set after reset
  // The walk goes through the sets in order, so every fourth op after an op
  // uses its bank. Skipping every fifth cycle keeps the tag bank rule without
  // a compare, which keeps the set counter off the arbitration path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_init_active <= 1'b1;
      fe_init_set    <= {SET_W{1'b0}};
      fe_init_phase  <= {INIT_PHASE_W{1'b0}};
    end else if (fe_alive && fe_init_active) begin
      fe_init_phase <= (fe_init_phase == INIT_SKIP) ? {INIT_PHASE_W{1'b0}} :
          fe_init_phase + INIT_PHASE_ONE;
      if (fe_init_win_p0) begin
        fe_init_set <= fe_init_set + SET_ONE;
        if (fe_init_set == SET_LAST) fe_init_active <= 1'b0;
      end
    end
  end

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
      .fe_wt_alloc_pin   (fe_st_pin),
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
      .tp_gt_free        (tp_gt_free)
  );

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
      fe_saved_p1      <= 1'b0;
    end else begin
      fe_op_valid_p1  <= fe_issue_p0;
      fe_op_replay_p1 <= fe_rp_win_p0;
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

      // Select the line or set
      fe_op_addr_p1 <=
          ({LINE_W{fe_init_win_p0}} & {{(LINE_W - SET_W) {1'b0}}, fe_init_set}) |
          ({LINE_W{fe_in_win_p0}} & ms_in_addr) |
          ({LINE_W{fe_cp_win_p0}} & sn_cp_addr) |
          ({LINE_W{fe_wd_win_p0}} & wb_wd_addr) |
          ({LINE_W{fe_sc_win_p0}} & dc_sc_addr) |
          ({LINE_W{fe_rp_win_p0}} & fe_wt_rp_addr) |
          ({LINE_W{fe_mt_win_p0}} & {{(LINE_W - SET_W) {1'b0}}, fe_mt_set}) |
          ({LINE_W{fe_st_win_p0}} & fe_st_addr) |
          ({LINE_W{fe_rq_win_p0}} & fe_rq_sel_addr);

      // Select the request fields
      fe_op_slot_p1 <= fe_rp_win_p0 ? fe_wt_rp_slot : fe_wt_free_slot;
      fe_op_core_p1 <= fe_rp_win_p0 ? fe_wt_rp_core : (fe_wd_win_p0 ? wb_wd_core : fe_rq_sel_core);
      fe_op_req_p1 <= fe_rp_win_p0 ? fe_wt_rp_req : fe_rq_sel_op;
      fe_op_beat_p1 <= fe_rp_win_p0 ? fe_wt_rp_beat : fe_rq_sel_beat;
      fe_op_txid_p1 <= fe_rp_win_p0 ? fe_wt_rp_txid : fe_rq_sel_txid;
      fe_op_pin_p1 <= fe_rp_win_p0 ? fe_wt_rp_pin : fe_st_pin;
      fe_op_part_p1 <=
          ({PART_W{fe_rp_win_p0}} & fe_wt_rp_part) |
          ({PART_W{fe_in_win_p0}} & ms_in_part) |
          ({PART_W{fe_st_win_p0}} & fe_st_part) |
          ({PART_W{fe_rq_win_p0}} & fe_rq_sel_part);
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

  // Follow the ops through P2 to P4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_p2 <= 1'b0;
      fe_valid_p3 <= 1'b0;
      fe_valid_p4 <= 1'b0;
      fe_set_p2   <= {SET_W{1'b0}};
      fe_set_p3   <= {SET_W{1'b0}};
      fe_set_p4   <= {SET_W{1'b0}};
      fe_stash_p2 <= 1'b0;
      fe_stash_p3 <= 1'b0;
      fe_stash_p4 <= 1'b0;
    end else begin
      fe_valid_p2 <= fe_op_valid_p1;
      fe_valid_p3 <= fe_valid_p2;
      fe_valid_p4 <= fe_valid_p3;
      fe_set_p2   <= fe_op_addr_p1[SET_W-1:0];
      fe_set_p3   <= fe_set_p2;
      fe_set_p4   <= fe_set_p3;
      fe_stash_p2 <= fe_op_valid_p1 && (fe_op_kind_p1 == OPK_STASH);
      fe_stash_p3 <= fe_stash_p2;
      fe_stash_p4 <= fe_stash_p3;
    end
  end

endmodule
