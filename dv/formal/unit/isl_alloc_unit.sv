// Allocator unit proof

module isl_alloc_unit (
    clk,
    al_part_mask,
    al_pinned,
    al_pin_req,
    al_valid,
    al_perr,
    al_block,
    al_rrpv,
    al_rank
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

  input clk;
  input [P_WAYS-1:0] al_part_mask;
  input [P_WAYS-1:0] al_pinned;
  input al_pin_req;
  input [P_WAYS-1:0] al_valid;
  input [P_WAYS-1:0] al_perr;
  input [P_WAYS-1:0] al_block;
  input [RRPV_SET_W-1:0] al_rrpv;
  input [RANK_SET_W-1:0] al_rank;

  wire al_victim_found;
  wire [P_WAYS-1:0] al_victim_onehot;
  wire [WAY_W-1:0] al_victim_way;
  wire al_victim_pinned;
  wire al_parity_only;
  wire [P_WAYS-1:0] al_age_mask;
  wire [RRPV_W-1:0] al_gap;

  isl_alloc #(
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
  ) u_alloc (
      .al_part_mask(al_part_mask),
      .al_pinned(al_pinned),
      .al_pin_req(al_pin_req),
      .al_valid(al_valid),
      .al_perr(al_perr),
      .al_block(al_block),
      .al_rrpv(al_rrpv),
      .al_rank(al_rank),
      .al_victim_found(al_victim_found),
      .al_victim_onehot(al_victim_onehot),
      .al_victim_way(al_victim_way),
      .al_victim_pinned(al_victim_pinned),
      .al_parity_only(al_parity_only),
      .al_age_mask(al_age_mask),
      .al_gap(al_gap)
  );

  // Ways the request may take, written from the partition rules
  wire chk_pin_stash = al_pin_req && (al_pinned != {P_WAYS{1'b0}});
  wire [P_WAYS-1:0] chk_allowed = chk_pin_stash ? al_pinned : (al_part_mask & ~al_pinned);
  wire [P_WAYS-1:0] chk_victim = {{(P_WAYS - 1) {1'b0}}, 1'b1} << al_victim_way;

  always @(posedge clk) begin
    // Property 5: a victim lies within the mask the op presented
    if (al_victim_found) begin
      assert (al_victim_onehot == chk_victim);
      assert ((chk_victim & ~chk_allowed) == {P_WAYS{1'b0}});
    end

    // Property 6: a pinned way is chosen only for a pinned stash
    if (al_victim_found && al_pinned[al_victim_way]) begin
      assert (al_pin_req && al_victim_pinned);
    end

    // A free allowed way is always found
    if ((chk_allowed & ~al_perr & ~al_block) != {P_WAYS{1'b0}}) begin
      assert (al_victim_found);
    end
  end

endmodule
