// Bandwidth regulator checker

module isl_bw_reg_sva (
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
    bw_level,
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

  localparam logic signed [BW_LEVEL_W-1:0] ONE_BEAT = 1 << BW_UNIT_W;
  localparam logic signed [BW_LEVEL_W-1:0] FLOOR = -(BW_DEBT_BEATS << BW_UNIT_W);

  input logic clk;
  input logic rst_n;
  input logic [GEN_W-1:0] cf_gen;
  input logic [PARTS-1:0] cf_bw_en;
  input logic [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input logic [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  input logic mm_ar_charge;
  input logic [PART_W-1:0] mm_ar_part;
  input logic mm_ar_none;
  input logic mm_ar_debit;
  input logic mm_aw_charge;
  input logic [PART_W-1:0] mm_aw_part;
  input logic mm_aw_none;
  input logic mm_aw_debit;
  input logic [PARTS*BW_LEVEL_W-1:0] bw_level;
  input logic [PARTS-1:0] bw_hold;
  input logic [PARTS*BW_MON_W-1:0] bw_mon_part;
  input logic [BW_MON_W-1:0] bw_mon_none;

  // Keep own copies of the committed and active settings and of the charges
  logic [GEN_W-1:0] cf_gen_d1;
  logic [PARTS-1:0] cf_bw_en_d1;
  logic [PARTS*BW_RATE_W-1:0] cf_bw_rate_d1;
  logic [PARTS*BW_BURST_W-1:0] cf_bw_burst_d1;
  logic own_loaded;
  logic [GEN_W-1:0] own_gen;
  logic [PARTS-1:0] own_en;
  logic [PARTS*BW_RATE_W-1:0] own_rate;
  logic [PARTS*BW_BURST_W-1:0] own_burst;
  logic own_adopt;
  logic ar_charge_d1;
  logic [PART_W-1:0] ar_part_d1;
  logic ar_none_d1;
  logic ar_debit_d1;
  logic aw_charge_d1;
  logic [PART_W-1:0] aw_part_d1;
  logic aw_none_d1;
  logic aw_debit_d1;
  logic [BW_MON_W-1:0] none_beats_d2;

  assign own_adopt = !own_loaded || (cf_gen_d1 != own_gen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_gen_d1 <= '0;
      cf_bw_en_d1 <= '0;
      cf_bw_rate_d1 <= '0;
      cf_bw_burst_d1 <= '0;
      own_loaded <= 1'b0;
      own_gen <= '0;
      own_en <= '0;
      own_rate <= '0;
      own_burst <= '0;
      ar_charge_d1 <= 1'b0;
      ar_part_d1 <= '0;
      ar_none_d1 <= 1'b0;
      ar_debit_d1 <= 1'b0;
      aw_charge_d1 <= 1'b0;
      aw_part_d1 <= '0;
      aw_none_d1 <= 1'b0;
      aw_debit_d1 <= 1'b0;
      none_beats_d2 <= '0;
    end else begin
      cf_gen_d1 <= cf_gen;
      cf_bw_en_d1 <= cf_bw_en;
      cf_bw_rate_d1 <= cf_bw_rate;
      cf_bw_burst_d1 <= cf_bw_burst;
      if (own_adopt) begin
        own_loaded <= 1'b1;
        own_gen <= cf_gen_d1;
        own_en <= cf_bw_en_d1;
        own_rate <= cf_bw_rate_d1;
        own_burst <= cf_bw_burst_d1;
      end
      ar_charge_d1 <= mm_ar_charge;
      ar_part_d1 <= mm_ar_part;
      ar_none_d1 <= mm_ar_none;
      ar_debit_d1 <= mm_ar_debit;
      aw_charge_d1 <= mm_aw_charge;
      aw_part_d1 <= mm_aw_part;
      aw_none_d1 <= mm_aw_none;
      aw_debit_d1 <= mm_aw_debit;
      none_beats_d2 <= BW_MON_W'(2 * (32'(ar_charge_d1 && ar_none_d1) +
                                      32'(aw_charge_d1 && aw_none_d1)));
    end
  end

  // Count the beats charged to no partition two cycles on
  a_mon_none :
  assert property (@(posedge clk) disable iff (!rst_n) bw_mon_none == none_beats_d2)
  else $error("isl_bw_reg: %0d beats to no partition, expected %0d", bw_mon_none, none_beats_d2);

  // Check each kind of charge at the memory port
  c_ar_debit :
  cover property (@(posedge clk) disable iff (!rst_n) mm_ar_charge && !mm_ar_none && mm_ar_debit);

  c_ar_count :
  cover property (@(posedge clk) disable iff (!rst_n) mm_ar_charge && !mm_ar_none && !mm_ar_debit);

  c_ar_none :
  cover property (@(posedge clk) disable iff (!rst_n) mm_ar_charge && mm_ar_none);

  c_aw_debit :
  cover property (@(posedge clk) disable iff (!rst_n) mm_aw_charge && !mm_aw_none && mm_aw_debit);

  c_aw_count :
  cover property (@(posedge clk) disable iff (!rst_n) mm_aw_charge && !mm_aw_none && !mm_aw_debit);

  c_aw_none :
  cover property (@(posedge clk) disable iff (!rst_n) mm_aw_charge && mm_aw_none);

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    localparam logic [PART_W-1:0] PART = PART_W'(p);

    logic signed [BW_LEVEL_W-1:0] level;
    logic en;
    logic signed [BW_LEVEL_W-1:0] rate;
    logic signed [BW_LEVEL_W-1:0] cap;
    logic signed [BW_LEVEL_W-1:0] own_cap;
    logic signed [BW_LEVEL_W-1:0] new_cap;
    logic start_full;
    logic ar_count;
    logic aw_count;
    logic ar_takes;
    logic aw_takes;
    logic none_only;
    logic signed [BW_LEVEL_W-1:0] filled;
    logic signed [BW_LEVEL_W-1:0] expected;

    assign level = bw_level[p*BW_LEVEL_W+:BW_LEVEL_W];

    // Work out the next level from the settings registered last cycle
    assign en = own_adopt ? cf_bw_en_d1[p] : own_en[p];
    assign rate = BW_LEVEL_W'(own_adopt ? cf_bw_rate_d1[p*BW_RATE_W+:BW_RATE_W] :
                                          own_rate[p*BW_RATE_W+:BW_RATE_W]);
    assign cap = BW_LEVEL_W'(own_adopt ? cf_bw_burst_d1[p*BW_BURST_W+:BW_BURST_W] :
                                         own_burst[p*BW_BURST_W+:BW_BURST_W]) << BW_UNIT_W;
    assign own_cap = BW_LEVEL_W'(own_burst[p*BW_BURST_W+:BW_BURST_W]) << BW_UNIT_W;
    assign new_cap = BW_LEVEL_W'(cf_bw_burst_d1[p*BW_BURST_W+:BW_BURST_W]) << BW_UNIT_W;
    assign start_full = own_adopt && cf_bw_en_d1[p] && !own_en[p];
    assign ar_count = ar_charge_d1 && !ar_none_d1 && (ar_part_d1 == PART);
    assign aw_count = aw_charge_d1 && !aw_none_d1 && (aw_part_d1 == PART);
    assign ar_takes = ar_count && ar_debit_d1;
    assign aw_takes = aw_count && aw_debit_d1;

    // A charge with none set names a partition too, and must leave it alone
    assign none_only = (ar_charge_d1 && ar_none_d1 && ar_debit_d1 && (ar_part_d1 == PART)) &&
        !aw_takes || (aw_charge_d1 && aw_none_d1 && aw_debit_d1 && (aw_part_d1 == PART)) &&
        !ar_takes;

    always_comb begin
      if (start_full) filled = cap;
      else if (level > cap - rate) filled = cap;
      else filled = level + rate;
      expected = filled - BW_LEVEL_W'((32'(ar_takes) + 32'(aw_takes)) * 2048);
    end

    // Keep last cycle's values
    // They stand in for $past, which Verilator mixes up between the copies of a generate loop.
    logic en_q;
    logic none_only_q;
    logic hold_q;
    logic held_next_q;
    logic held_once;
    logic signed [BW_LEVEL_W-1:0] expected_q;
    logic [BW_MON_W-1:0] beats_d2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        en_q <= 1'b0;
        none_only_q <= 1'b0;
        hold_q <= 1'b0;
        held_next_q <= 1'b0;
        held_once <= 1'b0;
        expected_q <= '0;
        beats_d2 <= '0;
      end else begin
        en_q <= en;
        none_only_q <= none_only;
        hold_q <= bw_hold[p];
        held_next_q <= en && (expected < ONE_BEAT);
        if (bw_hold[p]) held_once <= 1'b1;
        expected_q <= expected;
        beats_d2   <= BW_MON_W'(2 * (32'(ar_count) + 32'(aw_count)));
      end
    end

    // Keep an enabled level within BURST and the debt bound
    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) own_en[p] |-> level <= own_cap)
    else $error("isl_bw_reg: partition %0d level %0d above BURST", p, level);

    a_level_min :
    assert property (@(posedge clk) disable iff (!rst_n) own_en[p] |-> level >= FLOOR)
    else $error("isl_bw_reg: partition %0d level %0d below the debt bound", p, level);

    // Refill, clip and debit by the registered charges
    a_level_step :
    assert property (@(posedge clk) disable iff (!rst_n) en_q |-> level == expected_q)
    else $error("isl_bw_reg: partition %0d level %0d, expected %0d", p, level, expected_q);

    a_none_no_debit :
    assert property (@(posedge clk) disable iff (!rst_n) en_q && none_only_q |-> level == expected_q)
    else $error("isl_bw_reg: partition %0d debited by a charge to no partition", p);

    // Hold an enabled partition below one beat, one cycle after the level is worked out
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) bw_hold[p] == held_next_q)
    else $error("isl_bw_reg: partition %0d hold %0b, expected %0b", p, bw_hold[p], held_next_q);

    a_hold_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        bw_hold[p] == (own_en[p] && level < ONE_BEAT))
    else $error("isl_bw_reg: partition %0d hold %0b at level %0d", p, bw_hold[p], level);

    a_mon_part :
    assert property (@(posedge clk) disable iff (!rst_n)
        bw_mon_part[p*BW_MON_W+:BW_MON_W] == beats_d2)
    else
      $error(
          "isl_bw_reg: %0d beats to partition %0d, expected %0d",
          bw_mon_part[p*BW_MON_W+:BW_MON_W],
          p,
          beats_d2
      );

    c_release :
    cover property (@(posedge clk) disable iff (!rst_n) held_once && hold_q && !bw_hold[p] && own_en[p]);

    c_debt :
    cover property (@(posedge clk) disable iff (!rst_n) own_en[p] && level < 0);

    c_adopt_clip :
    cover property (@(posedge clk) disable iff (!rst_n)
        own_adopt && own_loaded && own_en[p] && cf_bw_en_d1[p] &&
        level > new_cap);
  end

endmodule

bind isl_bw_reg isl_bw_reg_sva #(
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
) u_bw_reg_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cf_gen      (cf_gen),
    .cf_bw_en    (cf_bw_en),
    .cf_bw_rate  (cf_bw_rate),
    .cf_bw_burst (cf_bw_burst),
    .mm_ar_charge(mm_ar_charge),
    .mm_ar_part  (mm_ar_part),
    .mm_ar_none  (mm_ar_none),
    .mm_ar_debit (mm_ar_debit),
    .mm_aw_charge(mm_aw_charge),
    .mm_aw_part  (mm_aw_part),
    .mm_aw_none  (mm_aw_none),
    .mm_aw_debit (mm_aw_debit),
    .bw_level    (bw_level),
    .bw_hold     (bw_hold),
    .bw_mon_part (bw_mon_part),
    .bw_mon_none (bw_mon_none)
);
