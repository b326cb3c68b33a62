// Bandwidth regulator unit proof

module isl_bw_reg_unit (
    clk,
    rst_n,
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
    bw_ar_charge_d1,
    bw_ar_part_d1,
    bw_ar_none_d1,
    bw_ar_debit_d1,
    bw_aw_charge_d1,
    bw_aw_part_d1,
    bw_aw_none_d1,
    bw_aw_debit_d1,
    bw_cf_en_d1,
    bw_cf_burst_d1,
    bw_act_en,
    bw_act_burst,
    bw_level,
    bw_hold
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

  localparam OWED_W = $clog2(BW_DEBT_BEATS + 1) + 1;
  localparam integer DEBT = BW_DEBT_BEATS;
  localparam signed [BW_LEVEL_W-1:0] ONE_BEAT = 1 << BW_UNIT_W;
  localparam signed [BW_LEVEL_W-1:0] FLOOR = -(BW_DEBT_BEATS << BW_UNIT_W);

  input clk;
  input rst_n;
  input [PARTS-1:0] cf_bw_en;
  input [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  input mm_ar_charge;
  input [PART_W-1:0] mm_ar_part;
  input mm_ar_none;
  input mm_ar_debit;
  input mm_aw_charge;
  input [PART_W-1:0] mm_aw_part;
  input mm_aw_none;
  input mm_aw_debit;
  input bw_ar_charge_d1;
  input [PART_W-1:0] bw_ar_part_d1;
  input bw_ar_none_d1;
  input bw_ar_debit_d1;
  input bw_aw_charge_d1;
  input [PART_W-1:0] bw_aw_part_d1;
  input bw_aw_none_d1;
  input bw_aw_debit_d1;
  input [PARTS-1:0] bw_cf_en_d1;
  input [PARTS*BW_BURST_W-1:0] bw_cf_burst_d1;
  input [PARTS-1:0] bw_act_en;
  input [PARTS*BW_BURST_W-1:0] bw_act_burst;
  input [PARTS*BW_LEVEL_W-1:0] bw_level;
  input [PARTS-1:0] bw_hold;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      wire signed [BW_LEVEL_W-1:0] level;
      wire signed [BW_LEVEL_W-1:0] cap;
      wire [BW_RATE_W-1:0] new_rate;
      wire [BW_BURST_W-1:0] new_burst;
      wire [OWED_W-1:0] queued;
      wire [OWED_W-1:0] arriving;
      wire [OWED_W-1:0] since;
      reg [OWED_W-1:0] owed;

      assign level = bw_level[p*BW_LEVEL_W+:BW_LEVEL_W];
      assign cap = $signed(
          {{(BW_LEVEL_W - BW_BURST_W) {1'b0}}, bw_act_burst[p*BW_BURST_W+:BW_BURST_W]}
      ) <<< BW_UNIT_W;
      assign new_rate = cf_bw_rate[p*BW_RATE_W+:BW_RATE_W];
      assign new_burst = cf_bw_burst[p*BW_BURST_W+:BW_BURST_W];

      // Debiting beats in the charge register and at the port
      assign queued = ((bw_ar_charge_d1 && !bw_ar_none_d1 && bw_ar_debit_d1 && bw_ar_part_d1 == p) ?
          2 : 0) + ((bw_aw_charge_d1 && !bw_aw_none_d1 && bw_aw_debit_d1 && bw_aw_part_d1 == p) ?
          2 : 0);
      assign arriving = ((mm_ar_charge && !mm_ar_none && mm_ar_debit && mm_ar_part == p) ? 2 : 0) +
          ((mm_aw_charge && !mm_aw_none && mm_aw_debit && mm_aw_part == p) ? 2 : 0);

      // Count the debiting beats applied since the level was last at one beat or more
      assign since = (!bw_act_en[p] || level >= ONE_BEAT) ? {OWED_W{1'b0}} : owed;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) owed <= {OWED_W{1'b0}};
        else owed <= since + queued;
      end

      always @* begin
        if (rst_n) begin
          // An enabled limit passes the COMMIT checks
          if (cf_bw_en[p]) begin
            assume (new_rate >= BW_RATE_MIN && new_rate <= BW_RATE_MAX);
            assume (new_burst >= BW_BURST_MIN);
          end

          // Debiting beats since the level was last at one beat or more stay within D
          // The count takes in the registered charges and those at the port this cycle. The
          // debt bound of the specification rests on this rule, which the rest of the block keeps.
          assume (since + queued + arriving <= DEBT);

          // Helper invariants for the induction
          assert (owed + queued <= DEBT);
          if (bw_cf_en_d1[p]) assert (bw_cf_burst_d1[p*BW_BURST_W+:BW_BURST_W] >= BW_BURST_MIN);
          if (bw_act_en[p]) begin
            assert (bw_act_burst[p*BW_BURST_W+:BW_BURST_W] >= BW_BURST_MIN);
            assert (level >= ONE_BEAT - $signed(
                {{(BW_LEVEL_W - OWED_W) {1'b0}}, owed} <<< BW_UNIT_W
            ));
          end

          // An enabled level stays within BURST and the debt bound
          if (bw_act_en[p]) begin
            assert (level <= cap);
            assert (level >= FLOOR);
          end

          // A partition is held exactly while enabled and below one beat
          assert (bw_hold[p] == (bw_act_en[p] && level < ONE_BEAT));
        end
      end
    end
  endgenerate

endmodule

bind isl_bw_reg isl_bw_reg_unit #(
    .P_CORES   (P_CORES),
    .P_SLICES  (P_SLICES),
    .P_SETS    (P_SETS),
    .P_WAYS    (P_WAYS),
    .P_MSHRS   (P_MSHRS),
    .P_WBS     (P_WBS),
    .P_WATS    (P_WATS),
    .P_SNPS    (P_SNPS),
    .P_WAITS   (P_WAITS),
    .P_GRANTS  (P_GRANTS),
    .P_PA      (P_PA),
    .P_PF_QUEUE(P_PF_QUEUE),
    .P_PF_MSHRS(P_PF_MSHRS)
) u_bw_reg_unit (
    .clk            (clk),
    .rst_n          (rst_n),
    .cf_bw_en       (cf_bw_en),
    .cf_bw_rate     (cf_bw_rate),
    .cf_bw_burst    (cf_bw_burst),
    .mm_ar_charge   (mm_ar_charge),
    .mm_ar_part     (mm_ar_part),
    .mm_ar_none     (mm_ar_none),
    .mm_ar_debit    (mm_ar_debit),
    .mm_aw_charge   (mm_aw_charge),
    .mm_aw_part     (mm_aw_part),
    .mm_aw_none     (mm_aw_none),
    .mm_aw_debit    (mm_aw_debit),
    .bw_ar_charge_d1(bw_ar_charge_d1),
    .bw_ar_part_d1  (bw_ar_part_d1),
    .bw_ar_none_d1  (bw_ar_none_d1),
    .bw_ar_debit_d1 (bw_ar_debit_d1),
    .bw_aw_charge_d1(bw_aw_charge_d1),
    .bw_aw_part_d1  (bw_aw_part_d1),
    .bw_aw_none_d1  (bw_aw_none_d1),
    .bw_aw_debit_d1 (bw_aw_debit_d1),
    .bw_cf_en_d1    (bw_cf_en_d1),
    .bw_cf_burst_d1 (bw_cf_burst_d1),
    .bw_act_en      (bw_act_en),
    .bw_act_burst   (bw_act_burst),
    .bw_level       (bw_level),
    .bw_hold        (bw_hold)
);
