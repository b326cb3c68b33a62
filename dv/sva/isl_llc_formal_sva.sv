// Formal property twins for simulation

module isl_tag_pipe_formal_sva (
    clk,
    rst_n,
    tp_valid_p2,
    tp_part_p2,
    tp_valid_p3,
    tp_valid_p4,
    tp_go_p4,
    tp_miss_p4,
    tp_kind_p4,
    tp_pin_p4,
    tp_tag_set_p4,
    tp_valid_p5,
    tp_kind_p5,
    tp_tag_we_p5,
    tp_tag_set_p5,
    tp_way_p5,
    tp_act_loaded,
    tp_act_gen,
    tp_act_masks,
    tp_act_pinned,
    cf_gen,
    cf_masks,
    cf_pinned,
    tp_gt_alloc_p5,
    tp_gidx_p5,
    tp_grant_p5,
    tp_ms_alloc_valid,
    tp_ms_alloc_idx,
    tp_ms_merge_valid,
    tp_ms_merge_idx,
    gt_valid,
    gt_addr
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

  input logic clk;
  input logic rst_n;
  input logic tp_valid_p2;
  input logic [PART_W-1:0] tp_part_p2;
  input logic tp_valid_p3;
  input logic tp_valid_p4;
  input logic tp_go_p4;
  input logic tp_miss_p4;
  input logic [OPK_W-1:0] tp_kind_p4;
  input logic tp_pin_p4;
  input logic [TAG_SET_W-1:0] tp_tag_set_p4;
  input logic tp_valid_p5;
  input logic [OPK_W-1:0] tp_kind_p5;
  input logic tp_tag_we_p5;
  input logic [TAG_SET_W-1:0] tp_tag_set_p5;
  input logic [WAY_W-1:0] tp_way_p5;
  input logic tp_act_loaded;
  input logic [GEN_W-1:0] tp_act_gen;
  input logic [PARTS*P_WAYS-1:0] tp_act_masks;
  input logic [P_WAYS-1:0] tp_act_pinned;
  input logic [GEN_W-1:0] cf_gen;
  input logic [PARTS*P_WAYS-1:0] cf_masks;
  input logic [P_WAYS-1:0] cf_pinned;
  input logic tp_gt_alloc_p5;
  input logic [GRANT_W-1:0] tp_gidx_p5;
  input logic [GNT_W-1:0] tp_grant_p5;
  input logic tp_ms_alloc_valid;
  input logic [MSHR_W-1:0] tp_ms_alloc_idx;
  input logic tp_ms_merge_valid;
  input logic [MSHR_W-1:0] tp_ms_merge_idx;
  input logic [P_GRANTS-1:0] gt_valid;
  input logic [LINE_W-1:0] gt_addr[0:P_GRANTS-1];

  // Carry the generation each op read at P2 down to P5
  logic [P_WAYS-1:0] chk_mask_p3;
  logic [P_WAYS-1:0] chk_pinned_p3;
  logic [P_WAYS-1:0] chk_mask_p4;
  logic [P_WAYS-1:0] chk_pinned_p4;
  logic [P_WAYS-1:0] chk_mask_p5;
  logic [P_WAYS-1:0] chk_pinned_p5;
  logic chk_alloc_p5;
  logic chk_pin_stash_p5;
  logic [TAG_SET_W-1:0] chk_old_set_p5;
  always @(posedge clk) begin
    if (tp_valid_p2) begin
      chk_mask_p3   <= tp_act_masks[tp_part_p2*P_WAYS+:P_WAYS];
      chk_pinned_p3 <= tp_act_pinned;
    end
    if (tp_valid_p3) begin
      chk_mask_p4   <= chk_mask_p3;
      chk_pinned_p4 <= chk_pinned_p3;
    end
    if (tp_valid_p4) begin
      chk_mask_p5 <= chk_mask_p4;
      chk_pinned_p5 <= chk_pinned_p4;
      chk_alloc_p5 <= tp_go_p4 && tp_miss_p4 && ((tp_kind_p4 == OPK_CORE) || (tp_kind_p4 == OPK_STASH));
      chk_pin_stash_p5 <= (tp_kind_p4 == OPK_STASH) && tp_pin_p4;
      chk_old_set_p5 <= tp_tag_set_p4;
    end
  end

  wire chk_write_p5 = tp_valid_p5 && tp_tag_we_p5 && (tp_kind_p5 != OPK_INIT);
  wire chk_alloc_now = tp_valid_p5 && chk_alloc_p5;
  wire chk_pinned_rule = chk_pin_stash_p5 && (chk_pinned_p5 != 0);

  // Property 5: victims lie in the ways the op's generation allows
  p5_active_is_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tp_act_loaded && (tp_act_gen == cf_gen)) |-> ((tp_act_masks == cf_masks) && (tp_act_pinned == cf_pinned)));
  p5_pinned_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_alloc_now && chk_pinned_rule) |-> chk_pinned_p5[tp_way_p5]);
  p5_masked_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_alloc_now && !chk_pinned_rule) |-> (chk_mask_p5[tp_way_p5] && !chk_pinned_p5[tp_way_p5]));

  // Record the class of every grant entry; a merge turns its primary's E into S
  logic [  GNT_W-1:0] chk_class  [0:P_GRANTS-1];
  logic [GRANT_W-1:0] chk_ms_gidx[ 0:P_MSHRS-1];
  always @(posedge clk) begin
    if (tp_valid_p5 && tp_gt_alloc_p5) chk_class[tp_gidx_p5] <= tp_grant_p5;
    if (tp_ms_alloc_valid) chk_ms_gidx[tp_ms_alloc_idx] <= tp_gidx_p5;
    if (tp_ms_merge_valid) chk_class[chk_ms_gidx[tp_ms_merge_idx]] <= GNT_S;
  end

  genvar w;
  genvar j;
  generate
    for (w = 0; w < P_WAYS; w = w + 1) begin : g_way
      wire old_live = chk_old_set_p5[w*WAY_CELL_W+WAY_VALID] && !chk_old_set_p5[w*WAY_CELL_W+WAY_PENDING];
      wire new_valid = tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID];
      wire new_excl = tp_tag_set_p5[w*WAY_CELL_W+WAY_EXCL];
      wire [P_CORES-1:0] new_pres = tp_tag_set_p5[w*WAY_CELL_W+WAY_PRES+:P_CORES];
      wire same_tag = (tp_tag_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W] ==
                       chk_old_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W]);

      // Property 6: a valid line in a pinned way leaves only by stash
      p6_pinned_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          (chk_write_p5 && (tp_kind_p5 != OPK_STASH) && (tp_kind_p5 != OPK_MAINT) &&
           chk_pinned_p5[w] && old_live) |->
          (new_valid && same_tag));

      // Property 1: an exclusive owner is the only core present
      p1_single_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          (chk_write_p5 && new_valid && new_excl) |-> $onehot0(
          new_pres
      ));
    end

    // Property 1: no E grant shares its line with another outstanding grant
    for (w = 0; w < P_GRANTS; w = w + 1) begin : g_grant
      for (j = w + 1; j < P_GRANTS; j = j + 1) begin : g_pair
        p1_single_e_grant :
        assert property (@(posedge clk) disable iff (!rst_n)
            (gt_valid[w] && gt_valid[j] && (gt_addr[w] == gt_addr[j])) |->
            ((chk_class[w] != GNT_E) && (chk_class[j] != GNT_E)));
      end
    end
  endgenerate

