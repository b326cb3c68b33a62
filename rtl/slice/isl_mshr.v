// MSHR and fill unit

module isl_mshr (
    clk,
    rst_n,
    ms_free,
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
    ms_mergeable,
    ms_class,
    ms_pf,
    ms_pf_tgt,
    ms_arrived,
    ms_cancel,
    ms_pf_open,
    tp_ms_cancel_valid,
    tp_ms_cancel_idx,
    tp_ms_cancel_addr,
    tp_lk_addr_p1,
    ms_lk_hit_p2,
    ms_lk_idx_p2,
    ms_lk_ib_hit_p2,
    ms_lk_wmask_p2,
    ms_lk_ib_pf_p2,
    ms_ar_valid,
    wb_ar_ready,
    ms_ar_idx,
    ms_ar_addr,
    ms_ar_beat,
    ms_ar_part,
    ms_ar_none,
    ms_ar_debit,
    ms_ar_pf,
    wb_rin_valid,
    wb_rin_id,
    wb_fb_valid,
    ms_fb_ready,
    wb_fb_id,
    wb_fb_data,
    wb_fb_resp,
    wb_fb_last,
    wb_fb_poison,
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
    ms_rel_valid,
    ms_rel_addr,
    ms_err_valid,
    ms_err_kind,
    ms_err_addr,
    ms_err_info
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
  // The prefetch MSHR cap is checked by the bound assertions only.
  /* verilator lint_off UNUSEDPARAM */
  parameter P_PF_MSHRS = 8;
  /* verilator lint_on UNUSEDPARAM */

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam MERGE_W = (MSHR_MERGE > 1) ? $clog2(MSHR_MERGE) : 1;
  localparam STASH_W = LINE_BITS + LINE_BYTES;
  localparam ERR_KIND_W = 3;
  localparam ERR_INFO_W = 16;
  localparam [ERR_KIND_W-1:0] ERR_KIND_MEM = ERR_MEM_READ;

  input wire clk;
  input wire rst_n;

  // Allocation and merge
  output wire [P_MSHRS-1:0] ms_free;
  input wire tp_ms_alloc_valid;
  input wire [MSHR_W-1:0] tp_ms_alloc_idx;
  input wire [LINE_W-1:0] tp_ms_alloc_addr;
  input wire [WAY_W-1:0] tp_ms_alloc_way;
  input wire [MSK_W-1:0] tp_ms_alloc_kind;
  input wire [CORE_W-1:0] tp_ms_alloc_core;
  input wire [TXID_W-1:0] tp_ms_alloc_txid;
  input wire tp_ms_alloc_beat;
  input wire [GNT_W-1:0] tp_ms_alloc_grant;
  input wire [GRANT_W-1:0] tp_ms_alloc_gidx;
  input wire [PART_W-1:0] tp_ms_alloc_part;
  input wire tp_ms_alloc_none;
  input wire tp_ms_alloc_debit;
  input wire [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  input wire [LINE_BITS-1:0] tp_ms_alloc_data;
  input wire [LINE_BYTES-1:0] tp_ms_alloc_mask;
  input wire tp_ms_merge_valid;
  input wire [MSHR_W-1:0] tp_ms_merge_idx;
  input wire [CORE_W-1:0] tp_ms_merge_core;
  input wire [TXID_W-1:0] tp_ms_merge_txid;
  input wire [GRANT_W-1:0] tp_ms_merge_gidx;
  output wire [P_MSHRS-1:0] ms_mergeable;
  output wire [P_MSHRS*GNT_W-1:0] ms_class;

  // Prefetch fills and their cancel
  output reg [P_MSHRS-1:0] ms_pf;
  output wire [P_MSHRS-1:0] ms_pf_tgt;
  output reg [P_MSHRS-1:0] ms_arrived;
  output reg [P_MSHRS-1:0] ms_cancel;
  output reg [MSHR_W:0] ms_pf_open;
  input wire tp_ms_cancel_valid;
  input wire [MSHR_W-1:0] tp_ms_cancel_idx;
  input wire [LINE_W-1:0] tp_ms_cancel_addr;

  // Hazard lookup
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  output reg ms_lk_hit_p2;
  output reg [MSHR_W-1:0] ms_lk_idx_p2;
  output reg ms_lk_ib_hit_p2;
  output reg [P_WAYS-1:0] ms_lk_wmask_p2;
  output reg ms_lk_ib_pf_p2;

  // Memory reads and fill beats
  output wire ms_ar_valid;
  input wire wb_ar_ready;
  output wire [MSHR_W-1:0] ms_ar_idx;
  output wire [LINE_W-1:0] ms_ar_addr;
  output wire ms_ar_beat;
  output wire [PART_W-1:0] ms_ar_part;
  output wire ms_ar_none;
  output wire ms_ar_debit;
  output wire ms_ar_pf;
  input wire wb_rin_valid;
  input wire [MSHR_W-1:0] wb_rin_id;
  input wire [MSHR_W-1:0] wb_fb_id;
  input wire wb_fb_valid;
  output wire ms_fb_ready;
  input wire [BEAT_BITS-1:0] wb_fb_data;
  input wire [1:0] wb_fb_resp;
  input wire wb_fb_last;
  input wire wb_fb_poison;

  // Critical lane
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

  // Install op and release
  output wire ms_in_valid;
  input wire fe_in_ready;
  output wire [LINE_W-1:0] ms_in_addr;
  output wire [LINE_BITS-1:0] ms_in_data;
  output wire [1:0] ms_in_poison;
  output wire [P_CORES-1:0] ms_in_tgt;
  output wire [GNT_W-1:0] ms_in_grant;
  output wire ms_in_dirty;
  output wire ms_in_err;
  output wire ms_in_sack;
  output wire [STASH_TAG_W-1:0] ms_in_stag;
  output wire [PART_W-1:0] ms_in_part;
  output wire [P_GRANTS-1:0] ms_in_gdrop;
  output wire ms_rel_valid;
  output wire [LINE_W-1:0] ms_rel_addr;

  // Memory read error events
  output reg ms_err_valid;
  output wire [ERR_KIND_W-1:0] ms_err_kind;
  output reg [LINE_W-1:0] ms_err_addr;
  output reg [ERR_INFO_W-1:0] ms_err_info;

  // MSHR table
  reg [P_MSHRS-1:0] ms_valid;
  reg [P_MSHRS-1:0] ms_started;
  reg [P_MSHRS-1:0] ms_decerr;
  reg [P_MSHRS-1:0] ms_first_poison;
  reg [P_MSHRS-1:0] ms_merged;
  reg [P_MSHRS-1:0] ms_merge_open;
  reg [P_MSHRS-1:0] ms_crit_beat;
  reg [P_MSHRS-1:0] ms_ar_pend;
  reg [LINE_W-1:0] ms_addr[0:P_MSHRS-1];
  reg [WAY_W-1:0] ms_way[0:P_MSHRS-1];
  reg [MSK_W-1:0] ms_kind[0:P_MSHRS-1];
  reg [GNT_W-1:0] ms_grant[0:P_MSHRS-1];
  reg [PART_W-1:0] ms_part[0:P_MSHRS-1];
  reg [P_MSHRS-1:0] ms_none;
  reg [P_MSHRS-1:0] ms_debit;
  reg [STASH_TAG_W-1:0] ms_stag[0:P_MSHRS-1];
  reg [P_CORES-1:0] ms_tgt[0:P_MSHRS-1];
  reg [P_CORES*TXID_W-1:0] ms_txid[0:P_MSHRS-1];
  reg [P_CORES*GRANT_W-1:0] ms_gidx[0:P_MSHRS-1];

  // Next table state and its copy for the beat in the R register
  wire [P_MSHRS-1:0] ms_started_nx;
  wire [P_MSHRS-1:0] ms_decerr_nx;
  wire [P_MSHRS-1:0] ms_crit_nx;
  wire [P_CORES-1:0] ms_tgt_nx[0:P_MSHRS-1];
  wire [P_CORES*TXID_W-1:0] ms_txid_nx[0:P_MSHRS-1];
  wire [P_CORES*GRANT_W-1:0] ms_gidx_nx[0:P_MSHRS-1];
  wire [MSHR_W-1:0] ms_st_sel;
  wire ms_sel_alloc;
  wire ms_sel_merge;
  wire ms_sel_first;
  wire [GNT_W-1:0] ms_sel_grant;
  wire ms_sel_merged;
  wire [GNT_W-1:0] ms_sel_class;
  wire [P_CORES-1:0] ms_sel_tgt;
  wire [P_CORES*TXID_W-1:0] ms_sel_txid_row;
  wire [P_CORES*GRANT_W-1:0] ms_sel_gidx_row;
  wire [P_CORES*TXID_W-1:0] ms_sel_txid;
  wire [P_CORES*GRANT_W-1:0] ms_sel_gidx;
  wire ms_head_open;
  wire ms_st_load;
  wire [LINE_W-1:0] ms_sel_addr;
  wire [WAY_W-1:0] ms_sel_way;
  wire ms_sel_stash;
  wire [STASH_TAG_W-1:0] ms_sel_stag;
  wire [PART_W-1:0] ms_sel_part;
  wire ms_sel_fpoison;
  reg [MSHR_W-1:0] ms_st_idx;
  reg ms_st_first;
  reg [LINE_W-1:0] ms_st_addr;
  reg [WAY_W-1:0] ms_st_way;
  reg ms_st_stash;
  reg [STASH_TAG_W-1:0] ms_st_stag;
  reg [PART_W-1:0] ms_st_part;
  reg ms_st_fpoison;
  reg ms_hn_q;
  wire ms_hn_free;
  wire [P_MSHRS-1:0] ms_hn_onehot;
  reg ms_st_decerr;
  reg ms_st_crit;
  reg [GNT_W-1:0] ms_st_class;
  reg [P_CORES-1:0] ms_st_tgt;
  reg [P_CORES*TXID_W-1:0] ms_st_txid;
  reg [P_CORES*GRANT_W-1:0] ms_st_gidx;
  wire ms_sel_pf;
  wire ms_sel_cancel;
  reg ms_st_pf;
  reg ms_st_cancel;

  // Prefetch allocation and cancel
  wire ms_alloc_pf;
  wire ms_alloc_beat;
  wire ms_alloc_untargeted;
  wire ms_pf_freed;
  wire ms_cx_hit;
  wire ms_cx_copy;
  wire ms_cx_lk;

  // Steer of the beat in the R register
  wire [MSHR_W-1:0] ms_fb_idx;
  reg [HOME_IDX_W-1:0] ms_fb_idx_ext;
  wire ms_fb_first;
  wire ms_fb_decerr;
  wire ms_fb_slverr;
  wire ms_fb_merge_now;
  wire [P_CORES-1:0] ms_merge_core_onehot;
  wire [P_CORES-1:0] ms_alloc_core_onehot;
  wire [P_CORES-1:0] ms_fb_tgt;
  wire [P_CORES*TXID_W-1:0] ms_fb_txid;
  wire [P_CORES*GRANT_W-1:0] ms_fb_gidx;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_fb_home;
  reg [P_GRANTS-1:0] ms_fb_gdrop;
  wire [GNT_W-1:0] ms_fb_grant;
  wire ms_fb_beat;
  wire ms_fb_poison;
  wire ms_fb_err;
  wire ms_fb_to_crit;
  wire ms_fb_to_fill;
  wire ms_fb_take;
  wire ms_crit_take;
  wire ms_crit_room;
  wire [P_CORES-1:0] ms_crit_pend;
  // verilator lint_off UNUSEDSIGNAL
  // Only the critical lane's waiting cores gate the R register.
  wire [P_CORES-1:0] ms_fill_pend;
  // verilator lint_on UNUSEDSIGNAL
  wire ms_fb_overtake;
  wire ms_fill_room;
  wire ms_ib_room;

  // Last beat stage
  reg ms_l1_valid;
  reg ms_l1_beat;
  reg ms_l1_poison;
  reg ms_l1_first_poison;
  reg ms_l1_stash;
  reg [BEAT_BITS-1:0] ms_l1_data;
  wire [BEAT_BITS-1:0] ms_first_data;
  wire [STASH_W-1:0] ms_stash_rd;
  reg [LINE_BITS-1:0] ms_l1_line;
  reg [1:0] ms_l1_line_poison;

  // Lookup and read request
  reg ms_lk_hit;
  reg [MSHR_W-1:0] ms_lk_idx;
  reg [P_WAYS-1:0] ms_lk_wmask;
  wire ms_ib_lk_hit;
  wire [P_WAYS-1:0] ms_ib_lk_wmask;
  wire ms_hd_lk_hit;
  reg [P_WAYS-1:0] ms_hd_lk_wmask;
  wire [P_MSHRS-1:0] ms_ar_gnt;
  wire ms_ar_load;
  wire ms_ar_now;
  reg ms_ar_q;
  reg [MSHR_W-1:0] ms_ar_idx_q;
  reg [LINE_W-1:0] ms_ar_addr_q;
  reg ms_ar_beat_q;
  reg [PART_W-1:0] ms_ar_part_q;
  reg ms_ar_none_q;
  reg ms_ar_debit_q;
  reg ms_ar_pf_q;
  reg [MSHR_W-1:0] ms_ar_pick_idx;
  reg [LINE_W-1:0] ms_ar_pick_addr;
  reg ms_ar_pick_beat;
  reg [PART_W-1:0] ms_ar_pick_part;
  reg ms_ar_pick_none;
  reg ms_ar_pick_debit;
  reg ms_ar_pick_pf;
  wire ms_ib_lk_pf;
  wire ms_hd_lk_pf;

  integer gdrop_core;
  integer ar_entry;
  integer charge_entry;
  integer lk_entry;
  integer merge_byte;
  genvar gi;
  genvar gc;

  // Open a prefetch fill with no target, reading from beat 0
  assign ms_alloc_pf = tp_ms_alloc_valid && (tp_ms_alloc_kind == MSK_PF);
  assign ms_alloc_beat = tp_ms_alloc_beat && (tp_ms_alloc_kind != MSK_PF);
  assign ms_alloc_untargeted = (tp_ms_alloc_kind == MSK_STASH) || (tp_ms_alloc_kind == MSK_PF);

  // Find the fill a cancel names
  // The named entry is cancelled only while it still holds the line. A fill that has moved on
  // is found by its line in the held last beat or in the install buffer.
  assign ms_cx_hit = tp_ms_cancel_valid && ms_valid[tp_ms_cancel_idx] &&
      (ms_addr[tp_ms_cancel_idx] == tp_ms_cancel_addr);
  assign ms_cx_copy = tp_ms_cancel_valid && (ms_st_addr == tp_ms_cancel_addr);
  assign ms_cx_lk = tp_ms_cancel_valid && (tp_ms_cancel_addr == tp_lk_addr_p1);

  // Free an entry as its last beat enters the R register
  // The beat carries a copy of every field it still needs, so the entry can be allocated
  // again while the beat waits for its lanes. A stash entry waits for the take instead,
  // because a new stash allocation would overwrite its stash data row first.
  assign ms_hn_free = ms_hn_q && wb_fb_valid && wb_fb_last && !ms_st_stash;
  assign ms_hn_onehot = ms_hn_free ? ({{(P_MSHRS - 1) {1'b0}}, 1'b1} << wb_fb_id) : {P_MSHRS{1'b0}};
  assign ms_free = ~ms_valid | ms_hn_onehot;
  assign ms_mergeable = ms_merge_open;
  assign ms_err_kind = ERR_KIND_MEM;

  // Decode the beat in the R register
  assign ms_fb_idx = wb_fb_id;
  assign ms_fb_first = ms_st_first;
  assign ms_fb_decerr = (wb_fb_resp == AXI_RESP_DECERR);
  assign ms_fb_slverr = (wb_fb_resp == AXI_RESP_SLVERR);
  // Let a merge land only on a first beat
  // A held last beat may share its index with the next fill.
  assign ms_fb_merge_now = tp_ms_merge_valid && (tp_ms_merge_idx == ms_st_idx) && ms_st_first;
  assign ms_fb_err = ms_fb_first ? ms_fb_decerr : ms_st_decerr;
  assign ms_fb_beat = ms_fb_first ? ms_st_crit : !ms_st_crit;

  // A late DECERR is treated as SLVERR because a grant has already gone out.
  assign ms_fb_poison = wb_fb_poison || ms_fb_slverr || (ms_fb_decerr && !ms_fb_first);

  generate
    for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_merge_core
      assign ms_merge_core_onehot[gc] = (tp_ms_merge_core == gc[CORE_W-1:0]);
      assign ms_alloc_core_onehot[gc] = (tp_ms_alloc_core == gc[CORE_W-1:0]);
    end
  endgenerate

  // Copy the entry of the beat entering R, so the lanes start from registers
  // The copy reads the registered table at the selected entry and applies this cycle's
  // allocation, merge and first beat itself, which keeps RID off the next-state logic.
  // Whenever the R register can load, the copy follows the ID offered to it, whether or
  // not a beat arrives, so m_rvalid stays off the table read. A held first beat is read
  // again every cycle for late merges, and a held last beat keeps its copy, because its
  // entry may already belong to the next fill.
  assign ms_head_open = !wb_fb_valid || ms_fb_ready;
  assign ms_st_load = ms_head_open || ms_st_first;
  assign ms_st_sel = ms_head_open ? wb_rin_id : ms_st_idx;
  assign ms_sel_alloc = tp_ms_alloc_valid && (tp_ms_alloc_idx == ms_st_sel);
  assign ms_sel_merge = tp_ms_merge_valid && (tp_ms_merge_idx == ms_st_sel);
  assign ms_sel_first = ms_fb_take && ms_fb_first && (ms_fb_idx == ms_st_sel);
  assign ms_sel_grant = ms_sel_alloc ? tp_ms_alloc_grant : ms_grant[ms_st_sel];
  assign ms_sel_merged = !ms_sel_alloc && (ms_merged[ms_st_sel] || ms_sel_merge);
  assign ms_sel_class = (ms_sel_grant == GNT_RO) ? GNT_RO : (ms_sel_merged ? GNT_S : ms_sel_grant);
  assign ms_sel_tgt = ms_sel_alloc ?
      (ms_alloc_untargeted ? {P_CORES{1'b0}} : ms_alloc_core_onehot) :
      (ms_tgt[ms_st_sel] | (ms_sel_merge ? ms_merge_core_onehot : {P_CORES{1'b0}}));
  assign ms_sel_txid_row = ms_txid[ms_st_sel];
  assign ms_sel_gidx_row = ms_gidx[ms_st_sel];
  assign ms_sel_addr = ms_sel_alloc ? tp_ms_alloc_addr : ms_addr[ms_st_sel];
  assign ms_sel_way = ms_sel_alloc ? tp_ms_alloc_way : ms_way[ms_st_sel];
  assign ms_sel_stash = ms_sel_alloc ? (tp_ms_alloc_kind == MSK_STASH) :
      (ms_kind[ms_st_sel] == MSK_STASH);
  assign ms_sel_stag = ms_sel_alloc ? tp_ms_alloc_stag : ms_stag[ms_st_sel];
  assign ms_sel_part = ms_sel_alloc ? tp_ms_alloc_part : ms_part[ms_st_sel];
  assign ms_sel_fpoison = !ms_sel_alloc && (ms_sel_first ? ms_fb_poison :
      ms_first_poison[ms_st_sel]);
  assign ms_sel_pf = ms_sel_alloc ? (tp_ms_alloc_kind == MSK_PF) : ms_pf[ms_st_sel];
  assign ms_sel_cancel = !ms_sel_alloc && (ms_cancel[ms_st_sel] ||
      (ms_cx_hit && (tp_ms_cancel_idx == ms_st_sel)));

  generate
    for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_sel_core
      wire ms_alloc_slot = ms_sel_alloc && ms_alloc_core_onehot[gc];
      wire ms_merge_slot = ms_sel_merge && ms_merge_core_onehot[gc];
      assign ms_sel_txid[gc*TXID_W+:TXID_W] = ms_alloc_slot ? tp_ms_alloc_txid :
          (ms_merge_slot ? tp_ms_merge_txid : ms_sel_txid_row[gc*TXID_W+:TXID_W]);
      assign ms_sel_gidx[gc*GRANT_W+:GRANT_W] = ms_alloc_slot ? tp_ms_alloc_gidx :
          (ms_merge_slot ? tp_ms_merge_gidx : ms_sel_gidx_row[gc*GRANT_W+:GRANT_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_st_idx <= {MSHR_W{1'b0}};
      ms_st_first <= 1'b0;
      ms_st_decerr <= 1'b0;
      ms_st_crit <= 1'b0;
      ms_st_class <= GNT_NONE;
      ms_st_tgt <= {P_CORES{1'b0}};
      ms_st_txid <= {(P_CORES * TXID_W) {1'b0}};
      ms_st_gidx <= {(P_CORES * GRANT_W) {1'b0}};
      ms_st_stash <= 1'b0;
      ms_st_fpoison <= 1'b0;
      ms_st_pf <= 1'b0;
      ms_st_cancel <= 1'b0;
      ms_hn_q <= 1'b0;
    end else if (ms_st_load) begin
      ms_hn_q <= wb_rin_valid;
      ms_st_idx <= ms_st_sel;
      ms_st_stash <= ms_sel_stash;
      ms_st_fpoison <= ms_sel_fpoison;
      ms_st_pf <= ms_sel_pf;
      ms_st_cancel <= ms_sel_cancel;
      ms_st_first <= ms_sel_alloc || !(ms_started[ms_st_sel] || ms_sel_first);
      ms_st_decerr <= !ms_sel_alloc && (ms_sel_first ? ms_fb_decerr : ms_decerr[ms_st_sel]);
      ms_st_crit <= ms_sel_alloc ? ms_alloc_beat : ms_crit_beat[ms_st_sel];
      ms_st_class <= ms_sel_class;
      ms_st_tgt <= ms_sel_tgt;
      ms_st_txid <= ms_sel_txid;
      ms_st_gidx <= ms_sel_gidx;
    end else begin
      ms_hn_q <= 1'b0;
      ms_st_cancel <= ms_st_cancel || ms_cx_copy;
    end
  end

  // Keep the line fields of the copy
  always @(posedge clk) begin
    if (ms_st_load) begin
      ms_st_addr <= ms_sel_addr;
      ms_st_way  <= ms_sel_way;
      ms_st_stag <= ms_sel_stag;
      ms_st_part <= ms_sel_part;
    end
  end

  // Add a merge that lands in the cycle its first beat is steered
  assign ms_fb_tgt = ms_st_tgt | (ms_fb_merge_now ? ms_merge_core_onehot : {P_CORES{1'b0}});

  generate
    for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_fb_core
      wire ms_take_merge = ms_fb_merge_now && ms_merge_core_onehot[gc];
      assign ms_fb_txid[gc*TXID_W+:TXID_W] = ms_take_merge ? tp_ms_merge_txid :
          ms_st_txid[gc*TXID_W+:TXID_W];
      assign ms_fb_gidx[gc*GRANT_W+:GRANT_W] = ms_take_merge ? tp_ms_merge_gidx :
          ms_st_gidx[gc*GRANT_W+:GRANT_W];
    end
  endgenerate

  // Give every target S once a merge happened
  assign ms_fb_grant = (ms_st_class == GNT_RO) ? GNT_RO : (ms_fb_merge_now ? GNT_S : ms_st_class);

  // Build home tags
  generate
    for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_fb_home
      reg [HOME_IDX_W-1:0] ms_gidx_ext;
      always @* begin
        ms_gidx_ext = {HOME_IDX_W{1'b0}};
        ms_gidx_ext[GRANT_W-1:0] = ms_fb_gidx[gc*GRANT_W+:GRANT_W];
      end
      assign ms_fb_home[gc*HOME_LOCAL_W+:HOME_LOCAL_W] = (ms_fb_grant == GNT_RO) ?
          {HOME_LOCAL_W{1'b0}} : {HOME_GRANT, ms_gidx_ext};
    end
  endgenerate

  // Collect grant entries to drop on an error fill
  always @* begin
    ms_fb_gdrop = {P_GRANTS{1'b0}};
    for (gdrop_core = 0; gdrop_core < P_CORES; gdrop_core = gdrop_core + 1) begin
      if (ms_fb_tgt[gdrop_core] && (ms_fb_grant != GNT_RO)) begin
        ms_fb_gdrop[ms_fb_gidx[gdrop_core*GRANT_W+:GRANT_W]] = 1'b1;
      end
    end
  end

  // Pick the lane
  assign ms_fb_to_crit = ms_fb_first && !ms_fb_decerr && (ms_fb_tgt != {P_CORES{1'b0}});
  assign ms_fb_to_fill = (ms_fb_tgt != {P_CORES{1'b0}}) && (ms_fb_first ? ms_fb_decerr : !ms_fb_err);

  // Take the beat only when its lane and the install buffer have room
  assign ms_fb_ready = (!ms_fb_to_crit || ms_crit_room) && (!ms_fb_to_fill || ms_fill_room) &&
      (!wb_fb_last || ms_ib_room) && !ms_fb_overtake;

  // A later beat stays in the R register while the critical skid still owes one of its cores a
  // beat, because the crossbar would otherwise deliver it ahead of the critical beat.
  assign ms_fb_overtake = ms_fb_to_fill && !ms_fb_first &&
      ((ms_crit_pend & ms_fb_tgt) != {P_CORES{1'b0}});
  assign ms_fb_take = wb_fb_valid && ms_fb_ready;

  // Take a critical beat from its own terms
  // A beat for the critical lane is a first beat without DECERR, so it never goes to the fill
  // lane and never overtakes. Leaving those terms out keeps the fill lane's room and the
  // overtake check off the bypass path to the lane output.
  assign ms_crit_take = wb_fb_valid && ms_fb_to_crit && ms_crit_room && (!wb_fb_last || ms_ib_room);

  isl_fill_lane #(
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
  ) u_crit_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_beat_valid (ms_crit_take),
      .ms_beat_tgt   (ms_fb_tgt),
      .ms_beat_op    (RSP_DATA),
      .ms_beat_txid  (ms_fb_txid),
      .ms_beat_grant (ms_fb_grant),
      .ms_beat_idx   (ms_fb_beat),
      .ms_beat_last  (wb_fb_last),
      .ms_beat_poison(ms_fb_poison),
      .ms_beat_home  (ms_fb_home),
      .ms_beat_data  (wb_fb_data),
      .ms_lane_room  (ms_crit_room),
      .ms_lane_pend  (ms_crit_pend),
      .ms_lane_tgt   (ms_rc_tgt),
      .xb_lane_acc   (xb_rc_acc),
      .ms_lane_op    (ms_rc_op),
      .ms_lane_txid  (ms_rc_txid),
      .ms_lane_grant (ms_rc_grant),
      .ms_lane_beat  (ms_rc_beat),
      .ms_lane_last  (ms_rc_last),
      .ms_lane_poison(ms_rc_poison),
      .ms_lane_home  (ms_rc_home),
      .ms_lane_data  (ms_rc_data)
  );

  // An error response carries no grant, home or data.
  // The fill lane has no bypass, so ms_rf_* leave from skid registers at the cost of a cycle on
  // the second beat, which is off the critical-beat target.
  isl_fill_lane #(
      .P_CORES    (P_CORES),
      .P_SLICES   (P_SLICES),
      .P_SETS     (P_SETS),
      .P_WAYS     (P_WAYS),
      .P_MSHRS    (P_MSHRS),
      .P_WBS      (P_WBS),
      .P_WATS     (P_WATS),
      .P_SNPS     (P_SNPS),
      .P_WAITS    (P_WAITS),
      .P_GRANTS   (P_GRANTS),
      .P_PA       (P_PA),
      .LANE_BYPASS(0)
  ) u_fill_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_beat_valid (ms_fb_take && ms_fb_to_fill),
      .ms_beat_tgt   (ms_fb_tgt),
      .ms_beat_op    (ms_fb_first ? RSP_ERROR : RSP_DATA),
      .ms_beat_txid  (ms_fb_txid),
      .ms_beat_grant (ms_fb_first ? GNT_NONE : ms_fb_grant),
      .ms_beat_idx   (ms_fb_first ? 1'b0 : ms_fb_beat),
      .ms_beat_last  (ms_fb_first || wb_fb_last),
      .ms_beat_poison(!ms_fb_first && ms_fb_poison),
      .ms_beat_home  (ms_fb_first ? {(P_CORES * HOME_LOCAL_W) {1'b0}} : ms_fb_home),
      .ms_beat_data  (ms_fb_first ? {BEAT_BITS{1'b0}} : wb_fb_data),
      .ms_lane_room  (ms_fill_room),
      .ms_lane_pend  (ms_fill_pend),
      .ms_lane_tgt   (ms_rf_tgt),
      .xb_lane_acc   (xb_rf_acc),
      .ms_lane_op    (ms_rf_op),
      .ms_lane_txid  (ms_rf_txid),
      .ms_lane_grant (ms_rf_grant),
      .ms_lane_beat  (ms_rf_beat),
      .ms_lane_last  (ms_rf_last),
      .ms_lane_poison(ms_rf_poison),
      .ms_lane_home  (ms_rf_home),
      .ms_lane_data  (ms_rf_data)
  );

  // Update entry state
  generate
    for (gi = 0; gi < P_MSHRS; gi = gi + 1) begin : g_entry
      wire ms_alloc_here = tp_ms_alloc_valid && (tp_ms_alloc_idx == gi[MSHR_W-1:0]);
      wire ms_merge_here = tp_ms_merge_valid && (tp_ms_merge_idx == gi[MSHR_W-1:0]);
      wire ms_beat_here = ms_fb_take && (ms_fb_idx == gi[MSHR_W-1:0]);
      wire ms_rin_here = wb_rin_valid && (wb_rin_id == gi[MSHR_W-1:0]);
      wire ms_first_here = ms_beat_here && ms_fb_first;
      wire ms_last_here = ms_beat_here && wb_fb_last;
      wire ms_free_here = ms_hn_onehot[gi] || (ms_last_here && ms_st_stash);
      wire ms_cancel_here = ms_cx_hit && (tp_ms_cancel_idx == gi[MSHR_W-1:0]);
      wire ms_merged_nx = !ms_alloc_here && (ms_merged[gi] || ms_merge_here);
      wire [GNT_W-1:0] ms_grant_nx = ms_alloc_here ? tp_ms_alloc_grant : ms_grant[gi];

      // Compute the next state
      assign ms_started_nx[gi] = !ms_alloc_here && (ms_started[gi] || ms_first_here);
      assign ms_decerr_nx[gi] = ms_alloc_here ? 1'b0 :
          (ms_first_here ? ms_fb_decerr : ms_decerr[gi]);
      assign ms_crit_nx[gi] = ms_alloc_here ? ms_alloc_beat : ms_crit_beat[gi];
      assign ms_tgt_nx[gi] = ms_alloc_here ?
          (ms_alloc_untargeted ? {P_CORES{1'b0}} : ms_alloc_core_onehot) :
          (ms_tgt[gi] | (ms_merge_here ? ms_merge_core_onehot : {P_CORES{1'b0}}));

      for (gc = 0; gc < P_CORES; gc = gc + 1) begin : g_slot
        wire ms_alloc_slot = ms_alloc_here && ms_alloc_core_onehot[gc];
        wire ms_merge_slot = ms_merge_here && ms_merge_core_onehot[gc];
        assign ms_txid_nx[gi][gc*TXID_W+:TXID_W] = ms_alloc_slot ? tp_ms_alloc_txid :
            (ms_merge_slot ? tp_ms_merge_txid : ms_txid[gi][gc*TXID_W+:TXID_W]);
        assign ms_gidx_nx[gi][gc*GRANT_W+:GRANT_W] = ms_alloc_slot ? tp_ms_alloc_gidx :
            (ms_merge_slot ? tp_ms_merge_gidx : ms_gidx[gi][gc*GRANT_W+:GRANT_W]);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ms_valid[gi] <= 1'b0;
          ms_started[gi] <= 1'b0;
          ms_decerr[gi] <= 1'b0;
          ms_first_poison[gi] <= 1'b0;
          ms_merged[gi] <= 1'b0;
          ms_merge_open[gi] <= 1'b0;
          ms_crit_beat[gi] <= 1'b0;
          ms_grant[gi] <= GNT_NONE;
          ms_tgt[gi] <= {P_CORES{1'b0}};
          ms_pf[gi] <= 1'b0;
          ms_arrived[gi] <= 1'b0;
          ms_cancel[gi] <= 1'b0;
        end else begin
          ms_started[gi] <= ms_started_nx[gi];
          ms_decerr[gi] <= ms_decerr_nx[gi];
          ms_merged[gi] <= ms_merged_nx;
          ms_crit_beat[gi] <= ms_crit_nx[gi];
          ms_grant[gi] <= ms_grant_nx;
          ms_tgt[gi] <= ms_tgt_nx[gi];
          if (ms_alloc_here) begin
            ms_valid[gi] <= 1'b1;
            ms_first_poison[gi] <= 1'b0;
            ms_merge_open[gi] <= (tp_ms_alloc_kind == MSK_CORE_RS) || (tp_ms_alloc_kind == MSK_PF);
            ms_pf[gi] <= (tp_ms_alloc_kind == MSK_PF);
            ms_arrived[gi] <= 1'b0;
            ms_cancel[gi] <= 1'b0;
          end else begin
            if (ms_first_here) begin
              ms_first_poison[gi] <= ms_fb_poison;
            end
            // Close merges as the first beat enters R. A held last beat must not close them,
            // because its entry may already hold the next fill.
            if (ms_rin_here) begin
              ms_merge_open[gi] <= 1'b0;
              ms_arrived[gi] <= 1'b1;
            end
            if (ms_cancel_here) begin
              ms_merge_open[gi] <= 1'b0;
              ms_cancel[gi] <= 1'b1;
            end
            if (ms_free_here) begin
              ms_valid[gi] <= 1'b0;
              ms_pf[gi] <= 1'b0;
            end
          end
        end
      end

      // Keep request fields
      always @(posedge clk) begin
        if (ms_alloc_here) begin
          ms_addr[gi]  <= tp_ms_alloc_addr;
          ms_way[gi]   <= tp_ms_alloc_way;
          ms_kind[gi]  <= tp_ms_alloc_kind;
          ms_part[gi]  <= tp_ms_alloc_part;
          ms_none[gi]  <= tp_ms_alloc_none;
          ms_debit[gi] <= tp_ms_alloc_debit;
          ms_stag[gi]  <= tp_ms_alloc_stag;
        end
        ms_txid[gi] <= ms_txid_nx[gi];
        ms_gidx[gi] <= ms_gidx_nx[gi];
      end

      // Report the class the MSHR was opened with, so later readers can still merge
      assign ms_class[gi*GNT_W+:GNT_W] = ms_grant[gi];
      assign ms_pf_tgt[gi] = (ms_tgt[gi] != {P_CORES{1'b0}});
    end
  endgenerate

  // Count open prefetch MSHRs
  assign ms_pf_freed = ((ms_hn_onehot & ms_pf) != {P_MSHRS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_pf_open <= {(MSHR_W + 1) {1'b0}};
    end else begin
      ms_pf_open <= ms_pf_open + {{MSHR_W{1'b0}}, ms_alloc_pf} - {{MSHR_W{1'b0}}, ms_pf_freed};
    end
  end

  // Offer a new read from P5 when nothing older waits
  // The allocation goes to the memory master in its own cycle, which saves a cycle of MSHR
  // life. If the master cannot take it, it is held in the request register.
  assign ms_ar_now   = tp_ms_alloc_valid && !ms_ar_q && (ms_ar_pend == {P_MSHRS{1'b0}});
  assign ms_ar_valid = ms_ar_q || ms_ar_now;
  assign ms_ar_idx   = ms_ar_q ? ms_ar_idx_q : tp_ms_alloc_idx;
  assign ms_ar_addr  = ms_ar_q ? ms_ar_addr_q : tp_ms_alloc_addr;
  assign ms_ar_beat  = ms_ar_q ? ms_ar_beat_q : ms_alloc_beat;
  assign ms_ar_part  = ms_ar_q ? ms_ar_part_q : tp_ms_alloc_part;
  assign ms_ar_none  = ms_ar_q ? ms_ar_none_q : tp_ms_alloc_none;
  assign ms_ar_debit = ms_ar_q ? ms_ar_debit_q : tp_ms_alloc_debit;
  assign ms_ar_pf    = ms_ar_q ? ms_ar_pf_q : (tp_ms_alloc_kind == MSK_PF);

  // Queue the other reads, oldest pointer first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ar_pend <= {P_MSHRS{1'b0}};
    end else begin
      ms_ar_pend <= (ms_ar_pend & ~(ms_ar_load ? ms_ar_gnt : {P_MSHRS{1'b0}})) |
          ((tp_ms_alloc_valid && !ms_ar_now) ?
           ({{(P_MSHRS - 1) {1'b0}}, 1'b1} << tp_ms_alloc_idx) : {P_MSHRS{1'b0}});
    end
  end

  isl_rr_arb #(
      .N(P_MSHRS)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (ms_ar_pend),
      .arb_gnt    (ms_ar_gnt),
      .arb_advance(ms_ar_load)
  );

  assign ms_ar_load = (!ms_ar_q || wb_ar_ready) && (ms_ar_pend != {P_MSHRS{1'b0}});

  // Select the granted request as an AND-OR mux
  always @* begin
    ms_ar_pick_idx  = {MSHR_W{1'b0}};
    ms_ar_pick_addr = {LINE_W{1'b0}};
    ms_ar_pick_beat = 1'b0;
    for (ar_entry = 0; ar_entry < P_MSHRS; ar_entry = ar_entry + 1) begin
      if (ms_ar_gnt[ar_entry]) begin
        ms_ar_pick_idx  = ms_ar_pick_idx | ar_entry[MSHR_W-1:0];
        ms_ar_pick_addr = ms_ar_pick_addr | ms_addr[ar_entry];
        ms_ar_pick_beat = ms_ar_pick_beat | ms_crit_beat[ar_entry];
      end
    end
  end

  // Select its charge fields the same way
  always @* begin
    ms_ar_pick_part  = {PART_W{1'b0}};
    ms_ar_pick_none  = 1'b0;
    ms_ar_pick_debit = 1'b0;
    ms_ar_pick_pf    = 1'b0;
    for (charge_entry = 0; charge_entry < P_MSHRS; charge_entry = charge_entry + 1) begin
      if (ms_ar_gnt[charge_entry]) begin
        ms_ar_pick_part  = ms_ar_pick_part | ms_part[charge_entry];
        ms_ar_pick_none  = ms_ar_pick_none | ms_none[charge_entry];
        ms_ar_pick_debit = ms_ar_pick_debit | ms_debit[charge_entry];
        ms_ar_pick_pf    = ms_ar_pick_pf | ms_pf[charge_entry];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ar_q       <= 1'b0;
      ms_ar_idx_q   <= {MSHR_W{1'b0}};
      ms_ar_addr_q  <= {LINE_W{1'b0}};
      ms_ar_beat_q  <= 1'b0;
      ms_ar_part_q  <= {PART_W{1'b0}};
      ms_ar_none_q  <= 1'b0;
      ms_ar_debit_q <= 1'b0;
      ms_ar_pf_q    <= 1'b0;
    end else if (ms_ar_load) begin
      ms_ar_q       <= 1'b1;
      ms_ar_idx_q   <= ms_ar_pick_idx;
      ms_ar_addr_q  <= ms_ar_pick_addr;
      ms_ar_beat_q  <= ms_ar_pick_beat;
      ms_ar_part_q  <= ms_ar_pick_part;
      ms_ar_none_q  <= ms_ar_pick_none;
      ms_ar_debit_q <= ms_ar_pick_debit;
      ms_ar_pf_q    <= ms_ar_pick_pf;
    end else if (ms_ar_now && !wb_ar_ready) begin
      ms_ar_q       <= 1'b1;
      ms_ar_idx_q   <= tp_ms_alloc_idx;
      ms_ar_addr_q  <= tp_ms_alloc_addr;
      ms_ar_beat_q  <= ms_alloc_beat;
      ms_ar_part_q  <= tp_ms_alloc_part;
      ms_ar_none_q  <= tp_ms_alloc_none;
      ms_ar_debit_q <= tp_ms_alloc_debit;
      ms_ar_pf_q    <= ms_alloc_pf;
    end else if (wb_ar_ready) begin
      ms_ar_q <= 1'b0;
    end
  end

  // Compare the looked-up line with every MSHR
  // A cancelled entry keeps its way busy until it frees but matches no line.
  always @* begin
    ms_lk_hit   = 1'b0;
    ms_lk_idx   = {MSHR_W{1'b0}};
    ms_lk_wmask = {P_WAYS{1'b0}};
    for (lk_entry = 0; lk_entry < P_MSHRS; lk_entry = lk_entry + 1) begin
      if (ms_valid[lk_entry] && !ms_cancel[lk_entry] && (ms_addr[lk_entry] == tp_lk_addr_p1)) begin
        ms_lk_hit = 1'b1;
        ms_lk_idx = ms_lk_idx | lk_entry[MSHR_W-1:0];
      end
      if (ms_valid[lk_entry] && (ms_addr[lk_entry][SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0])) begin
        ms_lk_wmask[ms_way[lk_entry]] = 1'b1;
      end
    end
  end

  // Compare with a last beat held in the R register, whose entry may be free already
  assign ms_hd_lk_hit = wb_fb_valid && wb_fb_last && !ms_st_cancel && (ms_st_addr == tp_lk_addr_p1);
  assign ms_hd_lk_pf = ms_hd_lk_hit && ms_st_pf && (ms_st_tgt == {P_CORES{1'b0}});

  always @* begin
    ms_hd_lk_wmask = {P_WAYS{1'b0}};
    if (wb_fb_valid && wb_fb_last && (ms_st_addr[SET_W-1:0] == tp_lk_addr_p1[SET_W-1:0])) begin
      ms_hd_lk_wmask[ms_st_way] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_lk_hit_p2    <= 1'b0;
      ms_lk_idx_p2    <= {MSHR_W{1'b0}};
      ms_lk_ib_hit_p2 <= 1'b0;
      ms_lk_wmask_p2  <= {P_WAYS{1'b0}};
      ms_lk_ib_pf_p2  <= 1'b0;
    end else begin
      // Miss the line whose fill is cancelled in this cycle, wherever the fill is
      ms_lk_hit_p2    <= ms_lk_hit && !ms_cx_lk;
      ms_lk_idx_p2    <= ms_lk_idx;
      ms_lk_ib_hit_p2 <= (ms_ib_lk_hit || ms_hd_lk_hit) && !ms_cx_lk;
      ms_lk_wmask_p2  <= ms_lk_wmask | ms_ib_lk_wmask | ms_hd_lk_wmask;
      ms_lk_ib_pf_p2  <= (ms_ib_lk_pf || ms_hd_lk_pf) && !ms_cx_lk;
    end
  end

  // Hold the first beat until the last one arrives
  isl_ram_2p #(
      .DEPTH(P_MSHRS),
      .WIDTH(BEAT_BITS)
  ) u_first_beat (
      .clk    (clk),
      .wr_en  (ms_fb_take && ms_fb_first),
      .wr_addr(ms_fb_idx),
      .wr_data(wb_fb_data),
      .rd_en  (ms_fb_take && wb_fb_last),
      .rd_addr(ms_fb_idx),
      .rd_data(ms_first_data)
  );

  // Hold partial stash bytes for MSHRs that merge
  isl_ram_2p #(
      .DEPTH(MSHR_MERGE),
      .WIDTH(STASH_W)
  ) u_stash_data (
      .clk    (clk),
      .wr_en  (tp_ms_alloc_valid && (tp_ms_alloc_kind == MSK_STASH)),
      .wr_addr(tp_ms_alloc_idx[MERGE_W-1:0]),
      .wr_data({tp_ms_alloc_mask, tp_ms_alloc_data}),
      .rd_en  (ms_fb_take && wb_fb_last && ms_st_stash),
      .rd_addr(ms_fb_idx[MERGE_W-1:0]),
      .rd_data(ms_stash_rd)
  );

  // Register the last beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_l1_valid <= 1'b0;
    end else begin
      ms_l1_valid <= ms_fb_take && wb_fb_last;
    end
  end

  always @(posedge clk) begin
    if (ms_fb_take && wb_fb_last) begin
      ms_l1_beat <= ms_fb_beat;
      ms_l1_poison <= ms_fb_poison;
      ms_l1_first_poison <= ms_st_fpoison;
      ms_l1_stash <= ms_st_stash;
      ms_l1_data <= wb_fb_data;
    end
  end

  // Assemble the line and merge stash bytes over it
  always @* begin
    if (ms_l1_beat) begin
      ms_l1_line = {ms_l1_data, ms_first_data};
      ms_l1_line_poison = {ms_l1_poison, ms_l1_first_poison};
    end else begin
      ms_l1_line = {ms_first_data, ms_l1_data};
      ms_l1_line_poison = {ms_l1_first_poison, ms_l1_poison};
    end
    if (ms_l1_stash) begin
      for (merge_byte = 0; merge_byte < LINE_BYTES; merge_byte = merge_byte + 1) begin
        if (ms_stash_rd[LINE_BITS+merge_byte]) begin
          ms_l1_line[merge_byte*8+:8] = ms_stash_rd[merge_byte*8+:8];
        end
      end
      if (&ms_stash_rd[LINE_BITS+:BEAT_BYTES]) begin
        ms_l1_line_poison[0] = 1'b0;
      end
      if (&ms_stash_rd[LINE_BITS+BEAT_BYTES+:BEAT_BYTES]) begin
        ms_l1_line_poison[1] = 1'b0;
      end
    end
  end

  isl_install_buf #(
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
  ) u_install_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .ms_ib_push       (ms_fb_take && wb_fb_last),
      .ms_ib_push_addr  (ms_st_addr),
      .ms_ib_push_way   (ms_st_way),
      .ms_ib_push_tgt   (ms_fb_tgt),
      .ms_ib_push_grant (ms_fb_grant),
      .ms_ib_push_err   (ms_fb_err),
      .ms_ib_push_stash (ms_st_stash),
      .ms_ib_push_stag  (ms_st_stag),
      .ms_ib_push_part  (ms_st_part),
      .ms_ib_push_gdrop (ms_fb_err ? ms_fb_gdrop : {P_GRANTS{1'b0}}),
      .ms_ib_push_pf    (ms_st_pf),
      .ms_ib_push_cancel(ms_st_cancel || ms_cx_copy),
      .ms_ib_cancel     (tp_ms_cancel_valid),
      .ms_ib_cancel_addr(tp_ms_cancel_addr),
      .ms_ib_fill       (ms_l1_valid),
      .ms_ib_fill_data  (ms_l1_line),
      .ms_ib_fill_poison(ms_l1_line_poison),
      .ms_ib_room       (ms_ib_room),
      .ms_ib_lk_addr    (tp_lk_addr_p1),
      .ms_ib_lk_hit     (ms_ib_lk_hit),
      .ms_ib_lk_wmask   (ms_ib_lk_wmask),
      .ms_ib_lk_pf      (ms_ib_lk_pf),
      .ms_in_valid      (ms_in_valid),
      .fe_in_ready      (fe_in_ready),
      .ms_in_addr       (ms_in_addr),
      .ms_in_data       (ms_in_data),
      .ms_in_poison     (ms_in_poison),
      .ms_in_tgt        (ms_in_tgt),
      .ms_in_grant      (ms_in_grant),
      .ms_in_dirty      (ms_in_dirty),
      .ms_in_err        (ms_in_err),
      .ms_in_sack       (ms_in_sack),
      .ms_in_stag       (ms_in_stag),
      .ms_in_part       (ms_in_part),
      .ms_in_gdrop      (ms_in_gdrop),
      .ms_rel_valid     (ms_rel_valid),
      .ms_rel_addr      (ms_rel_addr)
  );

  // Log memory read errors
  always @* begin
    ms_fb_idx_ext = {HOME_IDX_W{1'b0}};
    ms_fb_idx_ext[MSHR_W-1:0] = ms_fb_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_err_valid <= 1'b0;
      ms_err_addr  <= {LINE_W{1'b0}};
      ms_err_info  <= {ERR_INFO_W{1'b0}};
    end else begin
      ms_err_valid <= ms_fb_take && (ms_fb_decerr || ms_fb_slverr);
      if (ms_fb_take && (ms_fb_decerr || ms_fb_slverr)) begin
        ms_err_addr <= ms_st_addr;
        ms_err_info <= {6'b0, wb_fb_resp, ms_fb_beat, wb_fb_poison, ms_fb_idx_ext};
      end
    end
  end

endmodule
