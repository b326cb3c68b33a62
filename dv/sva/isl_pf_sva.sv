// Stream prefetcher checker

module isl_pf_sva (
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
    pf_st_valid,
    pf_st_live,
    pf_st_region,
    pf_st_expect,
    pf_st_fetch,
    pf_st_count,
    pf_st_part,
    pf_st_slice,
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

  input logic clk;
  input logic rst_n;
  input logic [GEN_W-1:0] cf_gen;
  input logic [PF_REGIONS-1:0] cf_pf_en;
  input logic [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  input logic [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  input logic [PF_DIST_W-1:0] cf_pf_dist;
  input logic [P_SLICES*PARTS-1:0] bw_hold;
  input logic [P_SLICES-1:0] fe_pq_ready;
  input logic [P_SLICES-1:0] pf_pq_valid;
  input logic [LINE_W-1:0] pf_pq_addr;
  input logic [PART_W-1:0] pf_pq_part;
  input logic pf_cnt_issue;
  input logic [STREAMS-1:0] pf_st_valid;
  input logic [STREAMS-1:0] pf_st_live;
  input logic [STREAMS*REGION_W-1:0] pf_st_region;
  input logic [STREAMS*LINE_W-1:0] pf_st_expect;
  input logic [STREAMS*LINE_W-1:0] pf_st_fetch;
  input logic [STREAMS*PF_DIST_W-1:0] pf_st_count;
  input logic [STREAMS*PART_W-1:0] pf_st_part;
  input logic [STREAMS*SLICE_W-1:0] pf_st_slice;
  input logic [STREAMS-1:0] pf_want;

  // Keep own copies of the settings, adopted two cycles after a COMMIT reaches cf_gen
  logic [GEN_W-1:0] cf_gen_d1;
  logic [GEN_W-1:0] cf_gen_d2;
  logic [PF_REGIONS-1:0] cf_en_d1;
  logic [PF_REGIONS*PAGE_W-1:0] cf_base_d1;
  logic [PF_REGIONS*PAGE_W-1:0] cf_limit_d1;
  logic [PF_DIST_W-1:0] cf_dist_d1;
  logic [PF_REGIONS-1:0] own_en;
  logic [PF_REGIONS*PAGE_W-1:0] own_base;
  logic [PF_REGIONS*PAGE_W-1:0] own_limit;
  logic [PF_DIST_W-1:0] own_dist;
  logic own_commit;
  logic gen_moved;
  logic gen_moved_d1;

  assign own_commit = (cf_gen_d1 != cf_gen_d2);
  assign gen_moved  = (cf_gen != cf_gen_d1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_gen_d1 <= '0;
      cf_gen_d2 <= '0;
      cf_en_d1 <= '0;
      cf_base_d1 <= '0;
      cf_limit_d1 <= '0;
      cf_dist_d1 <= PF_DIST_RESET;
      own_en <= '0;
      own_base <= '0;
      own_limit <= '0;
      own_dist <= PF_DIST_RESET;
      gen_moved_d1 <= 1'b0;
    end else begin
      cf_gen_d1 <= cf_gen;
      cf_gen_d2 <= cf_gen_d1;
      cf_en_d1 <= cf_pf_en;
      cf_base_d1 <= cf_pf_base;
      cf_limit_d1 <= cf_pf_limit;
      cf_dist_d1 <= cf_pf_dist;
      if (own_commit) begin
        own_en <= cf_en_d1;
        own_base <= cf_base_d1;
        own_limit <= cf_limit_d1;
        own_dist <= cf_dist_d1;
      end
      gen_moved_d1 <= gen_moved;
    end
  end

  // Find the home slice of the issued line
  logic [SLICE_W-1:0] home;

  isl_slice_hash #(
      .P_SLICES(P_SLICES),
      .P_PA    (P_PA)
  ) u_home (
      .hash_line (pf_pq_addr),
      .hash_slice(home)
  );

  // Issue at most one prefetch, to the home slice, with room, and of a partition not held there
  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pf_pq_valid))
  else $error("isl_pf: prefetch valid to several slices (%b)", pf_pq_valid);

  a_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pf_pq_valid & ~fe_pq_ready) == '0)
  else
    $error(
        "isl_pf: prefetch valid to a slice with no room (%b, ready %b)", pf_pq_valid, fe_pq_ready
    );

  a_valid_home :
  assert property (@(posedge clk) disable iff (!rst_n) (pf_pq_valid != '0) |-> pf_pq_valid[home])
  else
    $error(
        "isl_pf: prefetch of line %h valid to slices %b, home %0d", pf_pq_addr, pf_pq_valid, home
    );

  a_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_cnt_issue == ((pf_pq_valid & fe_pq_ready) != '0))
  else $error("isl_pf: issue count %0b against handshake %b", pf_cnt_issue, pf_pq_valid);

  // Clear the table two cycles after a COMMIT reaches cf_gen
  a_commit_clears :
  assert property (@(posedge clk) disable iff (!rst_n) gen_moved_d1 |=> pf_st_valid == '0)
  else $error("isl_pf: stream table not cleared after a COMMIT");

  for (genvar slice = 0; slice < P_SLICES; slice++) begin : g_slice
    a_valid_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_pq_valid[slice] |-> !bw_hold[slice*PARTS+pf_pq_part])
    else
      $error(
          "isl_pf: prefetch of partition %0d valid to slice %0d, which holds it", pf_pq_part, slice
      );

    c_issue :
    cover property (@(posedge clk) disable iff (!rst_n) pf_pq_valid[slice]);
  end

  // Check each stream against its region and DISTANCE
  logic [STREAMS-1:0] in_region_0;
  logic [STREAMS-1:0] in_region_1;
  logic [STREAMS-1:0] wrap_fetch;
  logic [STREAMS-1:0] wait_room;
  logic [STREAMS-1:0] wait_hold;
  logic [STREAMS-1:0] replaced;

  for (genvar i = 0; i < STREAMS; i++) begin : g_stream
    logic [REGION_W-1:0] region;
    logic [LINE_W-1:0] expect_line;
    logic [LINE_W-1:0] fetch;
    logic [PF_DIST_W-1:0] count;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [LINE_W-1:0] first;
    logic [LINE_W-1:0] last;
    logic expect_in;
    logic fetch_in;
    logic [LINE_W-1:0] ahead;
    logic live_q;
    logic commit_q;

    assign region = pf_st_region[i*REGION_W+:REGION_W];
    assign expect_line = pf_st_expect[i*LINE_W+:LINE_W];
    assign fetch = pf_st_fetch[i*LINE_W+:LINE_W];
    assign count = pf_st_count[i*PF_DIST_W+:PF_DIST_W];
    assign part = pf_st_part[i*PART_W+:PART_W];
    assign slice = pf_st_slice[i*SLICE_W+:SLICE_W];
    assign first = {own_base[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b0}}};
    assign last = {own_limit[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b1}}};
    assign expect_in = own_en[region] && (expect_line >= first) && (expect_line <= last);
    assign fetch_in = own_en[region] && (fetch >= first) && (fetch <= last);

    // Lines from the expected line to the fetch pointer, around the ring
    assign ahead = (fetch >= expect_line) ? fetch - expect_line :
        (fetch - first) + (last - expect_line) + 1'b1;

    assign in_region_0[i] = pf_st_live[i] && (region == 0);
    assign in_region_1[i] = pf_st_live[i] && (region == REGION_W'(PF_REGIONS - 1));
    assign wrap_fetch[i] = pf_want[i] && (fetch == last);
    assign wait_room[i] = pf_want[i] && !fe_pq_ready[slice];
    assign wait_hold[i] = pf_want[i] && fe_pq_ready[slice] && bw_hold[slice*PARTS+part];
    assign replaced[i] = live_q && !commit_q && !pf_st_live[i];

    // Keep last cycle's values
    // They stand in for $past, which Verilator mixes up between the copies of a generate loop.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q   <= 1'b0;
        commit_q <= 1'b0;
      end else begin
        live_q   <= pf_st_live[i];
        commit_q <= own_commit;
      end
    end

    a_expect_in_region :
    assert property (@(posedge clk) disable iff (!rst_n) pf_st_valid[i] |-> expect_in)
    else $error("isl_pf: stream %0d expects line %h outside region %0d", i, expect_line, region);

    a_fetch_in_region :
    assert property (@(posedge clk) disable iff (!rst_n) pf_st_valid[i] |-> fetch_in)
    else $error("isl_pf: stream %0d fetch pointer %h outside region %0d", i, fetch, region);

    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n) count <= own_dist)
    else $error("isl_pf: stream %0d has %0d lines ahead, DISTANCE %0d", i, count, own_dist);

    a_idle_count :
    assert property (@(posedge clk) disable iff (!rst_n) !pf_st_live[i] |-> count == '0)
    else $error("isl_pf: stream %0d not live with %0d lines ahead", i, count);

    a_live_valid :
    assert property (@(posedge clk) disable iff (!rst_n) pf_st_live[i] |-> pf_st_valid[i])
    else $error("isl_pf: stream %0d live but not valid", i);

    a_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) pf_st_valid[i] |-> ahead == LINE_W'(count))
    else
      $error(
          "isl_pf: stream %0d fetch pointer %h is %0d lines past %h, count %0d",
          i,
          fetch,
          ahead,
          expect_line,
          count
      );
  end

  // Cover wraps, replacement, both regions and each kind of wait
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) (wrap_fetch != '0) && pf_cnt_issue);

  c_replace_live :
  cover property (@(posedge clk) disable iff (!rst_n) replaced != '0);

  c_both_regions :
  cover property (@(posedge clk) disable iff (!rst_n) (in_region_0 != '0) && (in_region_1 != '0));

  c_wait_room :
  cover property (@(posedge clk) disable iff (!rst_n) wait_room != '0);

  c_wait_hold :
  cover property (@(posedge clk) disable iff (!rst_n) wait_hold != '0);

  c_at_distance :
  cover property (@(posedge clk) disable iff (!rst_n) (pf_st_live & ~pf_want) != '0);

endmodule

bind isl_pf isl_pf_sva #(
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
) u_pf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cf_gen      (cf_gen),
    .cf_pf_en    (cf_pf_en),
    .cf_pf_base  (cf_pf_base),
    .cf_pf_limit (cf_pf_limit),
    .cf_pf_dist  (cf_pf_dist),
    .bw_hold     (bw_hold),
    .fe_pq_ready (fe_pq_ready),
    .pf_pq_valid (pf_pq_valid),
    .pf_pq_addr  (pf_pq_addr),
    .pf_pq_part  (pf_pq_part),
    .pf_cnt_issue(pf_cnt_issue),
    .pf_st_valid (pf_st_valid),
    .pf_st_live  (pf_st_live),
    .pf_st_region(pf_st_region),
    .pf_st_expect(pf_st_expect),
    .pf_st_fetch (pf_st_fetch),
    .pf_st_count (pf_st_count),
    .pf_st_part  (pf_st_part),
    .pf_st_slice (pf_st_slice),
    .pf_want     (pf_want)
);
