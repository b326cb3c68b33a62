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
    tp_lk_addr_p1,
    ms_lk_hit_p2,
    ms_lk_idx_p2,
    ms_lk_ib_hit_p2,
    ms_lk_wmask_p2,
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
    tp_wb_alloc_valid,
    tp_wb_alloc_idx,
    tp_wb_alloc_kind,
    tp_wb_alloc_addr,
    tp_wb_alloc_way,
    tp_wb_alloc_core,
    tp_wb_alloc_need_data,
    tp_wb_alloc_need_snoop,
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
    tp_win_state,
    tp_err_valid,
    tp_err_kind,
    tp_err_addr,
    tp_err_info,
    tp_occ_inc,
    tp_occ_dec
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

  // Lay out op fields carried to P5
  localparam OFS_KIND = 0;
  localparam OFS_SLOT = OFS_KIND + OPK_W;
  localparam OFS_ADDR = OFS_SLOT + WAIT_W;
  localparam OFS_CORE = OFS_ADDR + LINE_W;
  localparam OFS_REQ = OFS_CORE + CORE_W;
  localparam OFS_BEAT = OFS_REQ + REQ_OP_W;
  localparam OFS_TXID = OFS_BEAT + 1;
  localparam OFS_PART = OFS_TXID + TXID_W;
  localparam OFS_PIN = OFS_PART + PART_W;
  localparam OFS_STAG = OFS_PIN + 1;
  localparam OFS_MASK = OFS_STAG + STASH_TAG_W;
  localparam OFS_DATA = OFS_MASK + LINE_BYTES;
  localparam OFS_POISON = OFS_DATA + LINE_BITS;
  localparam OFS_TGT = OFS_POISON + 2;
  localparam OFS_GRANT = OFS_TGT + P_CORES;
  localparam OFS_DIRTY = OFS_GRANT + GNT_W;
  localparam OFS_ERR = OFS_DIRTY + 1;
  localparam OFS_SACK = OFS_ERR + 1;
  localparam OFS_SNP = OFS_SACK + 1;
  localparam OFS_HASDATA = OFS_SNP + SNP_OP_W;
  localparam OFS_GDROP = OFS_HASDATA + 1;
  localparam PAY_W = OFS_GDROP + P_GRANTS;

  // Mask entries kept for maintenance
  localparam [P_WBS-1:0] WB_OPEN = {P_WBS{1'b1}} >> WB_KEPT;
  localparam [P_SNPS-1:0] SN_OPEN = {P_SNPS{1'b1}} >> SNP_KEPT;
  localparam [P_MSHRS-1:0] MS_MERGE_OPEN = {P_MSHRS{1'b1}} >> (P_MSHRS - MSHR_MERGE);

  localparam [PARTS-1:0] PART_ONE = 1;
  localparam [P_CORES-1:0] CORE_ONE = 1;
  localparam INFO_W = 16;
  localparam INFO_TAG_BIT = 7;
  localparam INFO_REPL_BIT = 8;
  localparam [2:0] ERR_KIND_PARITY = ERR_PARITY;
  localparam [2:0] ERR_KIND_PROTO = ERR_PROTO;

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
  output reg tp_pk_valid;
  output reg [WAIT_W-1:0] tp_pk_slot;
  output reg [PK_W-1:0] tp_pk_reason;
  output reg tp_pk_wake;
  output reg tp_dn_valid;
  output reg [WAIT_W-1:0] tp_dn_slot;
  output reg tp_rel_valid;
  output reg [LINE_W-1:0] tp_rel_addr;
  output reg [1:0] tp_rs_unresv;
  output [P_GRANTS-1:0] tp_gt_free;
  output reg tp_mt_done;
  output [LINE_W-1:0] tp_lk_addr_p1;
  input ms_lk_hit_p2;
  input [MSHR_W-1:0] ms_lk_idx_p2;
  input ms_lk_ib_hit_p2;
  input [P_WAYS-1:0] ms_lk_wmask_p2;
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
  output reg tp_wb_alloc_valid;
  output reg [WB_W-1:0] tp_wb_alloc_idx;
  output reg [WBK_W-1:0] tp_wb_alloc_kind;
  output reg [LINE_W-1:0] tp_wb_alloc_addr;
  output reg [WAY_W-1:0] tp_wb_alloc_way;
  output [CORE_W-1:0] tp_wb_alloc_core;
  output reg tp_wb_alloc_need_data;
  output reg tp_wb_alloc_need_snoop;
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
  output [STASH_TAG_W-1:0] tp_sa_tag;
  output reg tp_sa_err;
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
  output [WINDOWS*WIN_ST_W-1:0] tp_win_state;
  output reg tp_err_valid;
  output reg [2:0] tp_err_kind;
  output reg [LINE_W-1:0] tp_err_addr;
  output reg [INFO_W-1:0] tp_err_info;
  output reg [PARTS-1:0] tp_occ_inc;
  output reg [PARTS-1:0] tp_occ_dec;

  integer w;
  integer vw;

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
    end else if (!tp_act_loaded || (cf_gen != tp_act_gen)) begin
      tp_act_loaded <= 1'b1;
      tp_act_gen <= cf_gen;
      tp_act_masks <= cf_masks;
      tp_act_pinned <= cf_pinned;
    end
  end

  assign tp_gen = tp_act_gen;

  // Windows are not built, so every slice reports them closed
  assign tp_win_state = {WINDOWS{WIN_CLOSED}};

  // Read arrays and start lookups (P1)

  wire [PAY_W-1:0] tp_pay_p1;
  wire [TAG_SET_W-1:0] tp_rd_tag_p2;
  wire [REPL_CELL_W-1:0] tp_rd_repl_p2;
  reg tp_valid_p2;
  reg [PAY_W-1:0] tp_pay_p2;

  // Pack op fields
  assign tp_pay_p1 = {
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

  // Declare P5 write signals ahead of the array instance
  reg tp_valid_p5;
  reg [PAY_W-1:0] tp_pay_p5;
  reg tp_tag_we_p5;
  reg tp_repl_we_p5;
  reg [TAG_SET_W-1:0] tp_tag_set_p5;
  reg [REPL_WORD_W-1:0] tp_repl_word_p5;

  // Add the replacement parity bit in P5
  // The new word settles late in P4, so its parity tree waits for the register.
  wire [REPL_CELL_W-1:0] tp_repl_p5 = {^tp_repl_word_p5, tp_repl_word_p5};
  wire [LINE_W-1:0] tp_addr_p5 = tp_pay_p5[OFS_ADDR+:LINE_W];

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
  reg tp_gt_alloc_p5;
  reg [GRANT_W-1:0] tp_gidx_p5;
  reg [WAY_W-1:0] tp_way_p5;
  reg tp_gdrop_p5;
  wire [P_GRANTS-1:0] tp_gdrop_vec_p5 = tp_pay_p5[OFS_GDROP+:P_GRANTS];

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
      .gt_alloc_core(tp_pay_p5[OFS_CORE+:CORE_W]),
      .gt_alloc_way(tp_way_p5),
      .gt_drop_valid(tp_valid_p5 && tp_gdrop_p5),
      .gt_drop(tp_gdrop_vec_p5),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .gt_proto_valid(tp_gt_proto_valid),
      .gt_proto_info(tp_gt_proto_info)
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p2 <= 1'b0;
      tp_line_seen_p2 <= 1'b0;
      tp_set_seen_p2 <= 1'b0;
    end else begin
      tp_valid_p2 <= fe_op_valid_p1;
      tp_line_seen_p2 <= tp_rel_line[0];
      tp_set_seen_p2 <= tp_rel_set[0];
    end
  end

  always @(posedge clk) begin
    if (fe_op_valid_p1) tp_pay_p2 <= tp_pay_p1;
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
  reg [P_WAYS-1:0] tp_part_mask_p3;
  reg [P_WAYS-1:0] tp_pinned_p3;

  // Register P2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p3 <= 1'b0;
      tp_line_seen_p3 <= 1'b0;
      tp_set_seen_p3 <= 1'b0;
    end else begin
      tp_valid_p3 <= tp_valid_p2;
      tp_line_seen_p3 <= tp_line_seen_p2 || tp_rel_line[1];
      tp_set_seen_p3 <= tp_set_seen_p2 || tp_rel_set[1];
    end
  end

  always @(posedge clk) begin
    if (tp_valid_p2) begin
      tp_pay_p3 <= tp_pay_p2;
      tp_tag_set_p3 <= tp_rd_tag_p2;
      tp_repl_p3 <= tp_rperr_p2 ? tp_repl_init : tp_rd_repl_p2[REPL_WORD_W-1:0];
      tp_rperr_p3 <= tp_rperr_p2;
      tp_hit_p3 <= tp_hit_p2;
      tp_perr_p3 <= tp_perr_p2;
      tp_ms_hit_p3 <= ms_lk_hit_p2;
      tp_ms_idx_p3 <= ms_lk_idx_p2;
      tp_ms_stale_p3 <= ms_free[ms_lk_idx_p2];
      tp_ib_hit_p3 <= ms_lk_ib_hit_p2;
      tp_sn_hit_p3 <= sn_lk_hit_p2;
      tp_wb_block_p3 <= wb_lk_block_p2;
      tp_busy_wmask_p3 <= ms_lk_wmask_p2 | sn_lk_wmask_p2 | wb_lk_wmask_p2 | tp_gt_wmask_p2;
      tp_gmatch_p3 <= tp_gt_match_p2 & ~tp_gt_freed;
    end
  end

  // Read the active set once per op, at the end of P2, so every allocation sees one generation
  always @(posedge clk) begin
    if (tp_valid_p2) begin
      tp_part_mask_p3 <= tp_act_masks[tp_pay_p2[OFS_PART+:PART_W]*P_WAYS+:P_WAYS];
      tp_pinned_p3 <= tp_act_pinned;
    end
  end

  // Decide coherence and choose victim (P3)

  wire [OPK_W-1:0] tp_kind_p3 = tp_pay_p3[OFS_KIND+:OPK_W];
  wire tp_hit_any_p3;
  wire [WAY_W-1:0] tp_hit_way_p3;
  wire [P_WAYS-1:0] tp_hit_onehot_p3;
  wire [WAY_WORD_W-1:0] tp_hit_word_p3;
  wire [P_WAYS-1:0] tp_way_valid_p3;
  wire [P_WAYS-1:0] tp_way_pending_p3;
  wire [GNT_W-1:0] tp_ms_class_p3 = ms_class[tp_ms_idx_p3*GNT_W+:GNT_W];
  reg [P_CORES-1:0] tp_gnt_cores_p3;
  reg [P_MSHRS-1:0] tp_ms_beat;

  assign tp_addr_p3 = tp_pay_p3[OFS_ADDR+:LINE_W];

  isl_prio_enc #(
      .N(P_WAYS)
  ) u_hit_enc (
      .pe_vec(tp_hit_p3),
      .pe_any(tp_hit_any_p3),
      .pe_idx(tp_hit_way_p3),
      .pe_onehot(tp_hit_onehot_p3)
  );

  // Remember each MSHR's critical beat, because the fill sends that beat first to merged requesters too
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_ms_beat <= {P_MSHRS{1'b0}};
    end else if (tp_ms_alloc_valid) begin
      tp_ms_beat[tp_ms_alloc_idx] <= tp_ms_alloc_beat;
    end
  end

  // Select hit way and gather way flags
  assign tp_hit_word_p3 = tp_tag_set_p3[tp_hit_way_p3*WAY_CELL_W+:WAY_WORD_W];

  generate
    for (s = 0; s < P_WAYS; s = s + 1) begin : g_flags
      assign tp_way_valid_p3[s]   = tp_tag_set_p3[s*WAY_CELL_W+WAY_VALID];
      assign tp_way_pending_p3[s] = tp_tag_set_p3[s*WAY_CELL_W+WAY_PENDING];
    end
  endgenerate

  // Collect cores owing CompAck for this line
  always @* begin
    tp_gnt_cores_p3 = {P_CORES{1'b0}};
    for (w = 0; w < P_GRANTS; w = w + 1) begin
      if (tp_gmatch_p3[w])
        tp_gnt_cores_p3 = tp_gnt_cores_p3 | (CORE_ONE << tp_gt_core[w*CORE_W+:CORE_W]);
    end
  end

  // Choose victim
  wire tp_victim_found_p3;
  wire [P_WAYS-1:0] tp_victim_onehot_p3;
  wire [WAY_W-1:0] tp_victim_way_p3;
  wire tp_victim_pinned_p3;
  wire tp_parity_only_p3;
  wire [P_WAYS-1:0] tp_age_mask_p3;
  wire [RRPV_W-1:0] tp_gap_p3;

  isl_alloc #(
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
  ) u_alloc (
      .al_part_mask(tp_part_mask_p3),
      .al_pinned(tp_pinned_p3),
      .al_pin_req((tp_kind_p3 == OPK_STASH) && tp_pay_p3[OFS_PIN]),
      .al_valid(tp_way_valid_p3),
      .al_perr(tp_perr_p3),
      .al_block(tp_way_pending_p3 | tp_busy_wmask_p3),
      .al_rrpv(tp_repl_p3[RRPV_SET_W-1:0]),
      .al_rank(tp_repl_p3[RRPV_SET_W+:RANK_SET_W]),
      .al_victim_found(tp_victim_found_p3),
      .al_victim_onehot(tp_victim_onehot_p3),
      .al_victim_way(tp_victim_way_p3),
      .al_victim_pinned(tp_victim_pinned_p3),
      .al_parity_only(tp_parity_only_p3),
      .al_age_mask(tp_age_mask_p3),
      .al_gap(tp_gap_p3)
  );

  // Select the victim word with the one-hot way
  // The encoded way index comes too late for a word mux at the end of P3.
  reg [WAY_WORD_W-1:0] tp_victim_sel_p3;
  always @* begin
    tp_victim_sel_p3 = {WAY_WORD_W{1'b0}};
    for (vw = 0; vw < P_WAYS; vw = vw + 1) begin
      tp_victim_sel_p3 = tp_victim_sel_p3 |
          ({WAY_WORD_W{tp_victim_onehot_p3[vw]}} & tp_tag_set_p3[vw*WAY_CELL_W+:WAY_WORD_W]);
    end
  end


  // Decide coherence action
  wire td_park;
  wire [PK_W-1:0] td_park_reason;
  wire td_miss;
  wire td_need_ms;
  wire [MSK_W-1:0] td_ms_kind;
  wire td_ms_low;
  wire td_merge;
  wire td_need_gnt;
  wire [GNT_W-1:0] td_grant;
  wire td_hsnp;
  wire [SNP_OP_W-1:0] td_snp_op;
  wire [P_CORES-1:0] td_snp_tgt;
  wire td_writego;
  wire td_dc_valid;
  wire [DC_OP_W-1:0] td_dc_op;
  wire td_rs_valid;
  wire [RSP_OP_W-1:0] td_rs_op;
  wire td_sa_now;
  wire td_sa_err;
  wire td_tag_wr;
  wire [WAY_WORD_W-1:0] td_new_word;
  wire td_repl_hit;
  wire td_occ_inc;
  wire td_gdrop;
  wire td_done;
  wire [1:0] td_unresv;
  wire td_mt_done;
  wire td_init;

  isl_tag_decide #(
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
  ) u_decide (
      .td_valid(tp_valid_p3),
      .td_kind(tp_kind_p3),
      .td_req(tp_pay_p3[OFS_REQ+:REQ_OP_W]),
      .td_core(tp_pay_p3[OFS_CORE+:CORE_W]),
      .td_full(&tp_pay_p3[OFS_MASK+:LINE_BYTES]),
      .td_tgt(tp_pay_p3[OFS_TGT+:P_CORES]),
      .td_grant_in(tp_pay_p3[OFS_GRANT+:GNT_W]),
      .td_dirty_in(tp_pay_p3[OFS_DIRTY]),
      .td_err_in(tp_pay_p3[OFS_ERR]),
      .td_sack_in(tp_pay_p3[OFS_SACK]),
      .td_snp_in(tp_pay_p3[OFS_SNP+:SNP_OP_W]),
      .td_hasdata_in(tp_pay_p3[OFS_HASDATA]),
      .td_hit(tp_hit_any_p3),
      .td_hit_word(tp_hit_word_p3),
      .td_hit_pinned(tp_pinned_p3[tp_hit_way_p3]),
      .td_ms_hit(tp_ms_hit_p3),
      .td_ms_class_ok(tp_ms_class_p3 == GNT_E),
      .td_ms_beat_ok(tp_ms_beat[tp_ms_idx_p3] == tp_pay_p3[OFS_BEAT]),
      .td_ib_hit(tp_ib_hit_p3),
      .td_sn_hit(tp_sn_hit_p3),
      .td_wb_block(tp_wb_block_p3),
      .td_gnt_cores(tp_gnt_cores_p3),
      .td_victim_found(tp_victim_found_p3),
      .td_parity_only(tp_parity_only_p3),
      .td_park(td_park),
      .td_park_reason(td_park_reason),
      .td_miss(td_miss),
      .td_need_ms(td_need_ms),
      .td_ms_kind(td_ms_kind),
      .td_ms_low(td_ms_low),
      .td_merge(td_merge),
      .td_need_gnt(td_need_gnt),
      .td_grant(td_grant),
      .td_hsnp(td_hsnp),
      .td_snp_op(td_snp_op),
      .td_snp_tgt(td_snp_tgt),
      .td_writego(td_writego),
      .td_dc_valid(td_dc_valid),
      .td_dc_op(td_dc_op),
      .td_rs_valid(td_rs_valid),
      .td_rs_op(td_rs_op),
      .td_sa_now(td_sa_now),
      .td_sa_err(td_sa_err),
      .td_tag_wr(td_tag_wr),
      .td_new_word(td_new_word),
      .td_repl_hit(td_repl_hit),
      .td_occ_inc(td_occ_inc),
      .td_gdrop(td_gdrop),
      .td_done(td_done),
      .td_unresv(td_unresv),
      .td_mt_done(td_mt_done),
      .td_init(td_init)
  );

  // Raise parity and protocol errors
  reg [INFO_W-1:0] tp_perr_info_p3;

  always @* begin
    tp_perr_info_p3 = {INFO_W{1'b0}};
    for (w = P_WAYS - 1; w >= 0; w = w - 1) begin
      if (tp_perr_p3[w]) tp_perr_info_p3[WAY_W-1:0] = w[WAY_W-1:0];
    end
    tp_perr_info_p3[INFO_TAG_BIT]  = |tp_perr_p3;
    tp_perr_info_p3[INFO_REPL_BIT] = tp_rperr_p3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_err_valid <= 1'b0;
      tp_err_kind  <= 3'd0;
      tp_err_addr  <= {LINE_W{1'b0}};
      tp_err_info  <= {INFO_W{1'b0}};
    end else begin
      tp_err_valid <= (tp_valid_p3 && ((|tp_perr_p3) || tp_rperr_p3)) || tp_gt_proto_valid;
      if (tp_valid_p3 && ((|tp_perr_p3) || tp_rperr_p3)) begin
        tp_err_kind <= ERR_KIND_PARITY;
        tp_err_addr <= tp_addr_p3;
        tp_err_info <= tp_perr_info_p3;
      end else if (tp_gt_proto_valid) begin
        tp_err_kind <= ERR_KIND_PROTO;
        tp_err_addr <= {LINE_W{1'b0}};
        tp_err_info <= tp_gt_proto_info;
      end
    end
  end

  // Register P3
  reg tp_valid_p4;
  reg [PAY_W-1:0] tp_pay_p4;
  reg [TAG_SET_W-1:0] tp_tag_set_p4;
  reg [REPL_WORD_W-1:0] tp_repl_p4;
  reg tp_rperr_p4;
  reg [P_WAYS-1:0] tp_hit_onehot_p4;
  reg [WAY_W-1:0] tp_hit_way_p4;
  reg [P_WAYS-1:0] tp_victim_onehot_p4;
  reg [WAY_W-1:0] tp_victim_way_p4;
  reg [WAY_WORD_W-1:0] tp_victim_word_p4;
  reg tp_victim_pinned_p4;
  reg [P_WAYS-1:0] tp_age_mask_p4;
  reg [RRPV_W-1:0] tp_gap_p4;
  reg [MSHR_W-1:0] tp_ms_idx_p4;
  reg tp_ms_stale_p4;
  reg tp_line_seen_p4;
  reg tp_set_seen_p4;
  reg tp_gnt_seen_p4;
  reg tp_park_p4;
  reg [PK_W-1:0] tp_park_reason_p4;
  reg tp_miss_p4;
  reg tp_need_ms_p4;
  reg [MSK_W-1:0] tp_ms_kind_p4;
  reg tp_ms_low_p4;
  reg tp_merge_p4;
  reg tp_need_gnt_p4;
  reg [GNT_W-1:0] tp_grant_p4;
  reg tp_hsnp_p4;
  reg [SNP_OP_W-1:0] tp_snp_op_p4;
  reg [P_CORES-1:0] tp_snp_tgt_p4;
  reg tp_writego_p4;
  reg tp_dc_valid_p4;
  reg [DC_OP_W-1:0] tp_dc_op_p4;
  reg tp_rs_valid_p4;
  reg [RSP_OP_W-1:0] tp_rs_op_p4;
  reg tp_sa_now_p4;
  reg tp_sa_err_p4;
  reg tp_tag_wr_p4;
  reg [WAY_WORD_W-1:0] tp_new_word_p4;
  reg tp_repl_hit_p4;
  reg tp_occ_inc_p4;
  reg tp_gdrop_p4;
  reg tp_done_p4;
  reg [1:0] tp_unresv_p4;
  reg tp_mt_done_p4;
  reg tp_init_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p4 <= 1'b0;
      tp_line_seen_p4 <= 1'b0;
      tp_set_seen_p4 <= 1'b0;
      tp_gnt_seen_p4 <= 1'b0;
    end else begin
      tp_valid_p4 <= tp_valid_p3;
      tp_line_seen_p4 <= tp_line_seen_p3 || tp_rel_line[2];
      tp_set_seen_p4 <= tp_set_seen_p3 || tp_rel_set[2];
      tp_gnt_seen_p4 <= |tp_gt_freed;
    end
  end

  always @(posedge clk) begin
    if (tp_valid_p3) begin
      tp_pay_p4 <= tp_pay_p3;
      tp_tag_set_p4 <= tp_tag_set_p3;
      tp_repl_p4 <= tp_repl_p3;
      tp_rperr_p4 <= tp_rperr_p3;
      tp_hit_onehot_p4 <= tp_hit_onehot_p3;
      tp_hit_way_p4 <= tp_hit_way_p3;
      tp_victim_onehot_p4 <= tp_victim_onehot_p3;
      tp_victim_way_p4 <= tp_victim_way_p3;
      tp_victim_word_p4 <= tp_victim_sel_p3;
      tp_victim_pinned_p4 <= tp_victim_pinned_p3;
      tp_age_mask_p4 <= tp_age_mask_p3;
      tp_gap_p4 <= tp_gap_p3;
      tp_ms_idx_p4 <= tp_ms_idx_p3;
      tp_ms_stale_p4 <= tp_ms_stale_p3 || ms_free[tp_ms_idx_p3];
      tp_park_p4 <= td_park;
      tp_park_reason_p4 <= td_park_reason;
      tp_miss_p4 <= td_miss;
      tp_need_ms_p4 <= td_need_ms;
      tp_ms_kind_p4 <= td_ms_kind;
      tp_ms_low_p4 <= td_ms_low;
      tp_merge_p4 <= td_merge;
      tp_need_gnt_p4 <= td_need_gnt;
      tp_grant_p4 <= td_grant;
      tp_hsnp_p4 <= td_hsnp;
      tp_snp_op_p4 <= td_snp_op;
      tp_snp_tgt_p4 <= td_snp_tgt;
      tp_writego_p4 <= td_writego;
      tp_dc_valid_p4 <= td_dc_valid;
      tp_dc_op_p4 <= td_dc_op;
      tp_rs_valid_p4 <= td_rs_valid;
      tp_rs_op_p4 <= td_rs_op;
      tp_sa_now_p4 <= td_sa_now;
      tp_sa_err_p4 <= td_sa_err;
      tp_tag_wr_p4 <= td_tag_wr;
      tp_new_word_p4 <= td_new_word;
      tp_repl_hit_p4 <= td_repl_hit;
      tp_occ_inc_p4 <= td_occ_inc;
      tp_gdrop_p4 <= td_gdrop;
      tp_done_p4 <= td_done;
      tp_unresv_p4 <= td_unresv;
      tp_mt_done_p4 <= td_mt_done;
      tp_init_p4 <= td_init;
    end
  end

  // Grant resources and build new state (P4)

  wire [OPK_W-1:0] tp_kind_p4 = tp_pay_p4[OFS_KIND+:OPK_W];
  wire [PART_W-1:0] tp_part_p4 = tp_pay_p4[OFS_PART+:PART_W];
  wire tp_full_p4 = &tp_pay_p4[OFS_MASK+:LINE_BYTES];
  wire tp_stash_p4 = (tp_kind_p4 == OPK_STASH);

  assign tp_addr_p4 = tp_pay_p4[OFS_ADDR+:LINE_W];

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
  wire [P_WBS-1:0] tp_wb_avail_p4 = wb_free & WB_OPEN & ~(tp_valid_p5 ? tp_wb_taken_p5 : {P_WBS{1'b0}});
  wire [P_SNPS-1:0] tp_sn_avail_p4 = sn_free & SN_OPEN & ~(tp_valid_p5 ? tp_sn_taken_p5 : {P_SNPS{1'b0}});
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
      .tr_need_gnt(tp_need_gnt_p4),
      .tr_hsnp(tp_hsnp_p4),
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
  reg tp_vwb_p5;
  reg tp_writego_p5;
  reg tp_v_dirty_p5;
  reg tp_v_excl_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_p5 <= 1'b0;
      tp_line_seen_p5 <= 1'b0;
      tp_set_seen_p5 <= 1'b0;
      tp_gnt_seen_p5 <= 1'b0;
    end else begin
      tp_valid_p5 <= tp_valid_p4;
      tp_line_seen_p5 <= tp_line_seen_p4 || tp_rel_line[3];
      tp_set_seen_p5 <= tp_set_seen_p4 || tp_rel_set[3];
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
      tp_ms_idx_p5 <= tp_merge_p4 ? tp_ms_idx_p4 : tp_ms_pick_p4;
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
      tp_snp_op_p5 <= tp_hsnp_p4 ? tp_snp_op_p4 : SNP_INV;
      tp_snp_tgt_p5 <= tp_hsnp_p4 ? tp_snp_tgt_p4 : tp_v_pres_p4;
      tp_snp_victim_p5 <= !tp_hsnp_p4;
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
      tp_occ_dec_p5 <= tp_go_p4 && tp_miss_p4 && tp_v_live_p4;
      tp_v_part_p5 <= tp_v_part_p4;
      tp_victim_addr_p5 <= {tp_victim_word_p4[WAY_TAG+:TAG_W], tp_pay_p4[OFS_ADDR+:SET_W]};
    end
  end

  // Write arrays and issue commands (P5)

  wire [OPK_W-1:0] tp_kind_p5 = tp_pay_p5[OFS_KIND+:OPK_W];
  wire tp_op_p5 = tp_valid_p5 && ((tp_kind_p5 == OPK_CORE) || (tp_kind_p5 == OPK_STASH));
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

  assign tp_ms_alloc_addr = tp_addr_p5;
  assign tp_ms_alloc_core = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_ms_alloc_txid = tp_pay_p5[OFS_TXID+:TXID_W];
  assign tp_ms_alloc_beat = tp_pay_p5[OFS_BEAT];
  assign tp_ms_alloc_part = tp_pay_p5[OFS_PART+:PART_W];
  assign tp_ms_alloc_stag = tp_pay_p5[OFS_STAG+:STASH_TAG_W];
  assign tp_ms_alloc_data = tp_pay_p5[OFS_DATA+:LINE_BITS];
  assign tp_ms_alloc_mask = tp_pay_p5[OFS_MASK+:LINE_BYTES];
  assign tp_ms_merge_core = tp_pay_p5[OFS_CORE+:CORE_W];
  assign tp_ms_merge_txid = tp_pay_p5[OFS_TXID+:TXID_W];
  assign tp_ms_merge_gidx = tp_gidx_p5;

  // Allocate snoop and writeback entries
  always @* begin
    tp_sn_alloc_valid = tp_valid_p5 && tp_sn_take_p5;
    tp_sn_alloc_idx = tp_sn_idx_p5;
    tp_sn_alloc_op = tp_snp_op_p5;
    tp_sn_alloc_tgt = tp_snp_tgt_p5;
    tp_sn_alloc_addr = tp_snp_victim_p5 ? tp_victim_addr_p5 : tp_addr_p5;
    tp_sn_alloc_way = tp_way_p5;
    tp_sn_alloc_victim = tp_snp_victim_p5;
    tp_sn_alloc_wb_valid = tp_snp_victim_p5 && tp_vwb_p5 && tp_v_excl_p5;
    tp_wb_alloc_valid = tp_valid_p5 && tp_wb_take_p5;
    tp_wb_alloc_idx = tp_wb_idx_p5;
    tp_wb_alloc_kind = tp_writego_p5 ? WBK_WRITEGO : WBK_VICTIM;
    tp_wb_alloc_addr = tp_writego_p5 ? tp_addr_p5 : tp_victim_addr_p5;
    tp_wb_alloc_way = tp_way_p5;
    tp_wb_alloc_need_data = !tp_writego_p5 && tp_v_dirty_p5;
    tp_wb_alloc_need_snoop = !tp_writego_p5 && tp_v_excl_p5;
  end

  assign tp_sn_alloc_wb_idx = tp_wb_idx_p5;
  assign tp_wb_alloc_core   = tp_pay_p5[OFS_CORE+:CORE_W];

  // Issue data array command
  always @* begin
    tp_dc_valid = tp_valid_p5 && tp_dc_valid_p5;
    tp_dc_op = tp_dc_op_p5;
    tp_dc_way = tp_way_p5;
    tp_dc_addr = ((tp_dc_op_p5 == DC_RD_WB) || (tp_dc_op_p5 == DC_RD_WB_WR)) ? tp_victim_addr_p5 : tp_addr_p5;
    tp_dc_grant = tp_grant_p5;
    tp_dc_home = {HOME_GRANT, tp_gidx_home_p5};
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
  always @* begin
    tp_sa_valid = tp_valid_p5 && tp_sa_now_p5;
    tp_sa_err   = tp_sa_err_p5;
  end

  assign tp_sa_tag = tp_pay_p5[OFS_STAG+:STASH_TAG_W];

  // Report park, done, release and occupancy
  wire tp_ms_usable_p5 = |(ms_free & (tp_ms_low_p5 ? MS_MERGE_OPEN : {P_MSHRS{1'b1}}));
  wire tp_wb_usable_p5 = |(wb_free & WB_OPEN);
  wire tp_sn_usable_p5 = |(sn_free & SN_OPEN);
  wire tp_line_wake_p5 = tp_line_seen_p5 || tp_rel_line[4];
  wire tp_set_wake_p5 = tp_set_seen_p5 || tp_rel_set[4];
  wire tp_gnt_wake_p5 = tp_gnt_seen_p5 || (|tp_gt_freed);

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
      default: tp_pk_wake = 1'b0;
    endcase
    tp_dn_valid = tp_op_p5 && tp_done_p5;
    tp_dn_slot = tp_pay_p5[OFS_SLOT+:WAIT_W];
    tp_rel_valid = tp_valid_p5 && tp_tag_we_p5 && (tp_kind_p5 != OPK_INIT);
    tp_rel_addr = tp_addr_p5;
    tp_rs_unresv = (tp_valid_p5 && (tp_kind_p5 == OPK_CORE)) ? (tp_park_p5 ? 2'd2 : tp_unresv_p5) : 2'd0;
    tp_mt_done = tp_valid_p5 && tp_mt_done_p5;
    tp_occ_inc = (tp_valid_p5 && tp_occ_inc_p5) ? (PART_ONE << tp_inc_part_p5) : {PARTS{1'b0}};
    tp_occ_dec = (tp_valid_p5 && tp_occ_dec_p5) ? (PART_ONE << tp_v_part_p5) : {PARTS{1'b0}};
  end

  // Leave maintenance and window inputs unread until those features exist
  wire _unused_ok = &{1'b0, fe_op_replay_p1, fe_op_mnt_p1, fe_op_way_p1, fe_op_range_p1,
                      fe_op_base_p1, fe_op_limit_p1, wb_lk_fwd_p2, cf_win_base, cf_win_limit,
                      cf_win_en};

endmodule