endmodule

module isl_mshr_formal_sva (
    clk,
    rst_n,
    ms_valid,
    ms_addr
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

  input logic clk;
  input logic rst_n;
  input logic [P_MSHRS-1:0] ms_valid;
  input logic [LINE_W-1:0] ms_addr[0:P_MSHRS-1];

  // Property 4: no two MSHRs for one line
  genvar i;
  genvar j;
  generate
    for (i = 0; i < P_MSHRS; i = i + 1) begin : g_first
      for (j = i + 1; j < P_MSHRS; j = j + 1) begin : g_second
        p4_one_mshr_per_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(ms_valid[i] && ms_valid[j] && (ms_addr[i] == ms_addr[j])));
      end
    end
  endgenerate

endmodule

module isl_llc_formal_sva (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_txid,
    rdat_valid,
    rdat_op,
    rdat_txid,
    rdat_grant,
    rdat_last,
    snp_valid,
    snp_op,
    snp_addr,
    snp_limit,
    snp_home,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    ta_we,
    ta_set,
    ta_word,
    ms_valid,
    ms_addr,
    ib_valid,
    ib_addr,
    pipe_install,
    pipe_addr,
    sn_valid,
    sn_addr,
    sn_tgt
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

  // Hang bound only, because the block states no reply bound
  parameter RSP_BOUND = 2000;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_tag_fields.vh"

  localparam TXIDS = 1 << TXID_W;
  localparam HOMES = 1 << HOME_W;
  localparam IB_DEPTH = 4;
  localparam TRACK_LINES = (P_SLICES == 1 && LINE_W <= 12);

  input logic clk;
  input logic rst_n;
  input logic [P_CORES-1:0] req_valid;
  input logic [P_CORES*REQ_OP_W-1:0] req_op;
  input logic [P_CORES*LINE_W-1:0] req_addr;
  input logic [P_CORES*TXID_W-1:0] req_txid;
  input logic [P_CORES-1:0] rdat_valid;
  input logic [P_CORES*RSP_OP_W-1:0] rdat_op;
  input logic [P_CORES*TXID_W-1:0] rdat_txid;
  input logic [P_CORES*GNT_W-1:0] rdat_grant;
  input logic [P_CORES-1:0] rdat_last;
  input logic [P_CORES-1:0] snp_valid;
  input logic [P_CORES*SNP_OP_W-1:0] snp_op;
  input logic [P_CORES*LINE_W-1:0] snp_addr;
  input logic [P_CORES*LINE_W-1:0] snp_limit;
  input logic [P_CORES*HOME_W-1:0] snp_home;
  input logic [P_CORES-1:0] srsp_valid;
  input logic [P_CORES*SRSP_OP_W-1:0] srsp_op;
  input logic [P_CORES*HOME_W-1:0] srsp_home;
  input logic [P_CORES*TXID_W-1:0] srsp_txid;
  input logic ta_we;
  input logic [SET_W-1:0] ta_set;
  input logic [TAG_SET_W-1:0] ta_word;
  input logic [P_MSHRS-1:0] ms_valid;
  input logic [LINE_W-1:0] ms_addr[0:P_MSHRS-1];
  input logic [IB_DEPTH-1:0] ib_valid;
  input logic [LINE_W-1:0] ib_addr[0:IB_DEPTH-1];
  input logic [4:0] pipe_install;
  input logic [5*LINE_W-1:0] pipe_addr;
  input logic [P_SNPS-1:0] sn_valid;
  input logic [LINE_W-1:0] sn_addr[0:P_SNPS-1];
  input logic [P_CORES-1:0] sn_tgt[0:P_SNPS-1];

  // Requests issued during the reset walk of the tag arrays wait for it to end
  localparam WALK_CYCLES = P_SETS + P_SETS / 4 + 16;

  logic [15:0] boot_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) boot_count <= 16'd0;
    else if (boot_count != WALK_CYCLES) boot_count <= boot_count + 16'd1;
  end
  wire walk_over = (boot_count == WALK_CYCLES);

  // Follow the offers sent to each core, so that an accept that names one opens a pull. An
  // answer that names no offer is a protocol error, which the block drops.
  logic [HOMES-1:0] offer_sent[0:P_CORES-1];
  logic [LINE_W-1:0] offer_line[0:P_CORES-1][0:HOMES-1];
  logic [P_CORES-1:0] pull_open;
  always @* begin
    for (int core = 0; core < P_CORES; core = core + 1) begin
      pull_open[core] = srsp_valid[core] &&
          (srsp_op[core*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT) &&
          offer_sent[core][srsp_home[core*HOME_W+:HOME_W]];
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < P_CORES; core = core + 1) offer_sent[core] <= {HOMES{1'b0}};
    end else begin
      for (int core = 0; core < P_CORES; core = core + 1) begin
        if (srsp_valid[core] && (srsp_op[core*SRSP_OP_W+:SRSP_OP_W] >= SRSP_STASH_ACCEPT))
          offer_sent[core][srsp_home[core*HOME_W+:HOME_W]] <= 1'b0;
        if (snp_valid[core] && (snp_op[core*SNP_OP_W+:SNP_OP_W] == SNP_STASH)) begin
          offer_sent[core][snp_home[core*HOME_W+:HOME_W]] <= 1'b1;
          offer_line[core][snp_home[core*HOME_W+:HOME_W]] <= snp_addr[core*LINE_W+:LINE_W];
        end
      end
    end
  end

  genvar c;
  genvar t;
  generate
    for (c = 0; c < P_CORES; c = c + 1) begin : g_core
      wire [TXID_W-1:0] req_id = req_txid[c*TXID_W+:TXID_W];
      wire [TXID_W-1:0] rsp_id = rdat_txid[c*TXID_W+:TXID_W];
      wire [TXID_W-1:0] pull_id = srsp_txid[c*TXID_W+:TXID_W];

      // Property 7: every request is answered within the bound
      for (t = 0; t < TXIDS; t = t + 1) begin : g_txid
        p7_reply_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            (walk_over && req_valid[c] && (req_id == t)) |->
            ##[1:RSP_BOUND] (rdat_valid[c] && rdat_last[c] && (rsp_id == t)));

        // A pull is answered within the same bound, counted from its accept
        p7_pull_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            (walk_over && pull_open[c] && (pull_id == t)) |->
            ##[1:RSP_BOUND] (rdat_valid[c] && rdat_last[c] && (rsp_id == t)));
      end
    end
  endgenerate

  // Property 2: inclusion of every tracked private copy, checked where lines can be listed.
  // An install op between its front-end issue and its P5 write still tracks its targets.
  generate
    if (TRACK_LINES) begin : g_inclusion
      localparam LINES = 1 << LINE_W;
      logic [P_CORES-1:0] has[0:LINES-1];
      logic [LINE_W-1:0] tx_addr[0:P_CORES-1][0:TXIDS-1];
      logic [TAG_SET_W-1:0] tags[0:P_SETS-1];
      logic inclusion_ok;
      integer core;
      integer line;
      integer way;
      integer k;

      // Follow grants, snoops, WriteBacks and Evicts at the ports
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (line = 0; line < LINES; line = line + 1) has[line] <= {P_CORES{1'b0}};
        end else begin
          for (core = 0; core < P_CORES; core = core + 1) begin
            if (pull_open[core])
              tx_addr[core][srsp_txid[core*TXID_W+:TXID_W]] <=
                  offer_line[core][srsp_home[core*HOME_W+:HOME_W]];
            if (req_valid[core]) begin
              tx_addr[core][req_txid[core*TXID_W+:TXID_W]] <= req_addr[core*LINE_W+:LINE_W];
              if ((req_op[core*REQ_OP_W+:REQ_OP_W] == REQ_WRITE_BACK) ||
                  (req_op[core*REQ_OP_W+:REQ_OP_W] == REQ_EVICT))
                has[req_addr[core*LINE_W+:LINE_W]][core] <= 1'b0;
            end
            if (snp_valid[core] && (snp_op[core*SNP_OP_W+:SNP_OP_W] == SNP_INV))
              has[snp_addr[core*LINE_W+:LINE_W]][core] <= 1'b0;
            if (rdat_valid[core] && rdat_last[core] &&
                ((rdat_op[core*RSP_OP_W+:RSP_OP_W] == RSP_DATA) ||
                 (rdat_op[core*RSP_OP_W+:RSP_OP_W] == RSP_GRANT)) &&
                ((rdat_grant[core*GNT_W+:GNT_W] == GNT_S) || (rdat_grant[core*GNT_W+:GNT_W] == GNT_E)))
              has[tx_addr[core][rdat_txid[core*TXID_W+:TXID_W]]][core] <= 1'b1;
          end
        end
      end

      // Shadow the tag array writes
      always @(posedge clk) begin
        if (ta_we) tags[ta_set] <= ta_word;
      end

      // Look every tracked copy up in the LLC state
      always @(negedge clk) begin
        inclusion_ok = 1'b1;
        for (line = 0; line < LINES; line = line + 1) begin
          for (core = 0; core < P_CORES; core = core + 1) begin
            if (has[line][core]) begin
              logic found;
              found = 1'b0;
              for (way = 0; way < P_WAYS; way = way + 1) begin
                if (tags[line[SET_W-1:0]][way*WAY_CELL_W+WAY_VALID] &&
                    (tags[line[SET_W-1:0]][way*WAY_CELL_W+WAY_TAG+:TAG_W] == (line >> SET_W)) &&
                    tags[line[SET_W-1:0]][way*WAY_CELL_W+WAY_PRES+core])
                  found = 1'b1;
              end
              for (k = 0; k < P_MSHRS; k = k + 1)
              if (ms_valid[k] && (ms_addr[k] == line)) found = 1'b1;
              for (k = 0; k < IB_DEPTH; k = k + 1)
              if (ib_valid[k] && (ib_addr[k] == line)) found = 1'b1;
              for (k = 0; k < 5; k = k + 1)
              if (pipe_install[k] && (pipe_addr[k*LINE_W+:LINE_W] == line)) found = 1'b1;
              for (k = 0; k < P_SNPS; k = k + 1)
              if (sn_valid[k] && (sn_addr[k] == line) && sn_tgt[k][core]) found = 1'b1;
              if (!found) inclusion_ok = 1'b0;
            end
          end
        end
      end

      p2_inclusion :
      assert property (@(posedge clk) disable iff (!rst_n) inclusion_ok);
    end
  endgenerate

endmodule

bind isl_tag_pipe isl_tag_pipe_formal_sva #(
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
) u_tag_pipe_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tp_valid_p2(tp_valid_p2),
    .tp_part_p2(tp_pay_p2[OFS_PART+:PART_W]),
    .tp_valid_p3(tp_valid_p3),
    .tp_valid_p4(tp_valid_p4),
    .tp_go_p4(u_issue.tp_go_p4),
    .tp_miss_p4(tp_miss_p4),
    .tp_kind_p4(tp_pay_p4[OFS_KIND+:OPK_W]),
    .tp_pin_p4(tp_pay_p4[OFS_PIN]),
    .tp_tag_set_p4(tp_tag_set_p4),
    .tp_valid_p5(tp_valid_p5),
    .tp_kind_p5(tp_kind_p5),
    .tp_tag_we_p5(tp_tag_we_p5),
    .tp_tag_set_p5(tp_tag_set_p5),
    .tp_way_p5(tp_way_p5),
    .tp_act_loaded(tp_act_loaded),
    .tp_act_gen(tp_act_gen),
    .tp_act_masks(tp_act_masks),
    .tp_act_pinned(tp_act_pinned),
    .cf_gen(cf_gen),
    .cf_masks(cf_masks),
    .cf_pinned(cf_pinned),
    .tp_gt_alloc_p5(tp_gt_alloc_p5),
    .tp_gidx_p5(tp_gidx_p5),
    .tp_grant_p5(u_issue.tp_grant_p5),
    .tp_ms_alloc_valid(tp_ms_alloc_valid),
    .tp_ms_alloc_idx(tp_ms_alloc_idx),
    .tp_ms_merge_valid(tp_ms_merge_valid),
    .tp_ms_merge_idx(tp_ms_merge_idx),
    .gt_valid(u_grants.gt_valid),
    .gt_addr(u_grants.gt_addr)
);

bind isl_mshr isl_mshr_formal_sva #(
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
) u_mshr_formal_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ms_valid(ms_valid),
    .ms_addr(ms_addr)
);

