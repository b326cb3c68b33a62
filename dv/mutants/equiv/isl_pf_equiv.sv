// Stream prefetcher reset equivalence

module isl_pf_equiv (
    clk,
    rst_n,
    xb_tr_valid,
    xb_tr_op,
    xb_tr_addr,
    xb_tr_part,
    cf_gen,
    cf_pf_en,
    cf_pf_base,
    cf_pf_limit,
    cf_pf_dist,
    bw_hold,
    fe_pq_ready
);

  parameter P_CORES = 2;
  parameter P_SLICES = 2;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;
  parameter P_PF_STREAMS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [P_CORES-1:0] xb_tr_valid;
  input wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  input wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  input wire [P_CORES*PART_W-1:0] xb_tr_part;
  input wire [GEN_W-1:0] cf_gen;
  input wire [PF_REGIONS-1:0] cf_pf_en;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  input wire [PF_DIST_W-1:0] cf_pf_dist;
  input wire [P_SLICES*PARTS-1:0] bw_hold;
  input wire [P_SLICES-1:0] fe_pq_ready;

  // Collect the outputs of each copy
  wire [P_SLICES-1:0] original_pq_valid;
  wire [LINE_W-1:0] original_pq_addr;
  wire [PART_W-1:0] original_pq_part;
  wire original_cnt_issue;

  wire [P_SLICES-1:0] mutant_pq_valid;
  wire [LINE_W-1:0] mutant_pq_addr;
  wire [PART_W-1:0] mutant_pq_part;
  wire mutant_cnt_issue;

  isl_pf #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_PA(P_PA),
      .P_PF_STREAMS(P_PF_STREAMS)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .xb_tr_valid(xb_tr_valid),
      .xb_tr_op(xb_tr_op),
      .xb_tr_addr(xb_tr_addr),
      .xb_tr_part(xb_tr_part),
      .cf_gen(cf_gen),
      .cf_pf_en(cf_pf_en),
      .cf_pf_base(cf_pf_base),
      .cf_pf_limit(cf_pf_limit),
      .cf_pf_dist(cf_pf_dist),
      .bw_hold(bw_hold),
      .fe_pq_ready(fe_pq_ready),
      .pf_pq_valid(original_pq_valid),
      .pf_pq_addr(original_pq_addr),
      .pf_pq_part(original_pq_part),
      .pf_cnt_issue(original_cnt_issue)
  );

  isl_pf_mutant #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_PA(P_PA),
      .P_PF_STREAMS(P_PF_STREAMS)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .xb_tr_valid(xb_tr_valid),
      .xb_tr_op(xb_tr_op),
      .xb_tr_addr(xb_tr_addr),
      .xb_tr_part(xb_tr_part),
      .cf_gen(cf_gen),
      .cf_pf_en(cf_pf_en),
      .cf_pf_base(cf_pf_base),
      .cf_pf_limit(cf_pf_limit),
      .cf_pf_dist(cf_pf_dist),
      .bw_hold(bw_hold),
      .fe_pq_ready(fe_pq_ready),
      .pf_pq_valid(mutant_pq_valid),
      .pf_pq_addr(mutant_pq_addr),
      .pf_pq_part(mutant_pq_part),
      .pf_cnt_issue(mutant_cnt_issue)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Track the first adoption of committed settings and the cycle after it
  reg loaded;
  reg settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded  <= 1'b0;
      settled <= 1'b0;
    end else begin
      if (u_original.pf_commit) loaded <= 1'b1;
      settled <= loaded;
    end
  end

  // Compare outputs and every register
  // The active limits differ only until the first adoption, which loads them with the enables.
  // Until then no region is enabled, so nothing trains and no stream exists, and the wrap
  // lines registered for training, taken from the limits, settle one cycle after it.
  always @* begin
    assert (original_pq_valid == mutant_pq_valid);
    assert (original_pq_addr == mutant_pq_addr);
    assert (original_pq_part == mutant_pq_part);
    assert (original_cnt_issue == mutant_cnt_issue);
    if (!loaded) begin
      assert (u_original.pf_act_en == {PF_REGIONS{1'b0}});
      assert (u_original.pf_st_valid == {P_CORES * P_PF_STREAMS{1'b0}});
      assert (u_original.pf_st_live == {P_CORES * P_PF_STREAMS{1'b0}});
    end
    if (settled) assert (loaded);
    if (!settled) assert (u_original.pf_tr_valid_d1 == {P_CORES{1'b0}});
    if (loaded) assert (u_original.pf_act_limit == u_mutant.pf_act_limit);
    if (settled) assert (u_original.pf_tr_next_d1 == u_mutant.pf_tr_next_d1);
    assert (u_original.pf_cf_gen_d1 == u_mutant.pf_cf_gen_d1);
    assert (u_original.pf_cf_en_d1 == u_mutant.pf_cf_en_d1);
    assert (u_original.pf_cf_base_d1 == u_mutant.pf_cf_base_d1);
    assert (u_original.pf_cf_limit_d1 == u_mutant.pf_cf_limit_d1);
    assert (u_original.pf_cf_dist_d1 == u_mutant.pf_cf_dist_d1);
    assert (u_original.pf_act_gen == u_mutant.pf_act_gen);
    assert (u_original.pf_act_en == u_mutant.pf_act_en);
    assert (u_original.pf_act_base == u_mutant.pf_act_base);
    assert (u_original.pf_act_dist == u_mutant.pf_act_dist);
    assert (u_original.pf_st_valid == u_mutant.pf_st_valid);
    assert (u_original.pf_st_live == u_mutant.pf_st_live);
    assert (u_original.pf_st_region == u_mutant.pf_st_region);
    assert (u_original.pf_st_expect == u_mutant.pf_st_expect);
    assert (u_original.pf_st_fetch == u_mutant.pf_st_fetch);
    assert (u_original.pf_st_count == u_mutant.pf_st_count);
    assert (u_original.pf_st_part == u_mutant.pf_st_part);
    assert (u_original.pf_st_age == u_mutant.pf_st_age);
    assert (u_original.pf_tr_valid_d1 == u_mutant.pf_tr_valid_d1);
    assert (u_original.pf_tr_region_d1 == u_mutant.pf_tr_region_d1);
    assert (u_original.pf_tr_line_d1 == u_mutant.pf_tr_line_d1);
    assert (u_original.pf_tr_part_d1 == u_mutant.pf_tr_part_d1);
    assert (u_original.u_arb.arb_mask == u_mutant.u_arb.arb_mask);
  end

endmodule
