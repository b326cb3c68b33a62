// Tag pipeline checkers

module isl_tag_pipe_sva #(
    parameter P_CORES = 8,
    parameter P_SLICES = 4,
    parameter P_SETS = 2048,
    parameter P_WAYS = 16,
    parameter P_MSHRS = 32,
    parameter P_WBS = 16,
    parameter P_WATS = 40,
    parameter P_SNPS = 16,
    parameter P_WAITS = 16,
    parameter P_GRANTS = 64,
    parameter P_PA = 40,
    parameter LINE_W = P_PA - 6,
    parameter SET_W = (P_SETS > 1) ? $clog2(P_SETS) : 1,
    parameter CORE_W = (P_CORES > 1) ? $clog2(P_CORES) : 1,
    parameter MSHR_W = (P_MSHRS > 1) ? $clog2(P_MSHRS) : 1,
    parameter WB_W = (P_WBS > 1) ? $clog2(P_WBS) : 1,
    parameter SNP_W = (P_SNPS > 1) ? $clog2(P_SNPS) : 1,
    parameter GRANT_W = (P_GRANTS > 1) ? $clog2(P_GRANTS) : 1,
    parameter HOME_LOCAL_W = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fe_op_valid_p1,
    input logic [                     2:0] fe_op_kind_p1,
    input logic [              LINE_W-1:0] fe_op_addr_p1,
    input logic                            tp_valid_p2,
    input logic                            tp_valid_p3,
    input logic                            tp_valid_p4,
    input logic                            tp_valid_p5,
    input logic [              LINE_W-1:0] tp_addr_p2,
    input logic [              LINE_W-1:0] tp_addr_p3,
    input logic [              LINE_W-1:0] tp_addr_p4,
    input logic [              LINE_W-1:0] tp_addr_p5,
    input logic [                     2:0] tp_kind_p5,
    input logic                            tp_tag_we_p5,
    input logic                            tp_repl_we_p5,
    input logic                            tp_pk_valid,
    input logic [                     2:0] tp_pk_reason,
    input logic                            tp_pk_wake,
    input logic                            tp_dn_valid,
    input logic [                     1:0] tp_rs_unresv,
    input logic                            tp_ms_alloc_valid,
    input logic [              MSHR_W-1:0] tp_ms_alloc_idx,
    input logic [                     1:0] tp_ms_alloc_kind,
    input logic                            tp_ms_merge_valid,
    input logic [              MSHR_W-1:0] tp_ms_merge_idx,
    input logic                            tp_sn_alloc_valid,
    input logic [               SNP_W-1:0] tp_sn_alloc_idx,
    input logic [             P_CORES-1:0] tp_sn_alloc_tgt,
    input logic [              LINE_W-1:0] tp_sn_alloc_addr,
    input logic                            tp_sn_alloc_victim,
    input logic                            tp_sn_alloc_wb_valid,
    input logic [                WB_W-1:0] tp_sn_alloc_wb_idx,
    input logic                            tp_wb_alloc_valid,
    input logic [                WB_W-1:0] tp_wb_alloc_idx,
    input logic                            tp_wb_alloc_need_snoop,
    input logic                            tp_dc_valid,
    input logic [                     2:0] tp_dc_op,
    input logic                            tp_rs_valid,
    input logic                            tp_sa_valid,
    input logic                            tp_sn_alloc_stash,
    input logic                            sn_sa_valid,
    input logic                            sn_sa_ready,
    input logic                            sn_rel_valid,
    input logic [              LINE_W-1:0] sn_rel_addr,
    input logic [             P_MSHRS-1:0] ms_free,
    input logic [             P_MSHRS-1:0] ms_mergeable,
    input logic [               P_WBS-1:0] wb_free,
    input logic [              P_SNPS-1:0] sn_free,
    input logic [            P_GRANTS-1:0] tp_gt_free,
    input logic                            tp_gt_alloc_p5,
    input logic [             GRANT_W-1:0] tp_gidx_p5,
    input logic [              CORE_W-1:0] tp_core_p5,
    input logic                            tp_gdrop_p5,
    input logic [            P_GRANTS-1:0] tp_gdrop_vec_p5,
    input logic [             P_CORES-1:0] xb_sr_valid,
    input logic [           P_CORES*3-1:0] xb_sr_op,
    input logic [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home,
    input logic                            tp_err_valid,
    input logic [                     2:0] tp_err_kind,
    input logic [                     1:0] tp_dc_grant,
    input logic [        HOME_LOCAL_W-1:0] tp_dc_home,
    input logic [                     1:0] tp_ms_alloc_grant,
    input logic                            tp_mt_done,
    input logic                            tp_mt_scan,
    input logic                            tp_mt_retry,
    input logic [              P_WAYS-1:0] tp_gt_wmask_p2,
    input logic [              P_WAYS-1:0] tp_sweep_mask_p4,
    input logic                            tp_valid_p2_pf,
    input logic                            ms_lk_ib_hit_p2,
    input logic                            ms_lk_ib_pf_p2,
    input logic [             P_MSHRS-1:0] ms_pf,
    input logic                            tp_pf_p4,
    input logic                            tp_miss_p4,
    input logic [              P_WAYS-1:0] tp_victim_onehot_p4,
    input logic [              P_WAYS-1:0] tp_pinned_p3,
    input logic [             P_CORES-1:0] tp_v_pres_p4,
    input logic                            tp_v_excl_p4,
    input logic                            tp_pf_p5,
    input logic                            tp_pf_drop,
    input logic [                     2:0] tp_pf_drop_reason,
    input logic                            tp_pf_late,
    input logic                            tp_ms_cancel_valid,
    input logic [              MSHR_W-1:0] tp_ms_cancel_idx
);

  localparam [2:0] OPK_CORE = 3'd0;
  localparam [2:0] OPK_STASH = 3'd1;
  localparam [2:0] OPK_MAINT = 3'd6;
  localparam [1:0] GNT_RO = 2'd3;
  localparam [2:0] DC_RD = 3'd0;
  localparam [1:0] MSK_STASH = 2'd2;
  localparam [2:0] SRSP_COMP_ACK = 3'd2;
  localparam [1:0] HOME_GRANT = 2'd0;
  localparam MSHR_MERGE = (P_MSHRS < 4) ? P_MSHRS : 4;
  localparam WB_KEPT = (P_WBS > 2) ? 2 : 1;
  localparam SNP_KEPT = 1;
  localparam [2:0] PK_WAY = 3'd5;
  localparam [2:0] PK_LINE = 3'd0;
  localparam [2:0] DC_WR = 3'd2;
  localparam [1:0] MSK_PF = 2'd3;
  localparam [1:0] GNT_S = 2'd1;
  localparam [2:0] PFD_HIT = 3'd1;
  localparam [2:0] PFD_BUSY = 3'd2;
  localparam [2:0] PFD_WIN = 3'd3;
  localparam [2:0] PFD_HELD = 3'd4;
  localparam [2:0] PFD_MSHR = 3'd5;
  localparam [2:0] PFD_WAY = 3'd6;
  localparam [2:0] PFD_WB = 3'd7;

  // Shadow of the grant table, built from allocations and CompAcks
  logic                            shadow_valid  [P_GRANTS];
  logic [              LINE_W-1:0] shadow_addr   [P_GRANTS];
  logic [              CORE_W-1:0] shadow_core   [P_GRANTS];
  logic [            P_GRANTS-1:0] shadow_ack;
  logic [             P_CORES-1:0] shadow_owe_sn;

  // The grant table takes CompAcks one cycle after the lane
  logic [             P_CORES-1:0] lane_ack_q;
  logic [P_CORES*HOME_LOCAL_W-1:0] lane_home_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ack_q <= '0;
    end else begin
      for (int c = 0; c < P_CORES; c++) begin
        lane_ack_q[c] <= xb_sr_valid[c] && (xb_sr_op[c*3+:3] == SRSP_COMP_ACK) &&
            (xb_sr_home[c*HOME_LOCAL_W+6+:2] == HOME_GRANT);
      end
      lane_home_q <= xb_sr_home;
    end
  end

  always_comb begin
    shadow_ack = '0;
    for (int c = 0; c < P_CORES; c++) begin
      if (lane_ack_q[c]) begin
        for (int e = 0; e < P_GRANTS; e++) begin
          if (shadow_valid[e] && (lane_home_q[c*HOME_LOCAL_W+:6] == e) && (shadow_core[e] == c))
            shadow_ack[e] = 1'b1;
        end
      end
    end
    shadow_owe_sn = '0;
    for (int e = 0; e < P_GRANTS; e++) begin
      if (shadow_valid[e] && (shadow_addr[e] == tp_sn_alloc_addr))
        shadow_owe_sn[shadow_core[e]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < P_GRANTS; e++) shadow_valid[e] <= 1'b0;
    end else begin
      for (int e = 0; e < P_GRANTS; e++) begin
        if (shadow_ack[e] || (tp_valid_p5 && tp_gdrop_p5 && tp_gdrop_vec_p5[e]))
          shadow_valid[e] <= 1'b0;
      end
      if (tp_valid_p5 && tp_gt_alloc_p5) begin
        shadow_valid[tp_gidx_p5] <= 1'b1;
        shadow_addr[tp_gidx_p5]  <= tp_addr_p5;
        shadow_core[tp_gidx_p5]  <= tp_core_p5;
      end
    end
  end

  // Check grant table against its shadow
  genvar g;
  generate
    for (g = 0; g < P_GRANTS; g++) begin : g_shadow
      a_gt_shadow :
      assert property (@(posedge clk) disable iff (!rst_n) tp_gt_free[g] == !shadow_valid[g])
      else $error("isl_tag_pipe: grant entry %0d disagrees with its shadow", g);
    end
  endgenerate

  a_gt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && tp_gt_alloc_p5 |-> tp_gt_free[tp_gidx_p5])
  else $error("isl_tag_pipe: grant entry allocated twice");

  logic shadow_owe_alloc;

  always_comb begin
    shadow_owe_alloc = 1'b0;
    for (int e = 0; e < P_GRANTS; e++) begin
      if (shadow_valid[e] && (shadow_addr[e] == tp_addr_p5) && (shadow_core[e] == tp_core_p5))
        shadow_owe_alloc = 1'b1;
    end
  end

  a_gt_one_per_core_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && tp_gt_alloc_p5 |-> !shadow_owe_alloc)
  else $error("isl_tag_pipe: second grant entry for one core and line");

  // No snoop to a core that owes CompAck for the line
  a_snoop_after_compack :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_sn_alloc_valid |-> (tp_sn_alloc_tgt & shadow_owe_sn) == '0)
  else $error("isl_tag_pipe: snoop to a core whose CompAck is outstanding");

  // Check the front end's bank and set rules
  a_bank_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_op_valid_p1 && tp_valid_p5 && (tp_tag_we_p5 || tp_repl_we_p5)
      |-> fe_op_addr_p1[1:0] != tp_addr_p5[1:0])
  else $error("isl_tag_pipe: tag bank read and written in one cycle");

  a_set_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_op_valid_p1 |-> !(tp_valid_p2 && (tp_addr_p2[SET_W-1:0] == fe_op_addr_p1[SET_W-1:0])) &&
      !(tp_valid_p3 && (tp_addr_p3[SET_W-1:0] == fe_op_addr_p1[SET_W-1:0])) &&
      !(tp_valid_p4 && (tp_addr_p4[SET_W-1:0] == fe_op_addr_p1[SET_W-1:0])))
  else $error("isl_tag_pipe: op issued to a set held by an op in P1..P4");

  // Check allocations against free vectors and kept entries
  a_ms_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid |-> ms_free[tp_ms_alloc_idx])
  else $error("isl_tag_pipe: MSHR %0d allocated while busy", tp_ms_alloc_idx);

  a_ms_stash_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && (tp_ms_alloc_kind == MSK_STASH) |-> tp_ms_alloc_idx < MSHR_MERGE)
  else $error("isl_tag_pipe: partial stash miss in an MSHR without merge data");

  a_wb_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid |-> wb_free[tp_wb_alloc_idx] &&
      ((tp_wb_alloc_idx < P_WBS - WB_KEPT) || (tp_kind_p5 == OPK_MAINT)))
  else $error("isl_tag_pipe: writeback entry %0d busy or kept", tp_wb_alloc_idx);

  a_sn_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_sn_alloc_valid |-> sn_free[tp_sn_alloc_idx] &&
      ((tp_sn_alloc_idx < P_SNPS - SNP_KEPT) || (tp_kind_p5 == OPK_MAINT)))
  else $error("isl_tag_pipe: snoop entry %0d busy or kept", tp_sn_alloc_idx);

  logic [P_MSHRS-1:0] mergeable_q;

  always_ff @(posedge clk) mergeable_q <= ms_mergeable;

  // A victim entry waits for a snoop result exactly when the snoop entry sends one
  a_victim_result_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tp_sn_alloc_valid && tp_sn_alloc_wb_valid) ==
      (tp_wb_alloc_valid && tp_wb_alloc_need_snoop))
  else $error("isl_tag_pipe: snoop result and writeback entry disagree");

  a_victim_result_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_sn_alloc_valid && tp_sn_alloc_wb_valid |-> tp_sn_alloc_wb_idx == tp_wb_alloc_idx)
  else $error("isl_tag_pipe: snoop result sent to another writeback entry");

  a_merge_mergeable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid |-> mergeable_q[tp_ms_merge_idx])
  else $error("isl_tag_pipe: merge into an MSHR that was not mergeable at P4");

  a_one_ms_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(tp_ms_alloc_valid && tp_ms_merge_valid))
  else $error("isl_tag_pipe: MSHR allocation and merge from one op");

  // Check park and done
  a_park_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(tp_pk_valid && tp_dn_valid))
  else $error("isl_tag_pipe: op both parked and done");

  a_park_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid || tp_dn_valid |-> tp_valid_p5 && ((tp_kind_p5 == OPK_CORE) || (tp_kind_p5 == OPK_STASH)))
  else $error("isl_tag_pipe: completion op parked or released a slot");

  // A grant entry freed while a way park is in P2 to P4 must wake it, because the wait buffer
  // only sees frees from P5 on
  logic [P_GRANTS-1:0] gt_free_q;
  logic [         1:0] gt_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_free_q <= '1;
      gt_rise_q <= '0;
    end else begin
      gt_free_q <= tp_gt_free;
      gt_rise_q <= {gt_rise_q[0], |(tp_gt_free & ~gt_free_q)};
    end
  end

  a_way_park_grant_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid && (tp_pk_reason == PK_WAY) && (gt_rise_q != '0) |-> tp_pk_wake)
  else $error("isl_tag_pipe: way park missed a grant freed after its lookup");

  // Tell P5 acknowledgments from those the snoop engine passes through
  logic sa_p5;

  assign sa_p5 = tp_sa_valid && !(sn_sa_valid && sn_sa_ready);

  // A snoop entry release seen between lookup and park must wake a line park, because the wait
  // buffer only sees releases from P5 on
  logic [       2:0] sn_rel_q;
  logic [LINE_W-1:0] sn_rel_addr_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_rel_q <= '0;
    end else begin
      sn_rel_q <= {sn_rel_q[1:0], sn_rel_valid};
      sn_rel_addr_q[0] <= sn_rel_addr;
      sn_rel_addr_q[1] <= sn_rel_addr_q[0];
      sn_rel_addr_q[2] <= sn_rel_addr_q[1];
    end
  end

  logic sn_rel_seen_p5;

  always_comb begin
    sn_rel_seen_p5 = sn_rel_valid && (sn_rel_addr == tp_addr_p5);
    for (int k = 0; k < 3; k++)
    if (sn_rel_q[k] && (sn_rel_addr_q[k] == tp_addr_p5)) sn_rel_seen_p5 = 1'b1;
  end

  a_line_park_release_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid && (tp_pk_reason == PK_LINE) && sn_rel_seen_p5 |-> tp_pk_wake)
  else $error("isl_tag_pipe: line park missed a snoop release after its lookup");

  // A full-line stash recall writes in its own pass and leaves its acknowledgment to the entry
  a_stash_recall_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_sn_alloc_valid && tp_sn_alloc_stash |->
      tp_dn_valid && tp_dc_valid && (tp_dc_op == DC_WR) && !tp_sn_alloc_victim && sn_sa_ready)
  else $error("isl_tag_pipe: stash recall not written in one pass, or acknowledged at P5");

  c_stash_recall :
  cover property (@(posedge clk) disable iff (!rst_n) tp_sn_alloc_valid && tp_sn_alloc_stash);

  c_stash_ack_held :
  cover property (@(posedge clk) disable iff (!rst_n) sn_sa_valid && !sn_sa_ready);

  a_core_stash_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && !tp_pf_p5 && ((tp_kind_p5 == OPK_CORE) || (tp_kind_p5 == OPK_STASH)) |->
      tp_pk_valid || tp_dn_valid)
  else $error("isl_tag_pipe: core or stash op neither parked nor done");

  // Read-only grants take no grant entry and name no home
  a_ro_data_untracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_dc_valid && (tp_dc_op == DC_RD) && (tp_dc_grant == GNT_RO) |->
      !tp_gt_alloc_p5 && (tp_dc_home == '0))
  else $error("isl_tag_pipe: RO hit tracked or sent with a home");

  a_ro_fill_untracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && (tp_ms_alloc_grant == GNT_RO) |-> !tp_gt_alloc_p5)
  else $error("isl_tag_pipe: RO fill took a grant entry");

  // Check maintenance completions
  a_mt_done_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mt_done == (tp_valid_p5 && (tp_kind_p5 == OPK_MAINT)))
  else $error("isl_tag_pipe: maintenance op without exactly one completion");

  a_mt_retry_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mt_done && (tp_mt_retry || tp_mt_scan) |-> !tp_wb_alloc_valid && !tp_sn_alloc_valid &&
      !tp_dc_valid && !tp_ms_alloc_valid)
  else $error("isl_tag_pipe: maintenance scan or retry took an entry");

  a_mt_retry_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mt_done && tp_mt_retry |-> !tp_tag_we_p5)
  else $error("isl_tag_pipe: maintenance retry changed the tags");

  a_mt_no_ms :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mt_done |-> !tp_ms_alloc_valid && !tp_ms_merge_valid && !tp_rs_valid && !sa_p5)
  else $error("isl_tag_pipe: maintenance op answered a requester");

  a_park_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid |-> !tp_ms_alloc_valid && !tp_ms_merge_valid && !tp_wb_alloc_valid && !tp_dc_valid &&
      !tp_rs_valid && !sa_p5 && !tp_tag_we_p5)
  else $error("isl_tag_pipe: parked op changed state");

  a_park_snoop_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid && tp_sn_alloc_valid |-> !tp_sn_alloc_victim)
  else $error("isl_tag_pipe: parked op started a back-invalidation");

  // Check response room bookkeeping, two slots per core op
  a_unresv :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && !tp_pf_p5 && (tp_kind_p5 == OPK_CORE) |->
      (tp_rs_unresv + ((tp_dc_valid && (tp_dc_op == DC_RD)) ? 2 : 0) + (tp_rs_valid ? 1 : 0)) == 2)
  else $error("isl_tag_pipe: response slots not returned exactly");

  a_unresv_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_rs_unresv != 2'd0 |-> tp_valid_p5 && !tp_pf_p5 && (tp_kind_p5 == OPK_CORE))
  else $error("isl_tag_pipe: slots returned for an op that reserved none");

  a_rsp_and_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tp_rs_valid && tp_dc_valid && (tp_dc_op == DC_RD)))
  else $error("isl_tag_pipe: one op sent data and a dataless response");

  a_err_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_err_valid |-> (tp_err_kind == 3'd4) || (tp_err_kind == 3'd5))
  else $error("isl_tag_pipe: unexpected error kind");

  // A window sweep runs after the range recall, when every tracked grant in the range has
  // had its CompAck, so it never clears the presence of a line that still owes one.
  a_sweep_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) tp_valid_p4 |-> (tp_sweep_mask_p4 & $past(
      tp_gt_wmask_p2, 2
  )) == '0)
  else $error("isl_tag_pipe: window sweep clears a line with a CompAck outstanding");

  // A prefetch either allocates its MSHR or is dropped, and never parks or answers
  a_pf_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && tp_pf_p5 |-> tp_pf_drop != tp_ms_alloc_valid)
  else $error("isl_tag_pipe: prefetch neither dropped nor allocated, or both");

  a_pf_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p5 && tp_pf_p5 |-> !tp_pk_valid && !tp_dn_valid && (tp_rs_unresv == 2'd0) &&
      !tp_rs_valid && !sa_p5 && !tp_ms_merge_valid && !tp_sn_alloc_valid && !tp_gt_alloc_p5 &&
      !(tp_dc_valid && (tp_dc_op != 3'd1)))
  else $error("isl_tag_pipe: prefetch parked, answered, snooped or took a grant entry");

  a_pf_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n) tp_pf_drop |-> tp_valid_p5 && tp_pf_p5)
  else $error("isl_tag_pipe: drop reported for an op that is no prefetch");

  a_pf_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && (tp_ms_alloc_kind == MSK_PF) |-> tp_pf_p5 && (tp_ms_alloc_grant == GNT_S))
  else $error("isl_tag_pipe: prefetch MSHR opened by another op or with another class");

  // The P3 pinned mask of the op now in P4
  logic [P_WAYS-1:0] pinned_p4;

  always_ff @(posedge clk) pinned_p4 <= tp_pinned_p3;

  a_pf_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_p4 && tp_pf_p4 && tp_miss_p4 |-> ((tp_victim_onehot_p4 & pinned_p4) == '0) &&
      (tp_v_pres_p4 == '0) && !tp_v_excl_p4)
  else $error("isl_tag_pipe: prefetch victim is pinned or has a holder");

  a_pf_cancel_stash :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_cancel_valid |-> tp_valid_p5 && (tp_kind_p5 == OPK_STASH) && sa_p5 && tp_dc_valid &&
      (tp_dc_op == DC_WR) && !tp_ms_alloc_valid && !tp_pk_valid)
  else $error("isl_tag_pipe: fill cancelled other than by a stash written at P5");

  // Carry the install-buffer match of P2 to P5
  logic [2:0] ib_pf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ib_pf_q <= '0;
    else ib_pf_q <= {ib_pf_q[1:0], tp_valid_p2_pf && ms_lk_ib_hit_p2 && ms_lk_ib_pf_p2};
  end

  c_pf_drop_hit :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_HIT));

  c_pf_drop_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_BUSY));

  c_pf_drop_win :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_WIN));

  c_pf_drop_held :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_HELD));

  c_pf_drop_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_MSHR));

  c_pf_drop_way :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_WAY));

  c_pf_drop_wb :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_WB));

  c_pf_merge :
  cover property (@(posedge clk) disable iff (!rst_n) tp_ms_merge_valid && ms_pf[tp_ms_merge_idx]);

  c_pf_late_park :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_late && tp_pk_valid);

  c_pf_cancel_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) tp_ms_cancel_valid && !ib_pf_q[2]);

  c_pf_cancel_ib :
  cover property (@(posedge clk) disable iff (!rst_n) tp_ms_cancel_valid && ib_pf_q[2]);

  c_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) tp_valid_p4 && (tp_sweep_mask_p4 != '0));

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pk_valid);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) tp_ms_merge_valid);

  c_victim_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) tp_sn_alloc_valid && tp_sn_alloc_victim);

  c_mt_retry :
  cover property (@(posedge clk) disable iff (!rst_n) tp_mt_done && tp_mt_retry);

  c_mt_kept_wb :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid && (tp_wb_alloc_idx >= P_WBS - WB_KEPT));

