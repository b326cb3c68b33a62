// Resource grant and new line state

module isl_tag_resolve (
    tr_stash,
    tr_full,
    tr_part,
    tr_tag,
    tr_init,
    tr_park,
    tr_park_reason,
    tr_miss,
    tr_need_ms,
    tr_merge,
    tr_merge_ok,
    tr_mt_clean,
    tr_mt_recall,
    tr_mt_evict,
    tr_sweep_mask,
    tr_need_gnt,
    tr_hsnp,
    tr_rsnp,
    tr_writego,
    tr_dc_valid,
    tr_dc_op,
    tr_tag_wr,
    tr_new_word,
    tr_repl_hit,
    tr_tag_set,
    tr_repl,
    tr_repl_init,
    tr_hit_onehot,
    tr_victim_onehot,
    tr_victim_word,
    tr_victim_pinned,
    tr_age_mask,
    tr_gap,
    tr_ms_avail,
    tr_wb_avail,
    tr_sn_avail,
    tr_gt_avail,
    tr_stop,
    tr_go,
    tr_reason,
    tr_ms_pick,
    tr_ms_onehot,
    tr_wb_pick,
    tr_wb_onehot,
    tr_sn_pick,
    tr_sn_onehot,
    tr_gt_pick,
    tr_gt_onehot,
    tr_need_wb,
    tr_need_sn,
    tr_vwb,
    tr_v_live,
    tr_v_dirty,
    tr_v_excl,
    tr_v_pres,
    tr_v_part,
    tr_dc_valid_next,
    tr_dc_op_next,
    tr_tag_we,
    tr_tag_set_next,
    tr_repl_we,
    tr_repl_next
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
  `include "isl_tag_fields.vh"

  localparam [RANK_W-1:0] RANK_ONE = 1;

  input tr_stash;
  input tr_full;
  input [PART_W-1:0] tr_part;
  input [TAG_W-1:0] tr_tag;
  input tr_init;
  input tr_park;
  input [PK_W-1:0] tr_park_reason;
  input tr_miss;
  input tr_need_ms;
  input tr_merge;
  input tr_merge_ok;
  input tr_mt_clean;
  input tr_mt_recall;
  input tr_mt_evict;
  input [P_WAYS-1:0] tr_sweep_mask;
  input tr_need_gnt;
  input tr_hsnp;
  input tr_rsnp;
  input tr_writego;
  input tr_dc_valid;
  input [DC_OP_W-1:0] tr_dc_op;
  input tr_tag_wr;
  input [WAY_WORD_W-1:0] tr_new_word;
  input tr_repl_hit;
  input [TAG_SET_W-1:0] tr_tag_set;
  input [REPL_WORD_W-1:0] tr_repl;
  input [REPL_WORD_W-1:0] tr_repl_init;
  input [P_WAYS-1:0] tr_hit_onehot;
  input [P_WAYS-1:0] tr_victim_onehot;
  input [WAY_WORD_W-1:0] tr_victim_word;
  input tr_victim_pinned;
  input [P_WAYS-1:0] tr_age_mask;
  input [RRPV_W-1:0] tr_gap;
  input [P_MSHRS-1:0] tr_ms_avail;
  input [P_WBS-1:0] tr_wb_avail;
  input [P_SNPS-1:0] tr_sn_avail;
  input [P_GRANTS-1:0] tr_gt_avail;
  output tr_stop;
  output tr_go;
  output reg [PK_W-1:0] tr_reason;
  output [MSHR_W-1:0] tr_ms_pick;
  output [P_MSHRS-1:0] tr_ms_onehot;
  output [WB_W-1:0] tr_wb_pick;
  output [P_WBS-1:0] tr_wb_onehot;
  output [SNP_W-1:0] tr_sn_pick;
  output [P_SNPS-1:0] tr_sn_onehot;
  output [GRANT_W-1:0] tr_gt_pick;
  output [P_GRANTS-1:0] tr_gt_onehot;
  output tr_need_wb;
  output tr_need_sn;
  output tr_vwb;
  output tr_v_live;
  output tr_v_dirty;
  output tr_v_excl;
  output [P_CORES-1:0] tr_v_pres;
  output [PART_W-1:0] tr_v_part;
  output reg tr_dc_valid_next;
  output reg [DC_OP_W-1:0] tr_dc_op_next;
  output tr_tag_we;
  output reg [TAG_SET_W-1:0] tr_tag_set_next;
  output tr_repl_we;
  output reg [REPL_WORD_W-1:0] tr_repl_next;

  integer w;

  // Derive victim needs, a maintenance invalidate evicting like a miss
  wire tr_vsn;
  wire tr_evict = tr_miss || tr_mt_evict;

  assign tr_v_live = tr_victim_word[WAY_VALID];
  assign tr_v_dirty = tr_victim_word[WAY_DIRTY];
  assign tr_v_excl = tr_victim_word[WAY_EXCL];
  assign tr_v_pres = tr_victim_word[WAY_PRES+:P_CORES];
  assign tr_v_part = tr_victim_word[WAY_PART+:PART_W];
  assign tr_vwb = tr_evict && tr_v_live && (tr_v_dirty || tr_v_excl);
  assign tr_vsn = tr_evict && tr_v_live && (|tr_v_pres);
  assign tr_need_wb = tr_writego || tr_vwb || tr_mt_clean;
  assign tr_need_sn = tr_hsnp || tr_rsnp || tr_vsn || tr_mt_recall;

  // Pick lowest free entries
  wire tr_ms_any;
  wire tr_wb_any;
  wire tr_sn_any;
  wire tr_gt_any;

  isl_prio_enc #(
      .N(P_MSHRS)
  ) u_ms_pick (
      .pe_vec(tr_ms_avail),
      .pe_any(tr_ms_any),
      .pe_idx(tr_ms_pick),
      .pe_onehot(tr_ms_onehot)
  );

  isl_prio_enc #(
      .N(P_WBS)
  ) u_wb_pick (
      .pe_vec(tr_wb_avail),
      .pe_any(tr_wb_any),
      .pe_idx(tr_wb_pick),
      .pe_onehot(tr_wb_onehot)
  );

  isl_prio_enc #(
      .N(P_SNPS)
  ) u_sn_pick (
      .pe_vec(tr_sn_avail),
      .pe_any(tr_sn_any),
      .pe_idx(tr_sn_pick),
      .pe_onehot(tr_sn_onehot)
  );

  isl_prio_enc #(
      .N(P_GRANTS)
  ) u_gt_pick (
      .pe_vec(tr_gt_avail),
      .pe_any(tr_gt_any),
      .pe_idx(tr_gt_pick),
      .pe_onehot(tr_gt_onehot)
  );

  // Decide park
  wire tr_merge_gone = tr_merge && !tr_merge_ok;
  wire tr_lack_ms = tr_need_ms && !tr_ms_any;
  wire tr_lack_wb = tr_need_wb && !tr_wb_any;
  wire tr_lack_sn = tr_need_sn && !tr_sn_any;
  wire tr_lack_gt = tr_need_gnt && !tr_gt_any;

  assign tr_stop = tr_park || tr_merge_gone || tr_lack_ms || tr_lack_wb || tr_lack_sn || tr_lack_gt;
  assign tr_go = !tr_stop && !tr_hsnp;

  always @* begin
    if (tr_park) tr_reason = tr_park_reason;
    else if (tr_merge_gone) tr_reason = PK_LINE;
    else if (tr_lack_ms) tr_reason = PK_MSHR;
    else if (tr_lack_wb) tr_reason = PK_WB;
    else if (tr_lack_sn) tr_reason = PK_SNP;
    else if (tr_lack_gt) tr_reason = PK_GRANT;
    else tr_reason = PK_LINE;
  end

  // Pick data command
  always @* begin
    tr_dc_valid_next = tr_dc_valid;
    tr_dc_op_next = tr_dc_op;
    if (tr_miss) begin
      if (tr_stash && tr_full) begin
        tr_dc_valid_next = 1'b1;
        tr_dc_op_next = (tr_v_live && tr_v_dirty) ? DC_RD_WB_WR : DC_WR;
      end else begin
        tr_dc_valid_next = tr_v_live && tr_v_dirty;
        tr_dc_op_next = DC_RD_WB;
      end
    end
  end

  // Build new tag words
  reg [WAY_WORD_W-1:0] tr_miss_word;
  wire [P_WAYS-1:0] tr_write_way = tr_miss ? tr_victim_onehot : tr_hit_onehot;

  always @* begin
    tr_miss_word = {WAY_WORD_W{1'b0}};
    tr_miss_word[WAY_TAG+:TAG_W] = tr_tag;
    tr_miss_word[WAY_VALID] = 1'b1;
    tr_miss_word[WAY_PENDING] = !(tr_stash && tr_full);
    tr_miss_word[WAY_DIRTY] = tr_stash && tr_full;
    tr_miss_word[WAY_PART+:PART_W] = tr_part;
  end

  // Clear presence and ownership of swept ways
  reg [WAY_WORD_W-1:0] tr_swept_word[0:P_WAYS-1];

  always @* begin
    for (w = 0; w < P_WAYS; w = w + 1) begin
      tr_swept_word[w] = tr_tag_set[w*WAY_CELL_W+:WAY_WORD_W];
      tr_swept_word[w][WAY_PRES+:P_CORES] = {P_CORES{1'b0}};
      tr_swept_word[w][WAY_EXCL] = 1'b0;
    end
  end

  // Ways that failed parity keep their stored bits until a maintenance invalidate
  always @* begin
    tr_tag_set_next = tr_tag_set;
    for (w = 0; w < P_WAYS; w = w + 1) begin
      if (tr_init) begin
        tr_tag_set_next[w*WAY_CELL_W+:WAY_CELL_W] = {WAY_CELL_W{1'b0}};
      end else if (tr_write_way[w] && tr_miss) begin
        tr_tag_set_next[w*WAY_CELL_W+:WAY_CELL_W] = {^tr_miss_word, tr_miss_word};
      end else if (tr_write_way[w]) begin
        tr_tag_set_next[w*WAY_CELL_W+:WAY_CELL_W] = {^tr_new_word, tr_new_word};
      end else if (tr_sweep_mask[w]) begin
        tr_tag_set_next[w*WAY_CELL_W+:WAY_CELL_W] = {^tr_swept_word[w], tr_swept_word[w]};
      end
    end
  end

  assign tr_tag_we = tr_init || (tr_go && (tr_tag_wr || tr_miss || (|tr_sweep_mask)));

  // Update replacement state
  reg [RANK_W-1:0] tr_victim_rank;

  always @* begin
    tr_victim_rank = {RANK_W{1'b0}};
    for (w = 0; w < P_WAYS; w = w + 1) begin
      if (tr_victim_onehot[w])
        tr_victim_rank = tr_victim_rank | tr_repl[RRPV_SET_W+w*RANK_W+:RANK_W];
    end
  end

  always @* begin
    tr_repl_next = tr_repl;
    for (w = 0; w < P_WAYS; w = w + 1) begin
      if (tr_repl_hit && tr_hit_onehot[w]) begin
        tr_repl_next[w*RRPV_W+:RRPV_W] = {RRPV_W{1'b0}};
      end else if (tr_miss && tr_victim_onehot[w]) begin
        tr_repl_next[w*RRPV_W+:RRPV_W] = RRPV_INSERT;
      end else if (tr_miss && tr_age_mask[w]) begin
        tr_repl_next[w*RRPV_W+:RRPV_W] = tr_repl[w*RRPV_W+:RRPV_W] + tr_gap;
      end
      if (tr_miss && tr_victim_pinned) begin
        if (tr_victim_onehot[w]) begin
          tr_repl_next[RRPV_SET_W+w*RANK_W+:RANK_W] = {RANK_W{1'b0}};
        end else if (tr_repl[RRPV_SET_W+w*RANK_W+:RANK_W] < tr_victim_rank) begin
          tr_repl_next[RRPV_SET_W+w*RANK_W+:RANK_W] = tr_repl[RRPV_SET_W+w*RANK_W+:RANK_W] + RANK_ONE;
        end
      end
    end
    if (tr_init || !tr_go) tr_repl_next = tr_init ? tr_repl_init : tr_repl;
  end

  assign tr_repl_we = tr_init || (tr_go && (tr_repl_hit || tr_miss));

endmodule
