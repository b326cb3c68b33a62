// Replacement and partition allocator

module isl_alloc (
    al_part_mask,
    al_pinned,
    al_pin_req,
    al_valid,
    al_perr,
    al_block,
    al_rrpv,
    al_rank,
    al_victim_found,
    al_victim_onehot,
    al_victim_way,
    al_victim_pinned,
    al_parity_only,
    al_age_mask,
    al_gap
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

  localparam LEVELS = 1 << RRPV_W;
  localparam [P_WAYS-1:0] WAY_ONE = 1;

  input [P_WAYS-1:0] al_part_mask;
  input [P_WAYS-1:0] al_pinned;
  input al_pin_req;
  input [P_WAYS-1:0] al_valid;
  input [P_WAYS-1:0] al_perr;
  input [P_WAYS-1:0] al_block;
  input [RRPV_SET_W-1:0] al_rrpv;
  input [RANK_SET_W-1:0] al_rank;
  output al_victim_found;
  output [P_WAYS-1:0] al_victim_onehot;
  output [WAY_W-1:0] al_victim_way;
  output al_victim_pinned;
  output al_parity_only;
  output [P_WAYS-1:0] al_age_mask;
  output reg [RRPV_W-1:0] al_gap;

  wire al_use_pinned;
  wire [P_WAYS-1:0] al_base;
  wire [P_WAYS-1:0] al_cand;
  wire [P_WAYS-1:0] al_invalid;
  wire al_any_invalid;
  wire [P_WAYS-1:0] al_first_invalid;
  wire [P_WAYS-1:0] al_at_max;
  wire [P_WAYS-1:0] al_first_max;
  wire [P_WAYS-1:0] al_oldest;
  wire [P_WAYS-1:0] al_first_oldest;
  wire al_any_oldest;
  wire [P_WAYS-1:0] al_first_cand;
  reg [LEVELS-1:0] al_level_any;
  reg [RRPV_W-1:0] al_top;
  reg [P_WAYS-1:0] al_pick;

  integer w;

  // Choose candidate policy
  assign al_use_pinned = al_pin_req && (|al_pinned);
  assign al_base = al_use_pinned ? al_pinned : (al_part_mask & ~al_pinned);
  assign al_cand = al_base & ~al_perr & ~al_block;
  assign al_parity_only = ~|(al_base & ~al_perr);

  // Prefer invalid ways
  assign al_invalid = al_cand & ~al_valid;
  assign al_any_invalid = |al_invalid;

  assign al_first_invalid = al_invalid & (~al_invalid + WAY_ONE);
  assign al_first_cand = al_cand & (~al_cand + WAY_ONE);

  // Find highest RRPV among candidates
  always @* begin
    al_level_any = {LEVELS{1'b0}};
    for (w = 0; w < P_WAYS; w = w + 1) begin
      if (al_cand[w]) al_level_any[al_rrpv[w*RRPV_W+:RRPV_W]] = 1'b1;
    end
    al_top = {RRPV_W{1'b0}};
    for (w = 1; w < LEVELS; w = w + 1) begin
      if (al_level_any[w]) al_top = w[RRPV_W-1:0];
    end
    al_gap = RRPV_MAX - al_top;
  end

  genvar i;
  genvar j;
  generate
    for (i = 0; i < P_WAYS; i = i + 1) begin : g_way
      wire [P_WAYS-1:0] older_than;
      assign al_at_max[i] = al_cand[i] && (al_rrpv[i*RRPV_W+:RRPV_W] == al_top);

      // Compare ranks pairwise, a larger rank is older
      for (j = 0; j < P_WAYS; j = j + 1) begin : g_pair
        if (i == j) begin : g_self
          assign older_than[j] = 1'b1;
        end else begin : g_other
          assign older_than[j] = !al_cand[j] || (al_rank[i*RANK_W+:RANK_W] > al_rank[j*RANK_W+:RANK_W]);
        end
      end
      assign al_oldest[i] = al_cand[i] && (&older_than);
    end
  endgenerate

  assign al_first_max = al_at_max & (~al_at_max + WAY_ONE);

  // Repeated ranks only follow a double-bit upset, take the first candidate then
  assign al_any_oldest = |al_oldest;
  assign al_first_oldest = al_oldest & (~al_oldest + WAY_ONE);

  // Select victim
  always @* begin
    if (al_any_invalid) begin
      al_pick = al_first_invalid;
    end else if (!al_use_pinned) begin
      al_pick = al_first_max;
    end else if (al_any_oldest) begin
      al_pick = al_first_oldest;
    end else begin
      al_pick = al_first_cand;
    end
  end

  assign al_victim_pinned = al_use_pinned;

  isl_prio_enc #(
      .N(P_WAYS)
  ) u_victim_idx (
      .pe_vec(al_pick),
      .pe_any(al_victim_found),
      .pe_idx(al_victim_way),
      .pe_onehot(al_victim_onehot)
  );

  // Age all candidates only when no invalid way was free
  assign al_age_mask = (al_any_invalid || al_use_pinned) ? {P_WAYS{1'b0}} : al_cand;

endmodule
