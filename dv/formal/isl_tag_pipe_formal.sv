// Tag pipeline formal properties

module isl_tag_pipe_formal (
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
    tp_victim_way_p4,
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

  input clk;
  input rst_n;
  input tp_valid_p2;
  input [PART_W-1:0] tp_part_p2;
  input tp_valid_p3;
  input tp_valid_p4;
  input tp_go_p4;
  input tp_miss_p4;
  input [OPK_W-1:0] tp_kind_p4;
  input tp_pin_p4;
  input [WAY_W-1:0] tp_victim_way_p4;
  input [TAG_SET_W-1:0] tp_tag_set_p4;
  input tp_valid_p5;
  input [OPK_W-1:0] tp_kind_p5;
  input tp_tag_we_p5;
  input [TAG_SET_W-1:0] tp_tag_set_p5;
  input [WAY_W-1:0] tp_way_p5;
  input tp_act_loaded;
  input [GEN_W-1:0] tp_act_gen;
  input [PARTS*P_WAYS-1:0] tp_act_masks;
  input [P_WAYS-1:0] tp_act_pinned;
  input [GEN_W-1:0] cf_gen;
  input [PARTS*P_WAYS-1:0] cf_masks;
  input [P_WAYS-1:0] cf_pinned;
  input tp_gt_alloc_p5;
  input [GRANT_W-1:0] tp_gidx_p5;
  input [GNT_W-1:0] tp_grant_p5;
  input tp_ms_alloc_valid;
  input [MSHR_W-1:0] tp_ms_alloc_idx;
  input tp_ms_merge_valid;
  input [MSHR_W-1:0] tp_ms_merge_idx;
  input [P_GRANTS-1:0] gt_valid;
  input [LINE_W-1:0] gt_addr[0:P_GRANTS-1];

  integer w;
  integer j;

  // Carry the generation each op read at P2 down to P5
  reg [P_WAYS-1:0] chk_mask_p3;
  reg [P_WAYS-1:0] chk_pinned_p3;
  reg [P_WAYS-1:0] chk_mask_p4;
  reg [P_WAYS-1:0] chk_pinned_p4;
  reg [P_WAYS-1:0] chk_mask_p5;
  reg [P_WAYS-1:0] chk_pinned_p5;
  reg chk_alloc_p5;
  reg chk_pin_stash_p5;
  reg [TAG_SET_W-1:0] chk_old_set_p5;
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

  wire chk_write_p5 = tp_valid_p5 && tp_tag_we_p5;

`ifdef CHECK_P5
  // Property 5: victims lie in the ways the op's generation allows
  always @(posedge clk) begin
    if (rst_n) begin
      if (tp_act_loaded && (tp_act_gen == cf_gen)) begin
        assert ((tp_act_masks == cf_masks) && (tp_act_pinned == cf_pinned));
      end
      if (tp_valid_p5 && chk_alloc_p5) begin
        if (chk_pin_stash_p5 && (chk_pinned_p5 != 0))
          assert (chk_pinned_p5[tp_way_p5]);
          else assert (chk_mask_p5[tp_way_p5] && !chk_pinned_p5[tp_way_p5]);
      end
    end
  end
`endif

`ifdef CHECK_P6
  // Property 6: a valid line in a pinned way is evicted only by stash
  // A maintenance INVALIDATE drops the line at software's request and is not an eviction.
  always @(posedge clk) begin
    if (rst_n && chk_write_p5 && (tp_kind_p5 != OPK_STASH) && (tp_kind_p5 != OPK_INIT) &&
        (tp_kind_p5 != OPK_MAINT)) begin
      for (w = 0; w < P_WAYS; w = w + 1) begin
        if (chk_pinned_p5[w] && chk_old_set_p5[w*WAY_CELL_W+WAY_VALID] &&
            !chk_old_set_p5[w*WAY_CELL_W+WAY_PENDING]) begin
          assert (tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID] &&
              (tp_tag_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W] == chk_old_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W]));
        end
      end
    end
  end
`endif

`ifdef CHECK_P1
  // Record the class of every grant entry; a merge turns its primary's E into S
  reg [  GNT_W-1:0] chk_class  [0:P_GRANTS-1];
  reg [GRANT_W-1:0] chk_ms_gidx[ 0:P_MSHRS-1];
  always @(posedge clk) begin
    if (tp_valid_p5 && tp_gt_alloc_p5) chk_class[tp_gidx_p5] <= tp_grant_p5;
    if (tp_ms_alloc_valid) chk_ms_gidx[tp_ms_alloc_idx] <= tp_gidx_p5;
    if (tp_ms_merge_valid) chk_class[chk_ms_gidx[tp_ms_merge_idx]] <= GNT_S;
  end

  // Property 1: an exclusive owner is the only core present, and E grants are alone
  reg [P_CORES-1:0] chk_pres;
  always @(posedge clk) begin
    if (rst_n && chk_write_p5 && (tp_kind_p5 != OPK_INIT)) begin
      for (w = 0; w < P_WAYS; w = w + 1) begin
        chk_pres = tp_tag_set_p5[w*WAY_CELL_W+WAY_PRES+:P_CORES];
        if (tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID] && tp_tag_set_p5[w*WAY_CELL_W+WAY_EXCL])
          assert ((chk_pres & (chk_pres - 1'b1)) == {P_CORES{1'b0}});
      end
    end
    if (rst_n) begin
      for (w = 0; w < P_GRANTS; w = w + 1) begin
        for (j = w + 1; j < P_GRANTS; j = j + 1) begin
          if (gt_valid[w] && gt_valid[j] && (gt_addr[w] == gt_addr[j]))
            assert ((chk_class[w] != GNT_E) && (chk_class[j] != GNT_E));
        end
      end
    end
  end
`endif

endmodule

bind isl_tag_pipe isl_tag_pipe_formal #(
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
) u_tag_pipe_formal (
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
    .tp_victim_way_p4(tp_victim_way_p4),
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
