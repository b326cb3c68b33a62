// Allocator checkers

module isl_alloc_sva #(
    parameter P_WAYS = 16,
    parameter WAY_W  = (P_WAYS > 1) ? $clog2(P_WAYS) : 1,
    parameter RRPV_W = 2,
    parameter RANK_W = WAY_W
) (
    input logic [       P_WAYS-1:0] al_part_mask,
    input logic [       P_WAYS-1:0] al_pinned,
    input logic                     al_pin_req,
    input logic [       P_WAYS-1:0] al_valid,
    input logic [       P_WAYS-1:0] al_perr,
    input logic [       P_WAYS-1:0] al_block,
    input logic [P_WAYS*RRPV_W-1:0] al_rrpv,
    input logic [P_WAYS*RANK_W-1:0] al_rank,
    input logic                     al_victim_found,
    input logic [       P_WAYS-1:0] al_victim_onehot,
    input logic [        WAY_W-1:0] al_victim_way,
    input logic                     al_victim_pinned,
    input logic                     al_parity_only
);

  logic use_pinned;
  logic [P_WAYS-1:0] base;
  logic [P_WAYS-1:0] cand;
  logic [P_WAYS-1:0] invalid;
  logic [RRPV_W-1:0] top;
  logic ranks_distinct;
  logic [RRPV_W-1:0] victim_rrpv;
  logic [RANK_W-1:0] victim_rank;
  logic older_found;
  logic earlier_at_top;

  // Recompute the candidate set and the expected policy
  always_comb begin
    use_pinned = al_pin_req && (al_pinned != '0);
    base = use_pinned ? al_pinned : (al_part_mask & ~al_pinned);
    cand = base & ~al_perr & ~al_block;
    invalid = cand & ~al_valid;
    top = '0;
    for (int w = 0; w < P_WAYS; w++) begin
      if (cand[w] && (al_rrpv[w*RRPV_W+:RRPV_W] > top)) top = al_rrpv[w*RRPV_W+:RRPV_W];
    end
    ranks_distinct = 1'b1;
    for (int i = 0; i < P_WAYS; i++) begin
      for (int j = i + 1; j < P_WAYS; j++) begin
        if (al_rank[i*RANK_W+:RANK_W] == al_rank[j*RANK_W+:RANK_W]) ranks_distinct = 1'b0;
      end
    end
    victim_rrpv = al_rrpv[al_victim_way*RRPV_W+:RRPV_W];
    victim_rank = al_rank[al_victim_way*RANK_W+:RANK_W];
    older_found = 1'b0;
    earlier_at_top = 1'b0;
    for (int w = 0; w < P_WAYS; w++) begin
      if (cand[w] && (al_rank[w*RANK_W+:RANK_W] > victim_rank)) older_found = 1'b1;
      if (cand[w] && (w < al_victim_way) && (al_rrpv[w*RRPV_W+:RRPV_W] == top))
        earlier_at_top = 1'b1;
    end
  end

  // The allocator is combinational, so unknown inputs only mean that no op is in P3
  logic known;

  assign known = !$isunknown(
      {al_part_mask, al_pinned, al_pin_req, al_valid, al_perr, al_block, al_rrpv, al_rank}
  );

  always_comb begin
    if (known) begin
      a_found :
      assert final (al_victim_found == (cand != '0))
      else $error("isl_alloc: victim found %0b with candidates %b", al_victim_found, cand);

      a_onehot :
      assert final (!al_victim_found || (al_victim_onehot == (1 << al_victim_way)))
      else $error("isl_alloc: victim one-hot and index disagree");

      a_in_candidates :
      assert final (!al_victim_found || ((al_victim_onehot & ~cand) == '0))
      else $error("isl_alloc: victim way %0d is not a candidate", al_victim_way);

      a_pinned_policy :
      assert final (al_victim_pinned == use_pinned)
      else $error("isl_alloc: pinned policy flag wrong");

      a_core_not_pinned :
      assert final (!al_victim_found || al_pin_req || ((al_victim_onehot & al_pinned) == '0))
      else $error("isl_alloc: core or unpinned stash took pinned way %0d", al_victim_way);

      a_invalid_first :
      assert final (!al_victim_found || (invalid == '0) || ((al_victim_onehot & invalid) != '0))
      else $error("isl_alloc: valid victim chosen over an invalid candidate");

      a_srrip :
      assert final (!al_victim_found || (invalid != '0) || use_pinned || ((victim_rrpv == top) && !earlier_at_top))
      else $error("isl_alloc: SRRIP victim is not the first way at the highest RRPV");

      a_oldest :
      assert final (!al_victim_found || (invalid != '0) || !use_pinned || !ranks_distinct || !older_found)
      else $error("isl_alloc: pinned victim is not the oldest");

      a_parity_only :
      assert final (al_parity_only == ((base & ~al_perr) == '0))
      else $error("isl_alloc: parity-only flag wrong");
    end
  end

endmodule

bind isl_alloc isl_alloc_sva #(
    .P_WAYS(P_WAYS)
) u_alloc_sva (
    .al_part_mask    (al_part_mask),
    .al_pinned       (al_pinned),
    .al_pin_req      (al_pin_req),
    .al_valid        (al_valid),
    .al_perr         (al_perr),
    .al_block        (al_block),
    .al_rrpv         (al_rrpv),
    .al_rank         (al_rank),
    .al_victim_found (al_victim_found),
    .al_victim_onehot(al_victim_onehot),
    .al_victim_way   (al_victim_way),
    .al_victim_pinned(al_victim_pinned),
    .al_parity_only  (al_parity_only)
);
