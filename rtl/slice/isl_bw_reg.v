// Memory bandwidth regulator

module isl_bw_reg (
    clk,
    rst_n,
    cf_gen,
    cf_bw_en,
    cf_bw_rate,
    cf_bw_burst,
    mm_ar_charge,
    mm_ar_part,
    mm_ar_none,
    mm_ar_debit,
    mm_aw_charge,
    mm_aw_part,
    mm_aw_none,
    mm_aw_debit,
    bw_hold,
    bw_mon_part,
    bw_mon_none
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
  parameter P_PF_QUEUE = 4;
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_bw_params.vh"

  localparam CAP_PAD_W = BW_LEVEL_W - BW_BURST_W - BW_UNIT_W;
  localparam RATE_PAD_W = BW_LEVEL_W - BW_RATE_W;
  localparam signed [BW_LEVEL_W-1:0] ONE_BEAT = 1 << BW_UNIT_W;
  localparam signed [BW_LEVEL_W-1:0] TWO_BEATS = 2 << BW_UNIT_W;
  localparam signed [BW_LEVEL_W-1:0] FOUR_BEATS = 4 << BW_UNIT_W;

  input clk;
  input rst_n;

  // Committed settings
  input [GEN_W-1:0] cf_gen;
  input [PARTS-1:0] cf_bw_en;
  input [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input [PARTS*BW_BURST_W-1:0] cf_bw_burst;

  // Memory port charges
  input mm_ar_charge;
  input [PART_W-1:0] mm_ar_part;
  input mm_ar_none;
  input mm_ar_debit;
  input mm_aw_charge;
  input [PART_W-1:0] mm_aw_part;
  input mm_aw_none;
  input mm_aw_debit;

  // Hold and monitors
  output reg [PARTS-1:0] bw_hold;
  output reg [PARTS*BW_MON_W-1:0] bw_mon_part;
  output reg [BW_MON_W-1:0] bw_mon_none;

  // Register the charges
  reg bw_ar_charge_d1;
  reg [PART_W-1:0] bw_ar_part_d1;
  reg bw_ar_none_d1;
  reg bw_ar_debit_d1;
  reg bw_aw_charge_d1;
  reg [PART_W-1:0] bw_aw_part_d1;
  reg bw_aw_none_d1;
  reg bw_aw_debit_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_ar_charge_d1 <= 1'b0;
      bw_ar_part_d1   <= {PART_W{1'b0}};
      bw_ar_none_d1   <= 1'b0;
      bw_ar_debit_d1  <= 1'b0;
      bw_aw_charge_d1 <= 1'b0;
      bw_aw_part_d1   <= {PART_W{1'b0}};
      bw_aw_none_d1   <= 1'b0;
      bw_aw_debit_d1  <= 1'b0;
    end else begin
      bw_ar_charge_d1 <= mm_ar_charge;
      bw_ar_part_d1   <= mm_ar_part;
      bw_ar_none_d1   <= mm_ar_none;
      bw_ar_debit_d1  <= mm_ar_debit;
      bw_aw_charge_d1 <= mm_aw_charge;
      bw_aw_part_d1   <= mm_aw_part;
      bw_aw_none_d1   <= mm_aw_none;
      bw_aw_debit_d1  <= mm_aw_debit;
    end
  end

  // Register the committed settings
  // The generation arrives late in the cycle, so the regulator adopts one cycle after the tag
  // pipeline and the settings never reach the level arithmetic straight from the ports.
  reg [GEN_W-1:0] bw_cf_gen_d1;
  reg [PARTS-1:0] bw_cf_en_d1;
  reg [PARTS*BW_RATE_W-1:0] bw_cf_rate_d1;
  reg [PARTS*BW_BURST_W-1:0] bw_cf_burst_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_cf_gen_d1   <= {GEN_W{1'b0}};
      bw_cf_en_d1    <= {PARTS{1'b0}};
      bw_cf_rate_d1  <= {PARTS * BW_RATE_W{1'b0}};
      bw_cf_burst_d1 <= {PARTS * BW_BURST_W{1'b0}};
    end else begin
      bw_cf_gen_d1   <= cf_gen;
      bw_cf_en_d1    <= cf_bw_en;
      bw_cf_rate_d1  <= cf_bw_rate;
      bw_cf_burst_d1 <= cf_bw_burst;
    end
  end

  // Hold the active settings
  reg bw_act_loaded;
  reg [GEN_W-1:0] bw_act_gen;
  reg [PARTS-1:0] bw_act_en;
  reg [PARTS*BW_RATE_W-1:0] bw_act_rate;
  reg [PARTS*BW_BURST_W-1:0] bw_act_burst;
  wire bw_adopt;

  assign bw_adopt = !bw_act_loaded || (bw_cf_gen_d1 != bw_act_gen);

  // Adopt a new registered generation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_act_loaded <= 1'b0;
      bw_act_gen <= {GEN_W{1'b0}};
      bw_act_en <= {PARTS{1'b0}};
      bw_act_rate <= {PARTS * BW_RATE_W{1'b0}};
      bw_act_burst <= {PARTS * BW_BURST_W{1'b0}};
    end else if (bw_adopt) begin
      bw_act_loaded <= 1'b1;
      bw_act_gen <= bw_cf_gen_d1;
      bw_act_en <= bw_cf_en_d1;
      bw_act_rate <= bw_cf_rate_d1;
      bw_act_burst <= bw_cf_burst_d1;
    end
  end

  // Levels in 1/1,024 beat, signed
  reg [PARTS*BW_LEVEL_W-1:0] bw_level;

  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      localparam [PART_W-1:0] PART = p;

      wire signed [BW_LEVEL_W-1:0] level;
      wire en;
      wire [BW_RATE_W-1:0] rate;
      wire [BW_BURST_W-1:0] burst;
      wire start_full;
      wire signed [BW_LEVEL_W-1:0] rate_units;
      wire signed [BW_LEVEL_W-1:0] cap;
      wire signed [BW_LEVEL_W-1:0] limit;
      wire ar_count;
      wire aw_count;
      wire ar_debit;
      wire aw_debit;
      wire debit_one;
      wire debit_both;
      wire signed [BW_LEVEL_W-1:0] refilled;
      wire signed [BW_LEVEL_W-1:0] refilled_two;
      wire signed [BW_LEVEL_W-1:0] refilled_four;
      wire signed [BW_LEVEL_W-1:0] capped_two;
      wire signed [BW_LEVEL_W-1:0] capped_four;
      wire clip;
      wire signed [BW_LEVEL_W-1:0] level_kept;
      wire signed [BW_LEVEL_W-1:0] level_two;
      wire signed [BW_LEVEL_W-1:0] level_four;
      wire signed [BW_LEVEL_W-1:0] level_next;
      wire held_kept;
      wire held_two;
      wire held_four;
      wire held_next;

      assign level = bw_level[p*BW_LEVEL_W+:BW_LEVEL_W];

      // Pick the settings of this cycle
      assign en = bw_adopt ? bw_cf_en_d1[p] : bw_act_en[p];
      assign rate = bw_adopt ? bw_cf_rate_d1[p*BW_RATE_W+:BW_RATE_W] :
          bw_act_rate[p*BW_RATE_W+:BW_RATE_W];
      assign burst = bw_adopt ? bw_cf_burst_d1[p*BW_BURST_W+:BW_BURST_W] :
          bw_act_burst[p*BW_BURST_W+:BW_BURST_W];
      assign start_full = bw_adopt && bw_cf_en_d1[p] && !bw_act_en[p];
      assign rate_units = $signed({{RATE_PAD_W{1'b0}}, rate});
      assign cap = $signed({{CAP_PAD_W{1'b0}}, burst, {BW_UNIT_W{1'b0}}});
      assign limit = cap - rate_units;

      // Debit two beats per debiting charge
      assign ar_count = bw_ar_charge_d1 && !bw_ar_none_d1 && (bw_ar_part_d1 == PART);
      assign aw_count = bw_aw_charge_d1 && !bw_aw_none_d1 && (bw_aw_part_d1 == PART);
      assign ar_debit = ar_count && bw_ar_debit_d1;
      assign aw_debit = aw_count && bw_aw_debit_d1;
      assign debit_one = ar_debit != aw_debit;
      assign debit_both = ar_debit && aw_debit;

      // Refill, clip to BURST and debit
      // Every outcome of the clip and of the debit (none, two or four beats) is summed and
      // compared from registers alone, and the charges only select among them, because they
      // come from a late decode. Clipping after the refill also applies a smaller BURST at
      // adoption, because min(min(level, cap) + rate, cap) is min(level + rate, cap).
      assign refilled = level + rate_units;
      assign refilled_two = level + (rate_units - TWO_BEATS);
      assign refilled_four = level + (rate_units - FOUR_BEATS);
      assign capped_two = cap - TWO_BEATS;
      assign capped_four = cap - FOUR_BEATS;
      assign clip = start_full || (level > limit);
      assign level_kept = clip ? cap : refilled;
      assign level_two = clip ? capped_two : refilled_two;
      assign level_four = clip ? capped_four : refilled_four;
      assign level_next = debit_both ? level_four : (debit_one ? level_two : level_kept);

      // Compare each outcome with one beat beside the clip
      assign held_kept = clip ? (cap < ONE_BEAT) : (refilled < ONE_BEAT);
      assign held_two = clip ? (capped_two < ONE_BEAT) : (refilled_two < ONE_BEAT);
      assign held_four = clip ? (capped_four < ONE_BEAT) : (refilled_four < ONE_BEAT);
      assign held_next = en && (debit_both ? held_four : (debit_one ? held_two : held_kept));

      // Update the level and hold
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bw_level[p*BW_LEVEL_W+:BW_LEVEL_W] <= {BW_LEVEL_W{1'b0}};
          bw_hold[p] <= 1'b0;
          bw_mon_part[p*BW_MON_W+:BW_MON_W] <= {BW_MON_W{1'b0}};
        end else begin
          if (en) bw_level[p*BW_LEVEL_W+:BW_LEVEL_W] <= level_next;
          bw_hold[p] <= held_next;
          bw_mon_part[p*BW_MON_W+:BW_MON_W] <= {ar_count && aw_count, ar_count != aw_count, 1'b0};
        end
      end
    end
  endgenerate

  // Count beats charged to no partition
  wire bw_ar_to_none;
  wire bw_aw_to_none;

  assign bw_ar_to_none = bw_ar_charge_d1 && bw_ar_none_d1;
  assign bw_aw_to_none = bw_aw_charge_d1 && bw_aw_none_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_mon_none <= {BW_MON_W{1'b0}};
    end else begin
      bw_mon_none <= {bw_ar_to_none && bw_aw_to_none, bw_ar_to_none != bw_aw_to_none, 1'b0};
    end
  end

endmodule