endmodule

bind isl_tag_pipe isl_tag_pipe_sva #(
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
) u_tag_pipe_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fe_op_valid_p1        (fe_op_valid_p1),
    .fe_op_kind_p1         (fe_op_kind_p1),
    .fe_op_addr_p1         (fe_op_addr_p1),
    .tp_valid_p2           (tp_valid_p2),
    .tp_valid_p3           (tp_valid_p3),
    .tp_valid_p4           (tp_valid_p4),
    .tp_valid_p5           (tp_valid_p5),
    .tp_addr_p2            (tp_addr_p2),
    .tp_addr_p3            (tp_addr_p3),
    .tp_addr_p4            (tp_addr_p4),
    .tp_addr_p5            (tp_addr_p5),
    .tp_kind_p5            (tp_kind_p5),
    .tp_tag_we_p5          (tp_tag_we_p5),
    .tp_repl_we_p5         (tp_repl_we_p5),
    .tp_pk_valid           (tp_pk_valid),
    .tp_pk_reason          (tp_pk_reason),
    .tp_pk_wake            (tp_pk_wake),
    .tp_dn_valid           (tp_dn_valid),
    .tp_rs_unresv          (tp_rs_unresv),
    .tp_ms_alloc_valid     (tp_ms_alloc_valid),
    .tp_ms_alloc_idx       (tp_ms_alloc_idx),
    .tp_ms_alloc_kind      (tp_ms_alloc_kind),
    .tp_ms_merge_valid     (tp_ms_merge_valid),
    .tp_ms_merge_idx       (tp_ms_merge_idx),
    .tp_sn_alloc_valid     (tp_sn_alloc_valid),
    .tp_sn_alloc_idx       (tp_sn_alloc_idx),
    .tp_sn_alloc_tgt       (tp_sn_alloc_tgt),
    .tp_sn_alloc_addr      (tp_sn_alloc_addr),
    .tp_sn_alloc_victim    (tp_sn_alloc_victim),
    .tp_sn_alloc_wb_valid  (tp_sn_alloc_wb_valid),
    .tp_sn_alloc_wb_idx    (tp_sn_alloc_wb_idx),
    .tp_wb_alloc_valid     (tp_wb_alloc_valid),
    .tp_wb_alloc_idx       (tp_wb_alloc_idx),
    .tp_wb_alloc_need_snoop(tp_wb_alloc_need_snoop),
    .tp_dc_valid           (tp_dc_valid),
    .tp_dc_op              (tp_dc_op),
    .tp_rs_valid           (tp_rs_valid),
    .tp_sa_valid           (tp_sa_valid),
    .tp_sn_alloc_stash     (tp_sn_alloc_stash),
    .sn_sa_valid           (sn_sa_valid),
    .sn_sa_ready           (sn_sa_ready),
    .sn_rel_valid          (sn_rel_valid),
    .sn_rel_addr           (sn_rel_addr),
    .ms_free               (ms_free),
    .ms_mergeable          (ms_mergeable),
    .wb_free               (wb_free),
    .sn_free               (sn_free),
    .tp_gt_free            (tp_gt_free),
    .tp_gt_alloc_p5        (tp_gt_alloc_p5),
    .tp_gidx_p5            (tp_gidx_p5),
    .tp_core_p5            (tp_ms_alloc_core),
    .tp_gdrop_p5           (tp_gdrop_p5),
    .tp_gdrop_vec_p5       (tp_gdrop_vec_p5),
    .xb_sr_valid           (xb_sr_valid),
    .xb_sr_op              (xb_sr_op),
    .xb_sr_home            (xb_sr_home),
    .tp_err_valid          (tp_err_valid),
    .tp_err_kind           (tp_err_kind),
    .tp_dc_grant           (tp_dc_grant),
    .tp_dc_home            (tp_dc_home),
    .tp_ms_alloc_grant     (tp_ms_alloc_grant),
    .tp_mt_done            (tp_mt_done),
    .tp_mt_scan            (tp_mt_scan),
    .tp_mt_retry           (tp_mt_retry),
    .tp_gt_wmask_p2        (tp_gt_wmask_p2),
    .tp_sweep_mask_p4      (u_issue.tp_sweep_mask_p4),
    .tp_valid_p2_pf        (tp_valid_p2),
    .ms_lk_ib_hit_p2       (ms_lk_ib_hit_p2),
    .ms_lk_ib_pf_p2        (ms_lk_ib_pf_p2),
    .ms_pf                 (ms_pf),
    .tp_pf_p4              (tp_pf_p4),
    .tp_miss_p4            (tp_miss_p4),
    .tp_victim_onehot_p4   (tp_victim_onehot_p4),
    .tp_pinned_p3          (tp_pinned_p3),
    .tp_v_pres_p4          (u_issue.tp_v_pres_p4),
    .tp_v_excl_p4          (u_issue.tp_v_excl_p4),
    .tp_pf_p5              (tp_pf_p5),
    .tp_pf_drop            (tp_pf_drop),
    .tp_pf_drop_reason     (tp_pf_drop_reason),
    .tp_pf_late            (tp_pf_late),
    .tp_ms_cancel_valid    (tp_ms_cancel_valid),
    .tp_ms_cancel_idx      (tp_ms_cancel_idx)
);
