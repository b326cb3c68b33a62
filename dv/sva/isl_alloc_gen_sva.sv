// Allocation generation checker

module isl_alloc_gen_sva (
    clk,
    rst_n,
    cf_gen,
    cf_masks,
    cf_pinned,
    tp_act_gen,
    tp_valid_p2,
    tp_kind_p2,
    tp_part_p2,
    tp_pin_p2,
    tp_valid_p3,
    tp_valid_p4,
    tp_tag_set_p4,
    tp_valid_p5,
    tp_tag_we_p5,
    tp_tag_set_p5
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

  localparam GENS = 1 << GEN_W;

  input logic clk;
  input logic rst_n;
  input logic [GEN_W-1:0] cf_gen;
  input logic [PARTS*P_WAYS-1:0] cf_masks;
  input logic [P_WAYS-1:0] cf_pinned;
  input logic [GEN_W-1:0] tp_act_gen;
  input logic tp_valid_p2;
  input logic [OPK_W-1:0] tp_kind_p2;
  input logic [PART_W-1:0] tp_part_p2;
  input logic tp_pin_p2;
  input logic tp_valid_p3;
  input logic tp_valid_p4;
  input logic [TAG_SET_W-1:0] tp_tag_set_p4;
  input logic tp_valid_p5;
  input logic tp_tag_we_p5;
  input logic [TAG_SET_W-1:0] tp_tag_set_p5;

  // Record the committed masks of every generation as the configuration block drives them
  logic [PARTS*P_WAYS-1:0] hist_masks[GENS];
  logic [P_WAYS-1:0] hist_pinned[GENS];
  logic [GENS-1:0] hist_seen;
  logic [GEN_W-1:0] last_gen;
  logic [PARTS*P_WAYS-1:0] last_masks;
  logic [P_WAYS-1:0] last_pinned;
  logic last_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_seen  <= '0;
      last_valid <= 1'b0;
    end else begin
      hist_masks[cf_gen] <= cf_masks;
      hist_pinned[cf_gen] <= cf_pinned;
      hist_seen[cf_gen] <= 1'b1;
      last_gen <= cf_gen;
      last_masks <= cf_masks;
      last_pinned <= cf_pinned;
      last_valid <= 1'b1;
    end
  end

  // A generation's masks never change while it is the committed one
  a_gen_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_valid && (cf_gen == last_gen)) |-> ((cf_masks == last_masks) && (cf_pinned == last_pinned)))
  else $error("alloc_gen: masks of generation %0d changed without a commit", cf_gen);

  // Carry the generation each op read at P2 down to P5
  logic [GEN_W-1:0] op_gen_p3;
  logic [GEN_W-1:0] op_gen_p4;
  logic [GEN_W-1:0] op_gen_p5;
  logic [PART_W-1:0] op_part_p3;
  logic [PART_W-1:0] op_part_p4;
  logic [PART_W-1:0] op_part_p5;
  logic op_pin_stash_p3;
  logic op_pin_stash_p4;
  logic op_pin_stash_p5;
  logic [OPK_W-1:0] op_kind_p3;
  logic [OPK_W-1:0] op_kind_p4;
  logic [OPK_W-1:0] op_kind_p5;
  logic [TAG_SET_W-1:0] op_old_set_p5;

  always_ff @(posedge clk) begin
    if (tp_valid_p2) begin
      op_gen_p3 <= tp_act_gen;
      op_part_p3 <= tp_part_p2;
      op_pin_stash_p3 <= (tp_kind_p2 == OPK_STASH) && tp_pin_p2;
      op_kind_p3 <= tp_kind_p2;
    end
    if (tp_valid_p3) begin
      op_gen_p4 <= op_gen_p3;
      op_part_p4 <= op_part_p3;
      op_pin_stash_p4 <= op_pin_stash_p3;
      op_kind_p4 <= op_kind_p3;
    end
    if (tp_valid_p4) begin
      op_gen_p5 <= op_gen_p4;
      op_part_p5 <= op_part_p4;
      op_pin_stash_p5 <= op_pin_stash_p4;
      op_kind_p5 <= op_kind_p4;
      op_old_set_p5 <= tp_tag_set_p4;
    end
  end

  // Find the ways that take a new line in this tag write
  logic [P_WAYS-1:0] new_line;
  logic [P_WAYS-1:0] allowed;
  logic [P_WAYS-1:0] op_pinned;
  logic [P_WAYS-1:0] op_mask;
  logic alloc_p5;

  always_comb begin
    for (int w = 0; w < P_WAYS; w++) begin
      new_line[w] = tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID] &&
          (!op_old_set_p5[w*WAY_CELL_W+WAY_VALID] ||
           (op_old_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W] != tp_tag_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W]));
    end
    op_pinned = hist_pinned[op_gen_p5];
    op_mask   = hist_masks[op_gen_p5][op_part_p5*P_WAYS+:P_WAYS];
    allowed   = (op_pin_stash_p5 && (op_pinned != '0)) ? op_pinned : (op_mask & ~op_pinned);
    alloc_p5  = tp_valid_p5 && tp_tag_we_p5 && (op_kind_p5 != OPK_INIT) && (new_line != '0);
  end

  // Every allocation goes to one way the op's own generation allows
  a_alloc_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_p5 |-> $onehot(new_line))
  else $error("alloc_gen: one op took ways %b", new_line);

  a_alloc_gen_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_p5 |-> hist_seen[op_gen_p5])
  else $error("alloc_gen: op read generation %0d, which was never committed", op_gen_p5);

  a_alloc_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_p5 |-> ((new_line & ~allowed) == '0))
  else
    $error(
        "alloc_gen: way %b outside generation %0d (partition %0d mask %b, pinned %b, pinned stash %0b)",
        new_line,
        op_gen_p5,
        op_part_p5,
        op_mask,
        op_pinned,
        op_pin_stash_p5
    );

  a_pinned_by_stash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_p5 && ((new_line & op_pinned) != '0)) |-> ((op_kind_p5 == OPK_STASH) && op_pin_stash_p5))
  else $error("alloc_gen: pinned way %b taken by op kind %0d", new_line, op_kind_p5);

  // Count the allocations checked, and those whose op read an older generation
  int checked;
  int checked_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= 0;
      checked_old <= 0;
    end else if (alloc_p5) begin
      checked <= checked + 1;
      if (op_gen_p5 != cf_gen) checked_old <= checked_old + 1;
    end
  end

  final
    $display(
        "alloc_gen %m: %0d allocations checked, %0d after a later commit", checked, checked_old
    );

endmodule

bind isl_tag_pipe isl_alloc_gen_sva #(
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
) u_alloc_gen_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cf_gen       (cf_gen),
    .cf_masks     (cf_masks),
    .cf_pinned    (cf_pinned),
    .tp_act_gen   (tp_act_gen),
    .tp_valid_p2  (tp_valid_p2),
    .tp_kind_p2   (tp_pay_p2[OFS_KIND+:OPK_W]),
    .tp_part_p2   (tp_pay_p2[OFS_PART+:PART_W]),
    .tp_pin_p2    (tp_pay_p2[OFS_PIN]),
    .tp_valid_p3  (tp_valid_p3),
    .tp_valid_p4  (tp_valid_p4),
    .tp_tag_set_p4(tp_tag_set_p4),
    .tp_valid_p5  (tp_valid_p5),
    .tp_tag_we_p5 (tp_tag_we_p5),
    .tp_tag_set_p5(tp_tag_set_p5)
);
