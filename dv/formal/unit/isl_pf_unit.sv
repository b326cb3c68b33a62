// Stream prefetcher unit proof

module isl_pf_unit (
    clk,
    rst_n,
    cf_gen,
    cf_pf_en,
    cf_pf_base,
    cf_pf_limit,
    cf_pf_dist,
    bw_hold,
    fe_pq_ready,
    pf_pq_valid,
    pf_pq_addr,
    pf_pq_part,
    pf_cnt_issue,
    pf_cf_en_d1,
    pf_cf_base_d1,
    pf_cf_limit_d1,
    pf_cf_dist_d1,
    pf_act_en,
    pf_act_base,
    pf_act_limit,
    pf_act_dist,
    pf_tr_valid_d1,
    pf_tr_region_d1,
    pf_tr_line_d1,
    pf_tr_next_d1,
    pf_st_valid,
    pf_st_live,
    pf_st_region,
    pf_st_expect,
    pf_st_fetch,
    pf_st_count,
    pf_want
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
  parameter P_PF_STREAMS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam STREAMS = P_CORES * P_PF_STREAMS;
  localparam REGION_W = (PF_REGIONS > 1) ? $clog2(PF_REGIONS) : 1;
  localparam PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
  localparam [LINE_W-1:0] LINE_ONE = 1;

  input clk;
  input rst_n;
  input [GEN_W-1:0] cf_gen;
  input [PF_REGIONS-1:0] cf_pf_en;
  input [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  input [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  input [PF_DIST_W-1:0] cf_pf_dist;
  input [P_SLICES*PARTS-1:0] bw_hold;
  input [P_SLICES-1:0] fe_pq_ready;
  input [P_SLICES-1:0] pf_pq_valid;
  input [LINE_W-1:0] pf_pq_addr;
  input [PART_W-1:0] pf_pq_part;
  input pf_cnt_issue;
  input [PF_REGIONS-1:0] pf_cf_en_d1;
  input [PF_REGIONS*PAGE_W-1:0] pf_cf_base_d1;
  input [PF_REGIONS*PAGE_W-1:0] pf_cf_limit_d1;
  input [PF_DIST_W-1:0] pf_cf_dist_d1;
  input [PF_REGIONS-1:0] pf_act_en;
  input [PF_REGIONS*PAGE_W-1:0] pf_act_base;
  input [PF_REGIONS*PAGE_W-1:0] pf_act_limit;
  input [PF_DIST_W-1:0] pf_act_dist;
  input [P_CORES-1:0] pf_tr_valid_d1;
  input [P_CORES*REGION_W-1:0] pf_tr_region_d1;
  input [P_CORES*LINE_W-1:0] pf_tr_line_d1;
  input [P_CORES*PF_REGIONS*LINE_W-1:0] pf_tr_next_d1;
  input [STREAMS-1:0] pf_st_valid;
  input [STREAMS-1:0] pf_st_live;
  input [STREAMS*REGION_W-1:0] pf_st_region;
  input [STREAMS*LINE_W-1:0] pf_st_expect;
  input [STREAMS*LINE_W-1:0] pf_st_fetch;
  input [STREAMS*PF_DIST_W-1:0] pf_st_count;
  input [STREAMS-1:0] pf_want;

  integer r;
  integer c;
  integer s;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  function automatic [LINE_W-1:0] first_of(input [PF_REGIONS*PAGE_W-1:0] base,
                                           input integer region);
    first_of = {base[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b0}}};
  endfunction

  function automatic [LINE_W-1:0] last_of(input [PF_REGIONS*PAGE_W-1:0] limit,
                                          input integer region);
    last_of = {limit[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b1}}};
  endfunction

  // A line of an enabled region of the active settings
  function automatic in_act(input integer region, input [LINE_W-1:0] line);
    in_act = pf_act_en[region] && (line >= first_of(pf_act_base, region)) &&
        (line <= last_of(pf_act_limit, region));
  endfunction

  // Keep the committed settings of the last cycle, from their reset values
  reg [GEN_W-1:0] gen_q;
  reg [PF_REGIONS-1:0] en_q;
  reg [PF_REGIONS*PAGE_W-1:0] base_q;
  reg [PF_REGIONS*PAGE_W-1:0] limit_q;
  reg [PF_DIST_W-1:0] dist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q   <= {GEN_W{1'b0}};
      en_q    <= {PF_REGIONS{1'b0}};
      base_q  <= {PF_REGIONS * PAGE_W{1'b0}};
      limit_q <= {PF_REGIONS * PAGE_W{1'b0}};
      dist_q  <= PF_DIST_RESET;
    end else begin
      gen_q   <= cf_gen;
      en_q    <= cf_pf_en;
      base_q  <= cf_pf_base;
      limit_q <= cf_pf_limit;
      dist_q  <= cf_pf_dist;
    end
  end

  always @* begin
    if (rst_n) begin
      // The committed set changes only with a new generation
      if (cf_gen == gen_q) begin
        assume (cf_pf_en == en_q);
        assume (cf_pf_base == base_q);
        assume (cf_pf_limit == limit_q);
        assume (cf_pf_dist == dist_q);
      end

      // A COMMIT enables only a region whose base is at most its limit, with DISTANCE in range
      for (r = 0; r < PF_REGIONS; r = r + 1) begin
        if (cf_pf_en[r]) begin
          assume (cf_pf_base[r*PAGE_W+:PAGE_W] <= cf_pf_limit[r*PAGE_W+:PAGE_W]);
          assume (cf_pf_dist >= PF_DIST_MIN && cf_pf_dist <= PF_DIST_MAX);
        end
      end

      // Helper invariants for the induction: settings registered and in use
      for (r = 0; r < PF_REGIONS; r = r + 1) begin
        if (pf_cf_en_d1[r]) begin
          assert (pf_cf_base_d1[r*PAGE_W+:PAGE_W] <= pf_cf_limit_d1[r*PAGE_W+:PAGE_W]);
          assert (pf_cf_dist_d1 >= PF_DIST_MIN && pf_cf_dist_d1 <= PF_DIST_MAX);
        end
        if (pf_act_en[r]) begin
          assert (pf_act_base[r*PAGE_W+:PAGE_W] <= pf_act_limit[r*PAGE_W+:PAGE_W]);
          assert (pf_act_dist >= PF_DIST_MIN && pf_act_dist <= PF_DIST_MAX);
        end
      end

      // Helper invariants: a registered read lies in its region, with the following lines
      for (c = 0; c < P_CORES; c = c + 1) begin
        if (pf_tr_valid_d1[c]) begin
          assert (in_act(pf_tr_region_d1[c*REGION_W+:REGION_W], pf_tr_line_d1[c*LINE_W+:LINE_W]));
          for (r = 0; r < PF_REGIONS; r = r + 1) begin
            if (in_act(r, pf_tr_line_d1[c*LINE_W+:LINE_W]))
              assert (pf_tr_next_d1[(c*PF_REGIONS+r)*LINE_W+:LINE_W] ==
                  ((pf_tr_line_d1[c*LINE_W+:LINE_W] == last_of(
                  pf_act_limit, r
              )) ? first_of(
                  pf_act_base, r
              ) : pf_tr_line_d1[c*LINE_W+:LINE_W] + LINE_ONE));
          end
        end
      end

      // Stream pointers stay in their region and counts within DISTANCE
      for (s = 0; s < STREAMS; s = s + 1) begin
        if (pf_st_valid[s]) begin
          assert (in_act(pf_st_region[s*REGION_W+:REGION_W], pf_st_expect[s*LINE_W+:LINE_W]));
          assert (in_act(pf_st_region[s*REGION_W+:REGION_W], pf_st_fetch[s*LINE_W+:LINE_W]));
        end
        assert (pf_st_count[s*PF_DIST_W+:PF_DIST_W] <= pf_act_dist);
        if (!pf_st_live[s]) assert (pf_st_count[s*PF_DIST_W+:PF_DIST_W] == {PF_DIST_W{1'b0}});
        if (pf_st_live[s]) assert (pf_st_valid[s]);
      end

      // One issue a cycle, only to a slice with room that does not hold the partition
      assert ((pf_pq_valid & (pf_pq_valid - 1'b1)) == {P_SLICES{1'b0}});
      assert ((pf_pq_valid & ~fe_pq_ready) == {P_SLICES{1'b0}});
      for (r = 0; r < P_SLICES; r = r + 1) begin
        if (pf_pq_valid[r]) assert (!bw_hold[r*PARTS+pf_pq_part]);
      end
      assert (pf_cnt_issue == (|(pf_pq_valid & fe_pq_ready)));
    end
  end

`ifdef COVER_PF
  // Reach a wrap, a live stream replaced, both regions and each kind of wait
  reg [STREAMS-1:0] live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= {STREAMS{1'b0}};
    else live_q <= pf_st_live;
  end

  always @* begin
    if (rst_n) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        cover (pf_cnt_issue && pf_want[s] && (pf_pq_addr == pf_st_fetch[s*LINE_W+:LINE_W]) &&
               (pf_pq_addr == last_of(
            pf_act_limit, pf_st_region[s*REGION_W+:REGION_W]
        )));
        cover (live_q[s] && !pf_st_live[s] && pf_st_valid[s]);
        cover (pf_want[s] && !pf_cnt_issue && (bw_hold == {P_SLICES * PARTS{1'b0}}));
        cover (pf_want[s] && !pf_cnt_issue && (fe_pq_ready == {P_SLICES{1'b1}}));
      end
      cover (pf_st_live[0] && pf_st_live[STREAMS-1] &&
             (pf_st_region[0+:REGION_W] != pf_st_region[(STREAMS-1)*REGION_W+:REGION_W]));
    end
  end
`endif

endmodule

bind isl_pf isl_pf_unit #(
    .P_CORES     (P_CORES),
    .P_SLICES    (P_SLICES),
    .P_SETS      (P_SETS),
    .P_WAYS      (P_WAYS),
    .P_MSHRS     (P_MSHRS),
    .P_WBS       (P_WBS),
    .P_WATS      (P_WATS),
    .P_SNPS      (P_SNPS),
    .P_WAITS     (P_WAITS),
    .P_GRANTS    (P_GRANTS),
    .P_PA        (P_PA),
    .P_PF_STREAMS(P_PF_STREAMS)
) u_pf_unit (
    .clk            (clk),
    .rst_n          (rst_n),
    .cf_gen         (cf_gen),
    .cf_pf_en       (cf_pf_en),
    .cf_pf_base     (cf_pf_base),
    .cf_pf_limit    (cf_pf_limit),
    .cf_pf_dist     (cf_pf_dist),
    .bw_hold        (bw_hold),
    .fe_pq_ready    (fe_pq_ready),
    .pf_pq_valid    (pf_pq_valid),
    .pf_pq_addr     (pf_pq_addr),
    .pf_pq_part     (pf_pq_part),
    .pf_cnt_issue   (pf_cnt_issue),
    .pf_cf_en_d1    (pf_cf_en_d1),
    .pf_cf_base_d1  (pf_cf_base_d1),
    .pf_cf_limit_d1 (pf_cf_limit_d1),
    .pf_cf_dist_d1  (pf_cf_dist_d1),
    .pf_act_en      (pf_act_en),
    .pf_act_base    (pf_act_base),
    .pf_act_limit   (pf_act_limit),
    .pf_act_dist    (pf_act_dist),
    .pf_tr_valid_d1 (pf_tr_valid_d1),
    .pf_tr_region_d1(pf_tr_region_d1),
    .pf_tr_line_d1  (pf_tr_line_d1),
    .pf_tr_next_d1  (pf_tr_next_d1),
    .pf_st_valid    (pf_st_valid),
    .pf_st_live     (pf_st_live),
    .pf_st_region   (pf_st_region),
    .pf_st_expect   (pf_st_expect),
    .pf_st_fetch    (pf_st_fetch),
    .pf_st_count    (pf_st_count),
    .pf_want        (pf_want)
);