bind isl_llc isl_llc_formal_sva #(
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
) u_llc_formal_sva (
    .clk(clk),
    .rst_n(g_slice[0].u_slice.rst_n),
    .req_valid(req_valid),
    .req_op(req_op),
    .req_addr(req_addr),
    .req_txid(req_txid),
    .rdat_valid(rdat_valid),
    .rdat_op(rdat_op),
    .rdat_txid(rdat_txid),
    .rdat_grant(rdat_grant),
    .rdat_last(rdat_last),
    .snp_valid(snp_valid),
    .snp_op(snp_op),
    .snp_addr(snp_addr),
    .snp_limit(snp_limit),
    .snp_home(snp_home),
    .srsp_valid(srsp_valid),
    .srsp_op(srsp_op),
    .srsp_home(srsp_home),
    .srsp_txid(srsp_txid),
    .ta_we(g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_tag_p5),
    .ta_set(g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_set_p5),
    .ta_word(g_slice[0].u_slice.u_tag_pipe.u_arrays.ta_wr_tag_word_p5),
    .ms_valid(g_slice[0].u_slice.u_mshr.ms_valid),
    .ms_addr(g_slice[0].u_slice.u_mshr.ms_addr),
    .ib_valid(g_slice[0].u_slice.u_mshr.u_install_buf.ms_ib_valid),
    .ib_addr(g_slice[0].u_slice.u_mshr.u_install_buf.ms_ib_addr),
    // The op kind is the lowest field of the payload (OFS_KIND is 0)
    .pipe_install({
      g_slice[0].u_slice.u_tag_pipe.tp_valid_p5 && (g_slice[0].u_slice.u_tag_pipe.tp_kind_p5 == OPK_INSTALL),
      g_slice[0].u_slice.u_tag_pipe.tp_valid_p4 && (g_slice[0].u_slice.u_tag_pipe.tp_pay_p4[OPK_W-1:0] == OPK_INSTALL),
      g_slice[0].u_slice.u_tag_pipe.tp_valid_p3 && (g_slice[0].u_slice.u_tag_pipe.tp_pay_p3[OPK_W-1:0] == OPK_INSTALL),
      g_slice[0].u_slice.u_tag_pipe.tp_valid_p2 && (g_slice[0].u_slice.u_tag_pipe.tp_kind_p2 == OPK_INSTALL),
      g_slice[0].u_slice.u_tag_pipe.fe_op_valid_p1 && (g_slice[0].u_slice.u_tag_pipe.fe_op_kind_p1 == OPK_INSTALL)
    }),
    .pipe_addr(g_slice[0].u_slice.u_tag_pipe.tp_stage_addr),
    .sn_valid(g_slice[0].u_slice.u_snoop.sn_valid),
    .sn_addr(g_slice[0].u_slice.u_snoop.sn_addr),
    .sn_tgt(g_slice[0].u_slice.u_snoop.sn_tgt)
);
