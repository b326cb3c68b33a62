// Coherence decision

module isl_tag_decide (
    td_valid,
    td_kind,
    td_req,
    td_core,
    td_full,
    td_tgt,
    td_grant_in,
    td_dirty_in,
    td_err_in,
    td_sack_in,
    td_snp_in,
    td_hasdata_in,
    td_hit,
    td_hit_word,
    td_hit_pinned,
    td_ms_hit,
    td_ms_class_ok,
    td_ms_beat_ok,
    td_ib_hit,
    td_sn_hit,
    td_wb_block,
    td_gnt_cores,
    td_victim_found,
    td_parity_only,
    td_win_ro,
    td_win_recalled,
    td_win_closing,
    td_mnt,
    td_scan,
    td_mt_word,
    td_mt_perr,
    td_mt_busy,
    td_mt_in,
    td_pf,
    td_pf_free,
    td_part,
    td_held,
    td_wb_any,
    td_park,
    td_park_reason,
    td_miss,
    td_need_ms,
    td_ms_kind,
    td_ms_low,
    td_merge,
    td_need_gnt,
    td_grant,
    td_hsnp,
    td_rsnp,
    td_snp_op,
    td_snp_tgt,
    td_writego,
    td_dc_valid,
    td_dc_op,
    td_rs_valid,
    td_rs_op,
    td_sa_now,
    td_sa_err,
    td_tag_wr,
    td_new_word,
    td_repl_hit,
    td_occ_inc,
    td_gdrop,
    td_done,
    td_unresv,
    td_mt_done,
    td_mt_clean,
    td_mt_recall,
    td_mt_evict,
    td_mt_sweep,
    td_mt_retry,
    td_mt_err,
    td_init,
    td_pf_drop,
    td_pf_reason,
    td_pf_cancel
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

  localparam [1:0] UNRESV_NONE = 2'd0;
  localparam [1:0] UNRESV_ONE = 2'd1;
  localparam [1:0] UNRESV_BOTH = 2'd2;

  input td_valid;
  input [OPK_W-1:0] td_kind;
  input [REQ_OP_W-1:0] td_req;
  input [CORE_W-1:0] td_core;
  input td_full;
  input [P_CORES-1:0] td_tgt;
  input [GNT_W-1:0] td_grant_in;
  input td_dirty_in;
  input td_err_in;
  input td_sack_in;
  input [SNP_OP_W-1:0] td_snp_in;
  input td_hasdata_in;
  input td_hit;
  input [WAY_WORD_W-1:0] td_hit_word;
  input td_hit_pinned;
  input td_ms_hit;
  input td_ms_class_ok;
  input td_ms_beat_ok;
  input td_ib_hit;
  input td_sn_hit;
  input td_wb_block;
  input [P_CORES-1:0] td_gnt_cores;
  input td_victim_found;
  input td_parity_only;
  input td_win_ro;
  input td_win_recalled;
  input td_win_closing;
  input [MNT_OP_W-1:0] td_mnt;
  input td_scan;
  input [WAY_WORD_W-1:0] td_mt_word;
  input td_mt_perr;
  input td_mt_busy;
  input td_mt_in;
  input td_pf;
  input td_pf_free;
  input [PART_W-1:0] td_part;
  input td_held;
  input td_wb_any;
  output reg td_park;
  output reg [PK_W-1:0] td_park_reason;
  output reg td_miss;
  output reg td_need_ms;
  output reg [MSK_W-1:0] td_ms_kind;
  output reg td_ms_low;
  output reg td_merge;
  output reg td_need_gnt;
  output reg [GNT_W-1:0] td_grant;
  output reg td_hsnp;
  output reg td_rsnp;
  output reg [SNP_OP_W-1:0] td_snp_op;
  output reg [P_CORES-1:0] td_snp_tgt;
  output reg td_writego;
  output reg td_dc_valid;
  output reg [DC_OP_W-1:0] td_dc_op;
  output reg td_rs_valid;
  output reg [RSP_OP_W-1:0] td_rs_op;
  output reg td_sa_now;
  output reg td_sa_err;
  output reg td_tag_wr;
  output reg [WAY_WORD_W-1:0] td_new_word;
  output reg td_repl_hit;
  output reg td_occ_inc;
  output reg td_gdrop;
  output reg td_done;
  output reg [1:0] td_unresv;
  output reg td_mt_done;
  output reg td_mt_clean;
  output reg td_mt_recall;
  output reg td_mt_evict;
  output reg td_mt_sweep;
  output reg td_mt_retry;
  output reg td_mt_err;
  output reg td_init;
  output reg td_pf_drop;
  output reg [PFD_W-1:0] td_pf_reason;
  output reg td_pf_cancel;

  wire [P_CORES-1:0] td_core_onehot;
  wire td_hit_pending;
  wire td_hit_excl;
  wire [P_CORES-1:0] td_hit_pres;
  wire [P_CORES-1:0] td_others;
  wire td_line_busy;
  wire td_unique;
  wire td_owner;
  wire td_give_excl;

  // Decode line state
  assign td_core_onehot = CORE_ONE << td_core;
  assign td_hit_pending = td_hit_word[WAY_PENDING];
  assign td_hit_excl = td_hit_word[WAY_EXCL];
  assign td_hit_pres = td_hit ? td_hit_word[WAY_PRES+:P_CORES] : {P_CORES{1'b0}};
  assign td_others = td_hit_pres & ~td_core_onehot;
  assign td_line_busy = td_ms_hit || td_ib_hit || td_sn_hit || td_wb_block || (td_hit && td_hit_pending);
  assign td_unique = (td_req == REQ_READ_UNIQUE) || (td_req == REQ_CLEAN_UNIQUE);
  assign td_owner = td_hit && td_hit_excl && (td_hit_pres == td_core_onehot);
  assign td_give_excl = !(|td_others) && !td_hit_pinned && !td_win_closing;

  // Decode the maintenance way
  wire td_mt_valid = td_mt_word[WAY_VALID];
  wire td_mt_dirty = td_mt_word[WAY_DIRTY];
  wire [P_CORES-1:0] td_mt_pres = td_mt_word[WAY_PRES+:P_CORES];
  wire td_mt_live = td_mt_valid && td_mt_in && !td_mt_perr;

  // A failed way may show a false pending bit, so only the busy sources hold it then
  wire td_mt_hold = td_mt_busy || (!td_mt_perr && td_mt_word[WAY_PENDING]);

  always @* begin
    td_park = 1'b0;
    td_park_reason = PK_LINE;
    td_miss = 1'b0;
    td_need_ms = 1'b0;
    td_ms_kind = MSK_CORE_RS;
    td_ms_low = 1'b0;
    td_merge = 1'b0;
    td_need_gnt = 1'b0;
    td_grant = GNT_NONE;
    td_hsnp = 1'b0;
    td_rsnp = 1'b0;
    td_snp_op = SNP_INV;
    td_snp_tgt = {P_CORES{1'b0}};
    td_writego = 1'b0;
    td_dc_valid = 1'b0;
    td_dc_op = DC_RD;
    td_rs_valid = 1'b0;
    td_rs_op = RSP_ERROR;
    td_sa_now = 1'b0;
    td_sa_err = 1'b0;
    td_tag_wr = 1'b0;
    td_new_word = td_hit_word;
    td_repl_hit = 1'b0;
    td_occ_inc = 1'b0;
    td_gdrop = 1'b0;
    td_done = 1'b0;
    td_unresv = UNRESV_NONE;
    td_mt_done = 1'b0;
    td_mt_clean = 1'b0;
    td_mt_recall = 1'b0;
    td_mt_evict = 1'b0;
    td_mt_sweep = 1'b0;
    td_mt_retry = 1'b0;
    td_mt_err = 1'b0;
    td_init = 1'b0;
    td_pf_drop = 1'b0;
    td_pf_reason = PFD_HIT;
    td_pf_cancel = 1'b0;

    if (td_valid && td_pf) begin
      // Drop a prefetch that cannot miss cleanly, it never parks
      td_pf_drop = 1'b1;
      if (td_win_ro || td_win_closing) begin
        td_pf_reason = PFD_WIN;
      end else if (td_held) begin
        td_pf_reason = PFD_HELD;
      end else if (td_line_busy || td_wb_any || (|td_gnt_cores)) begin
        td_pf_reason = PFD_BUSY;
      end else if (td_hit) begin
        td_pf_reason = PFD_HIT;
      end else if (!td_victim_found) begin
        td_pf_reason = PFD_WAY;
      end else begin
        td_pf_drop = 1'b0;
        td_miss = 1'b1;
        td_need_ms = 1'b1;
        td_ms_kind = MSK_PF;
        td_grant = GNT_S;
      end
    end else if (td_valid) begin
      case (td_kind)

        // Serve core requests
        OPK_CORE: begin
          td_unresv = UNRESV_BOTH;
          td_done   = 1'b1;
          if (td_gnt_cores[td_core]) begin
            td_park = 1'b1;
            td_park_reason = PK_GRANT;
          end else if (td_unique && td_win_ro) begin
            td_rs_valid = 1'b1;
            td_rs_op = RSP_ERROR;
            td_unresv = UNRESV_ONE;
          end else if (td_unique && td_win_closing) begin
            td_park = 1'b1;
            td_park_reason = PK_WIN;
          end else if (td_req == REQ_READ_SHARED) begin
            if (td_ms_hit && !td_ib_hit && !td_sn_hit && !td_wb_block) begin
              // The MSHR unit clears ms_mergeable late, so it is checked again in P4
              if (!td_ms_class_ok) begin
                td_park = 1'b1;
                td_park_reason = PK_MSHR;
              end else if (!td_ms_beat_ok) begin
                td_park = 1'b1;
                td_park_reason = PK_LINE;
              end else begin
                td_merge = 1'b1;
                td_need_gnt = !td_win_ro;
              end
            end else if (td_line_busy) begin
              td_park = 1'b1;
              td_park_reason = PK_LINE;
            end else if (td_win_ro && td_hit && !td_win_recalled && (|td_hit_pres)) begin
              if (|(td_hit_pres & td_gnt_cores)) begin
                td_park = 1'b1;
                td_park_reason = PK_GRANT;
              end else begin
                td_hsnp = 1'b1;
                td_snp_op = SNP_INV;
                td_snp_tgt = td_hit_pres;
              end
            end else if (td_win_ro && td_hit) begin
              td_grant = GNT_RO;
              td_dc_valid = 1'b1;
              td_dc_op = DC_RD;
              td_unresv = UNRESV_NONE;
              td_tag_wr = 1'b1;
              td_new_word[WAY_PRES+:P_CORES] = {P_CORES{1'b0}};
              td_new_word[WAY_EXCL] = 1'b0;
              td_repl_hit = 1'b1;
            end else if (td_win_ro) begin
              td_miss = 1'b1;
              td_need_ms = 1'b1;
              td_ms_kind = MSK_CORE_RS;
              td_grant = GNT_RO;
            end else if (td_hit && td_hit_excl && (|td_others)) begin
              if (|(td_others & td_gnt_cores)) begin
                td_park = 1'b1;
                td_park_reason = PK_GRANT;
              end else begin
                td_hsnp = 1'b1;
                td_snp_op = SNP_SHARED;
                td_snp_tgt = td_others;
              end
            end else if (td_hit) begin
              td_grant = td_give_excl ? GNT_E : GNT_S;
              td_need_gnt = 1'b1;
              td_dc_valid = 1'b1;
              td_dc_op = DC_RD;
              td_unresv = UNRESV_NONE;
              td_tag_wr = 1'b1;
              td_new_word[WAY_PRES+:P_CORES] = td_hit_pres | td_core_onehot;
              td_new_word[WAY_EXCL] = td_give_excl;
              td_repl_hit = 1'b1;
            end else begin
              td_miss = 1'b1;
              td_need_ms = 1'b1;
              td_ms_kind = MSK_CORE_RS;
              td_grant = td_win_closing ? GNT_S : GNT_E;
              td_need_gnt = 1'b1;
            end
          end else if (td_unique) begin
            if (td_line_busy) begin
              td_park = 1'b1;
              td_park_reason = PK_LINE;
            end else if (td_hit && (|td_others)) begin
              if (|(td_others & td_gnt_cores)) begin
                td_park = 1'b1;
                td_park_reason = PK_GRANT;
              end else begin
                td_hsnp = 1'b1;
                td_snp_op = SNP_INV;
                td_snp_tgt = td_others;
              end
            end else if (td_hit) begin
              td_grant = GNT_E;
              td_need_gnt = 1'b1;
              td_tag_wr = 1'b1;
              td_new_word[WAY_PRES+:P_CORES] = td_core_onehot;
              td_new_word[WAY_EXCL] = 1'b1;
              td_repl_hit = 1'b1;

              // A CleanUnique whose requester lost its copy is served as a ReadUnique
              if ((td_req == REQ_CLEAN_UNIQUE) && td_hit_pres[td_core]) begin
                td_rs_valid = 1'b1;
                td_rs_op = RSP_GRANT;
                td_unresv = UNRESV_ONE;
              end else begin
                td_dc_valid = 1'b1;
                td_dc_op = DC_RD;
                td_unresv = UNRESV_NONE;
              end
            end else begin
              td_miss = 1'b1;
              td_need_ms = 1'b1;
              td_ms_kind = MSK_CORE_RU;
              td_grant = GNT_E;
              td_need_gnt = 1'b1;
            end
          end else if (td_req == REQ_WRITE_BACK) begin
            if (td_line_busy) begin
              td_park = 1'b1;
              td_park_reason = PK_LINE;
            end else if (td_owner) begin
              td_writego = 1'b1;
              td_rs_valid = 1'b1;
              td_rs_op = RSP_WRITE_GO;
              td_unresv = UNRESV_ONE;
            end else begin
              td_rs_valid = 1'b1;
              td_rs_op = RSP_WRITE_STALE;
              td_unresv = UNRESV_ONE;
              td_tag_wr = td_hit && td_hit_pres[td_core];
              td_new_word[WAY_PRES+:P_CORES] = td_others;
              td_new_word[WAY_EXCL] = td_hit_excl && (|td_others);
            end
          end else if (td_req == REQ_EVICT) begin
            if (td_line_busy) begin
              td_park = 1'b1;
              td_park_reason = PK_LINE;
            end else begin
              td_rs_valid = 1'b1;
              td_rs_op = RSP_EVICT_ACK;
              td_unresv = UNRESV_ONE;
              td_tag_wr = td_hit && td_hit_pres[td_core];
              td_new_word[WAY_PRES+:P_CORES] = td_others;
              td_new_word[WAY_EXCL] = td_hit_excl && (|td_others);
            end
          end else begin
            td_rs_valid = 1'b1;
            td_rs_op = RSP_ERROR;
            td_unresv = UNRESV_ONE;
          end

          // Refuse a miss whose candidate ways all failed parity, park one that found them busy
          if (td_miss && !td_victim_found) begin
            td_miss = 1'b0;
            td_need_ms = 1'b0;
            td_need_gnt = 1'b0;
            td_grant = GNT_NONE;
            if (td_parity_only) begin
              td_rs_valid = 1'b1;
              td_rs_op = RSP_ERROR;
              td_unresv = UNRESV_ONE;
            end else begin
              td_park = 1'b1;
              td_park_reason = PK_WAY;
            end
          end

          if (td_park || td_hsnp) td_done = 1'b0;
        end

        // Serve stash line writes
        OPK_STASH: begin
          td_done = 1'b1;
          if (td_win_ro) begin
            td_sa_now = 1'b1;
            td_sa_err = 1'b1;
          end else if (td_win_closing) begin
            td_park = 1'b1;
            td_park_reason = PK_WIN;
          end else if (td_pf_free && td_full && td_hit && td_hit_pending && !td_sn_hit &&
                       !td_wb_block) begin
            // Take the way of an untargeted prefetch fill and cancel the fill
            td_pf_cancel = 1'b1;
            td_dc_valid = 1'b1;
            td_dc_op = DC_WR;
            td_sa_now = 1'b1;
            td_tag_wr = 1'b1;
            td_new_word[WAY_PENDING] = 1'b0;
            td_new_word[WAY_DIRTY] = 1'b1;
            td_new_word[WAY_EXCL] = 1'b0;
            td_new_word[WAY_PRES+:P_CORES] = {P_CORES{1'b0}};
            td_new_word[WAY_PART+:PART_W] = td_part;
            td_repl_hit = 1'b1;
            td_occ_inc = 1'b1;
          end else if (td_ms_hit) begin
            td_park = 1'b1;
            td_park_reason = PK_MSHR;
          end else if (td_line_busy) begin
            td_park = 1'b1;
            td_park_reason = PK_LINE;
          end else if (td_hit && (|td_hit_pres)) begin
            if (|(td_hit_pres & td_gnt_cores)) begin
              td_park = 1'b1;
              td_park_reason = PK_GRANT;
            end else if (td_full) begin
              // Write a full line now and let the snoop entry acknowledge it at the last answer
              td_rsnp = 1'b1;
              td_snp_op = SNP_INV;
              td_snp_tgt = td_hit_pres;
              td_dc_valid = 1'b1;
              td_dc_op = DC_WR;
              td_tag_wr = 1'b1;
              td_new_word[WAY_PRES+:P_CORES] = {P_CORES{1'b0}};
              td_new_word[WAY_EXCL] = 1'b0;
              td_new_word[WAY_DIRTY] = 1'b1;
              td_repl_hit = 1'b1;
            end else begin
              td_hsnp = 1'b1;
              td_snp_op = SNP_INV;
              td_snp_tgt = td_hit_pres;
            end
          end else if (td_hit) begin
            td_dc_valid = 1'b1;
            td_dc_op = td_full ? DC_WR : DC_MERGE;
            td_sa_now = 1'b1;
            td_tag_wr = 1'b1;
            td_new_word[WAY_DIRTY] = 1'b1;
            td_repl_hit = 1'b1;
          end else if (!td_victim_found) begin
            if (td_parity_only) begin
              td_sa_now = 1'b1;
              td_sa_err = 1'b1;
            end else begin
              td_park = 1'b1;
              td_park_reason = PK_WAY;
            end
          end else if (td_full) begin
            td_miss   = 1'b1;
            td_sa_now = 1'b1;
          end else begin
            td_miss = 1'b1;
            td_need_ms = 1'b1;
            td_ms_kind = MSK_STASH;
            td_ms_low = 1'b1;
          end
          if (td_park || td_hsnp) td_done = 1'b0;
        end

        // Install fill
        OPK_INSTALL: begin
          td_sa_now = td_sack_in;
          td_sa_err = td_err_in || !td_hit;
          if (td_hit && td_err_in) begin
            td_tag_wr = 1'b1;
            td_new_word = {WAY_WORD_W{1'b0}};
            td_gdrop = 1'b1;
          end else if (td_hit) begin
            td_tag_wr = 1'b1;
            td_new_word[WAY_PENDING] = 1'b0;
            td_new_word[WAY_DIRTY] = td_dirty_in;
            td_new_word[WAY_EXCL] = (td_grant_in == GNT_E);
            td_new_word[WAY_PRES+:P_CORES] = (td_grant_in == GNT_RO) ? {P_CORES{1'b0}} : td_tgt;
            td_dc_valid = 1'b1;
            td_dc_op = DC_WR;
            td_occ_inc = 1'b1;
          end else begin
            td_gdrop = td_err_in;
          end
        end

        // Complete snoop
        OPK_SNP_DONE: begin
          if (td_hit && !td_hit_pending) begin
            td_tag_wr = 1'b1;
            if (td_snp_in == SNP_SHARED) begin
              td_new_word[WAY_EXCL] = 1'b0;
            end else begin
              td_new_word[WAY_PRES+:P_CORES] = td_hit_pres & ~td_tgt;
              td_new_word[WAY_EXCL] = td_hit_excl && (|(td_hit_pres & ~td_tgt));
            end
            if (td_hasdata_in) begin
              td_dc_valid = 1'b1;
              td_dc_op = DC_WR;
              td_new_word[WAY_DIRTY] = 1'b1;
            end
          end
        end

        // Write WriteBack data
        OPK_WB_DATA: begin
          if (td_hit && !td_hit_pending) begin
            td_tag_wr = 1'b1;
            td_new_word[WAY_PRES+:P_CORES] = td_others;
            td_new_word[WAY_EXCL] = 1'b0;
            td_new_word[WAY_DIRTY] = 1'b1;
            td_dc_valid = 1'b1;
            td_dc_op = DC_WR;
          end
        end

        // Write scrubbed line
        OPK_SCRUB: begin
          if (td_hit && !td_hit_pending) begin
            td_dc_valid = 1'b1;
            td_dc_op = DC_WR;
          end
        end

        // Scan a set or act on one way
        OPK_MAINT: begin
          td_mt_done  = 1'b1;
          td_new_word = td_mt_word;
          if (td_scan) begin
            td_mt_sweep = (td_mnt == MNT_WIN_SWEEP);
          end else if ((td_mnt == MNT_CLEAN) || (td_mnt == MNT_RECALL) ||
                       (td_mnt == MNT_INVALIDATE)) begin
            if (td_mt_hold) begin
              td_mt_retry = 1'b1;
            end else if (td_mt_perr && (td_mnt == MNT_INVALIDATE)) begin
              td_tag_wr   = 1'b1;
              td_new_word = {WAY_WORD_W{1'b0}};
            end else if (td_mt_perr) begin
              td_mt_err = 1'b1;
            end else if (td_mt_live && (td_mnt == MNT_CLEAN) && td_mt_dirty) begin
              td_mt_clean = 1'b1;
              td_dc_valid = 1'b1;
              td_dc_op = DC_RD_WB;
              td_tag_wr = 1'b1;
              td_new_word[WAY_DIRTY] = 1'b0;
            end else if (td_mt_live && (td_mnt == MNT_RECALL) && (|td_mt_pres)) begin
              td_mt_recall = 1'b1;
            end else if (td_mt_live && (td_mnt == MNT_INVALIDATE)) begin
              td_mt_evict = 1'b1;
              td_dc_valid = td_mt_dirty;
              td_dc_op = DC_RD_WB;
              td_tag_wr = 1'b1;
              td_new_word = {WAY_WORD_W{1'b0}};
            end
          end
        end

        default: td_init = 1'b1;
      endcase
    end
  end

endmodule
