// Tag pipeline allocation proof

module isl_tag_alloc_unit (
    clk,
    rst_n,
    cf_gen,
    cf_masks,
    cf_pinned,
    tp_act_loaded,
    tp_act_gen,
    tp_act_masks,
    tp_act_pinned,
    tp_valid_p2,
    tp_kind_p2,
    tp_part_p2,
    tp_pin_p2,
    tp_valid_p3,
    tp_part_mask_p3,
    tp_pinned_p3,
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

  input clk;
  input rst_n;
  input [GEN_W-1:0] cf_gen;
  input [PARTS*P_WAYS-1:0] cf_masks;
  input [P_WAYS-1:0] cf_pinned;
  input tp_act_loaded;
  input [GEN_W-1:0] tp_act_gen;
  input [PARTS*P_WAYS-1:0] tp_act_masks;
  input [P_WAYS-1:0] tp_act_pinned;
  input tp_valid_p2;
  input [OPK_W-1:0] tp_kind_p2;
  input [PART_W-1:0] tp_part_p2;
  input tp_pin_p2;
  input tp_valid_p3;
  input [P_WAYS-1:0] tp_part_mask_p3;
  input [P_WAYS-1:0] tp_pinned_p3;
  input tp_valid_p4;
  input [TAG_SET_W-1:0] tp_tag_set_p4;
  input tp_valid_p5;
  input tp_tag_we_p5;
  input [TAG_SET_W-1:0] tp_tag_set_p5;

  integer w;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Pick one generation freely and keep what the configuration block committed under it
  // The generation loads once from the unconstrained input of the first cycle, because the
  // proof front end drops the anyconst attribute.
  reg sym_set = 1'b0;
  reg [GEN_W-1:0] sym_gen;
  reg [PARTS*P_WAYS-1:0] sym_masks_q;
  reg [P_WAYS-1:0] sym_pinned_q;

  always @(posedge clk) begin
    sym_set <= 1'b1;
    if (!sym_set) sym_gen <= cf_gen;
    if (cf_gen == sym_gen) begin
      sym_masks_q  <= cf_masks;
      sym_pinned_q <= cf_pinned;
    end
  end

  wire [PARTS*P_WAYS-1:0] sym_masks = (cf_gen == sym_gen) ? cf_masks : sym_masks_q;
  wire [P_WAYS-1:0] sym_pinned = (cf_gen == sym_gen) ? cf_pinned : sym_pinned_q;

  // Carry what each op read at P2 down to P5
  reg op_known_p3;
  reg op_known_p4;
  reg op_known_p5;
  reg [P_WAYS-1:0] op_mask_p3;
  reg [P_WAYS-1:0] op_mask_p4;
  reg [P_WAYS-1:0] op_mask_p5;
  reg [P_WAYS-1:0] op_pinned_p3;
  reg [P_WAYS-1:0] op_pinned_p4;
  reg [P_WAYS-1:0] op_pinned_p5;
  reg op_pin_stash_p3;
  reg op_pin_stash_p4;
  reg op_pin_stash_p5;
  reg op_init_p3;
  reg op_init_p4;
  reg op_init_p5;
  reg [TAG_SET_W-1:0] op_old_set_p5;

  always @(posedge clk) begin
    if (tp_valid_p2) begin
      op_known_p3 <= tp_act_loaded;
      op_mask_p3 <= tp_act_masks[tp_part_p2*P_WAYS+:P_WAYS];
      op_pinned_p3 <= tp_act_pinned;
      op_pin_stash_p3 <= (tp_kind_p2 == OPK_STASH) && tp_pin_p2;
      op_init_p3 <= tp_kind_p2 == OPK_INIT;
    end
    if (tp_valid_p3) begin
      op_known_p4 <= op_known_p3;
      op_mask_p4 <= op_mask_p3;
      op_pinned_p4 <= op_pinned_p3;
      op_pin_stash_p4 <= op_pin_stash_p3;
      op_init_p4 <= op_init_p3;
    end
    if (tp_valid_p4) begin
      op_known_p5 <= op_known_p4;
      op_mask_p5 <= op_mask_p4;
      op_pinned_p5 <= op_pinned_p4;
      op_pin_stash_p5 <= op_pin_stash_p4;
      op_init_p5 <= op_init_p4;
      op_old_set_p5 <= tp_tag_set_p4;
    end
  end

  // Find the ways that take a new line in this tag write
  reg [P_WAYS-1:0] new_line;

  always @* begin
    for (w = 0; w < P_WAYS; w = w + 1) begin
      new_line[w] = tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID] &&
          (!op_old_set_p5[w*WAY_CELL_W+WAY_VALID] ||
           (op_old_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W] != tp_tag_set_p5[w*WAY_CELL_W+WAY_TAG+:TAG_W]));
    end
  end

  wire [P_WAYS-1:0] allowed = (op_pin_stash_p5 && (op_pinned_p5 != {P_WAYS{1'b0}})) ?
      op_pinned_p5 : (op_mask_p5 & ~op_pinned_p5);
  wire alloc_p5 = tp_valid_p5 && tp_tag_we_p5 && !op_init_p5 && (new_line != {P_WAYS{1'b0}});

  always @* begin
    if (rst_n) begin
      // Helper: the active set trails the committed one by at most one generation
      if (tp_act_loaded) assert ((cf_gen == tp_act_gen) || (cf_gen == tp_act_gen + 1'b1));

      // Helper: the allocator at P3 sees exactly what its op read at P2
      if (tp_valid_p3) begin
        assert (tp_part_mask_p3 == op_mask_p3);
        assert (tp_pinned_p3 == op_pinned_p3);
      end

      // Property 5, first half: the active set is the one committed under its generation
      if (tp_act_loaded && (tp_act_gen == sym_gen)) begin
        assert (tp_act_masks == sym_masks);
        assert (tp_act_pinned == sym_pinned);
      end

      // Property 5, second half: one new line per write, within what the op read
      if (alloc_p5) begin
        assert (op_known_p5);
        assert ((new_line & (new_line - 1'b1)) == {P_WAYS{1'b0}});
        assert ((new_line & ~allowed) == {P_WAYS{1'b0}});
      end

      // Property 6: a pinned way takes a new line only for a pinned stash
      if (alloc_p5 && ((new_line & op_pinned_p5) != {P_WAYS{1'b0}})) assert (op_pin_stash_p5);
    end
  end

endmodule
