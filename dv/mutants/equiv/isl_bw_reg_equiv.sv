// Bandwidth regulator reset equivalence

module isl_bw_reg_equiv (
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
    mm_aw_debit
);

  parameter P_CORES = 2;
  parameter P_SLICES = 1;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [GEN_W-1:0] cf_gen;
  input wire [PARTS-1:0] cf_bw_en;
  input wire [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input wire [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  input wire mm_ar_charge;
  input wire [PART_W-1:0] mm_ar_part;
  input wire mm_ar_none;
  input wire mm_ar_debit;
  input wire mm_aw_charge;
  input wire [PART_W-1:0] mm_aw_part;
  input wire mm_aw_none;
  input wire mm_aw_debit;

  // Collect the outputs of each copy
  wire [PARTS-1:0] original_bw_hold;
  wire [PARTS*BW_MON_W-1:0] original_bw_mon_part;
  wire [BW_MON_W-1:0] original_bw_mon_none;

  wire [PARTS-1:0] mutant_bw_hold;
  wire [PARTS*BW_MON_W-1:0] mutant_bw_mon_part;
  wire [BW_MON_W-1:0] mutant_bw_mon_none;

  isl_bw_reg #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .cf_gen(cf_gen),
      .cf_bw_en(cf_bw_en),
      .cf_bw_rate(cf_bw_rate),
      .cf_bw_burst(cf_bw_burst),
      .mm_ar_charge(mm_ar_charge),
      .mm_ar_part(mm_ar_part),
      .mm_ar_none(mm_ar_none),
      .mm_ar_debit(mm_ar_debit),
      .mm_aw_charge(mm_aw_charge),
      .mm_aw_part(mm_aw_part),
      .mm_aw_none(mm_aw_none),
      .mm_aw_debit(mm_aw_debit),
      .bw_hold(original_bw_hold),
      .bw_mon_part(original_bw_mon_part),
      .bw_mon_none(original_bw_mon_none)
  );

  isl_bw_reg_mutant #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .cf_gen(cf_gen),
      .cf_bw_en(cf_bw_en),
      .cf_bw_rate(cf_bw_rate),
      .cf_bw_burst(cf_bw_burst),
      .mm_ar_charge(mm_ar_charge),
      .mm_ar_part(mm_ar_part),
      .mm_ar_none(mm_ar_none),
      .mm_ar_debit(mm_ar_debit),
      .mm_aw_charge(mm_aw_charge),
      .mm_aw_part(mm_aw_part),
      .mm_aw_none(mm_aw_none),
      .mm_aw_debit(mm_aw_debit),
      .bw_hold(mutant_bw_hold),
      .bw_mon_part(mutant_bw_mon_part),
      .bw_mon_none(mutant_bw_mon_none)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs and every register
  // The active enables differ only until the first adoption, which takes the registered
  // enables in their place, and those are still at their reset value of zero then. With
  // every register compared the step is 1-inductive.
  always @* begin
    assert (original_bw_hold == mutant_bw_hold);
    assert (original_bw_mon_part == mutant_bw_mon_part);
    assert (original_bw_mon_none == mutant_bw_mon_none);
    if (!u_original.bw_act_loaded) assert (u_original.bw_cf_en_d1 == {PARTS{1'b0}});
    if (u_original.bw_act_loaded) assert (u_original.bw_act_en == u_mutant.bw_act_en);
    assert (u_original.bw_act_loaded == u_mutant.bw_act_loaded);
    assert (u_original.bw_act_gen == u_mutant.bw_act_gen);
    assert (u_original.bw_act_rate == u_mutant.bw_act_rate);
    assert (u_original.bw_act_burst == u_mutant.bw_act_burst);
    assert (u_original.bw_level == u_mutant.bw_level);
    assert (u_original.bw_cf_gen_d1 == u_mutant.bw_cf_gen_d1);
    assert (u_original.bw_cf_en_d1 == u_mutant.bw_cf_en_d1);
    assert (u_original.bw_cf_rate_d1 == u_mutant.bw_cf_rate_d1);
    assert (u_original.bw_cf_burst_d1 == u_mutant.bw_cf_burst_d1);
    assert (u_original.bw_ar_charge_d1 == u_mutant.bw_ar_charge_d1);
    assert (u_original.bw_ar_part_d1 == u_mutant.bw_ar_part_d1);
    assert (u_original.bw_ar_none_d1 == u_mutant.bw_ar_none_d1);
    assert (u_original.bw_ar_debit_d1 == u_mutant.bw_ar_debit_d1);
    assert (u_original.bw_aw_charge_d1 == u_mutant.bw_aw_charge_d1);
    assert (u_original.bw_aw_part_d1 == u_mutant.bw_aw_part_d1);
    assert (u_original.bw_aw_none_d1 == u_mutant.bw_aw_none_d1);
    assert (u_original.bw_aw_debit_d1 == u_mutant.bw_aw_debit_d1);
  end

endmodule
