// Bandwidth regulator unit test

module tb_isl_bw_reg;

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

  // Debt bound: four beats per core request, a victim write per writeback entry, and a fill and
  // a victim write for each prefetch in the slice's queue or prefetch MSHRs
  localparam int BEAT = 1 << BW_UNIT_W;
  localparam int CORE_DEBT = 4 * REQ_CREDITS * P_CORES + 2 * P_WBS;
  localparam int PF_DEBT = 4 * (P_PF_QUEUE + P_PF_MSHRS);
  localparam int DEBT = CORE_DEBT + PF_DEBT;
  localparam int FLOOR = -DEBT * BEAT;
  localparam int LEVEL_W = $clog2((DEBT + 4) * BEAT) + 2;
  localparam int RANDOM_CYCLES = 200000;
  localparam int REPORT_CYCLES = 25000;

  // Design ports
  logic clk;
  logic rst_n;
  logic [GEN_W-1:0] cf_gen;
  logic [PARTS-1:0] cf_bw_en;
  logic [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  logic [PARTS*BW_BURST_W-1:0] cf_bw_burst;
  logic mm_ar_charge;
  logic [PART_W-1:0] mm_ar_part;
  logic mm_ar_none;
  logic mm_ar_debit;
  logic mm_aw_charge;
  logic [PART_W-1:0] mm_aw_part;
  logic mm_aw_none;
  logic mm_aw_debit;
  wire [PARTS-1:0] bw_hold;
  wire [PARTS*BW_MON_W-1:0] bw_mon_part;
  wire [BW_MON_W-1:0] bw_mon_none;

  isl_bw_reg #(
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
  ) dut (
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
      .bw_hold     (bw_hold),
      .bw_mon_part (bw_mon_part),
      .bw_mon_none (bw_mon_none)
  );

  // One charge at the memory port
  typedef struct {
    logic valid;
    int   part;
    logic none;
    logic debit;
  } charge_t;

  // Reference model: settings of the last cycle and in use, levels in 1/1,024 beat, and the
  // registered charges
  logic [GEN_W-1:0] m_cf_gen;
  logic m_cf_en[PARTS];
  int m_cf_rate[PARTS];
  int m_cf_burst[PARTS];
  logic m_loaded;
  logic [GEN_W-1:0] m_gen;
  logic m_en[PARTS];
  int m_rate[PARTS];
  int m_burst[PARTS];
  int m_level[PARTS];
  logic m_hold[PARTS];
  int m_mon[PARTS];
  int m_mon_none;
  charge_t m_ar;
  charge_t m_aw;

  int cycle;
  int errors;
  int checks;
  int level_checks;
  int holds_set;
  int holds_ended;
  int debt_cycles;
  int clips;
  int commits;
  int lowest;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int rate_of(input int p);
    return int'(cf_bw_rate[p*BW_RATE_W+:BW_RATE_W]);
  endfunction

  function automatic int burst_of(input int p);
    return int'(cf_bw_burst[p*BW_BURST_W+:BW_BURST_W]);
  endfunction

  function automatic int dut_level(input int p);
    return int'($signed(dut.bw_level[p*LEVEL_W+:LEVEL_W]));
  endfunction

  // Debiting beats of a registered charge to partition p
  function automatic int debit_beats(input charge_t c, input int p);
    return (c.valid && !c.none && c.debit && c.part == p) ? 2 : 0;
  endfunction

  function automatic int count_beats(input charge_t c, input int p);
    return (c.valid && !c.none && c.part == p) ? 2 : 0;
  endfunction

  task automatic clear_model();
    m_cf_gen = '0;
    m_loaded = 1'b0;
    m_gen = '0;
    m_mon_none = 0;
    m_ar = '{1'b0, 0, 1'b0, 1'b0};
    m_aw = '{1'b0, 0, 1'b0, 1'b0};
    for (int p = 0; p < PARTS; p++) begin
      m_cf_en[p] = 1'b0;
      m_cf_rate[p] = 0;
      m_cf_burst[p] = 0;
      m_en[p] = 1'b0;
      m_rate[p] = 0;
      m_burst[p] = 0;
      m_level[p] = 0;
      m_hold[p] = 1'b0;
      m_mon[p] = 0;
    end
  endtask

  // Advance the model by one clock edge
  // Adoption works from the settings and generation of the cycle before the one that ends.
  task automatic model_edge();
    logic adopt;
    logic was_en;
    int   base;
    adopt = !m_loaded || (m_cf_gen != m_gen);
    for (int p = 0; p < PARTS; p++) begin
      was_en = m_en[p];
      base   = m_level[p];
      if (adopt) begin
        m_en[p] = m_cf_en[p];
        m_rate[p] = m_cf_rate[p];
        m_burst[p] = m_cf_burst[p];
        if (m_en[p] && !was_en) base = m_burst[p] * BEAT;
        else if (m_en[p]) base = min2(m_level[p], m_burst[p] * BEAT);
        if (m_en[p] && was_en && m_level[p] > m_burst[p] * BEAT) clips++;
      end
      if (m_en[p]) begin
        m_level[p] = min2(base + m_rate[p], m_burst[p] * BEAT) -
            BEAT * (debit_beats(m_ar, p) + debit_beats(m_aw, p));
        if (m_level[p] < lowest) lowest = m_level[p];
      end
      m_hold[p] = m_en[p] && (m_level[p] < BEAT);
      m_mon[p]  = count_beats(m_ar, p) + count_beats(m_aw, p);
    end
    if (adopt) begin
      m_loaded = 1'b1;
      m_gen = m_cf_gen;
    end
    m_cf_gen = cf_gen;
    for (int p = 0; p < PARTS; p++) begin
      m_cf_en[p] = cf_bw_en[p];
      m_cf_rate[p] = rate_of(p);
      m_cf_burst[p] = burst_of(p);
    end
    m_mon_none = ((m_ar.valid && m_ar.none) ? 2 : 0) + ((m_aw.valid && m_aw.none) ? 2 : 0);
    m_ar = '{mm_ar_charge, int'(mm_ar_part), mm_ar_none, mm_ar_debit};
    m_aw = '{mm_aw_charge, int'(mm_aw_part), mm_aw_none, mm_aw_debit};
  endtask

  // Compare the outputs and the enabled levels with the model
  task automatic check_outputs();
    for (int p = 0; p < PARTS; p++) begin
      checks++;
      if (bw_hold[p] !== m_hold[p])
        fail($sformatf(
             "partition %0d hold %b, expected %b (level %0d)", p, bw_hold[p], m_hold[p], m_level[p]
             ));
      checks++;
      if (int'(bw_mon_part[p*BW_MON_W+:BW_MON_W]) != m_mon[p])
        fail($sformatf(
             "partition %0d monitor %0d beats, expected %0d",
             p,
             bw_mon_part[p*BW_MON_W+:BW_MON_W],
             m_mon[p]
             ));
      if (m_en[p]) begin
        checks++;
        level_checks++;
        if (dut_level(p) != m_level[p])
          fail($sformatf("partition %0d level %0d, expected %0d", p, dut_level(p), m_level[p]));
        if (m_level[p] < 0) debt_cycles++;
      end
    end
    checks++;
    if (int'(bw_mon_none) != m_mon_none)
      fail($sformatf("monitor of no partition %0d beats, expected %0d", bw_mon_none, m_mon_none));
  endtask

  // Clear the charges after each edge
  task automatic idle_port();
    mm_ar_charge = 1'b0;
    mm_ar_part   = '0;
    mm_ar_none   = 1'b0;
    mm_ar_debit  = 1'b0;
    mm_aw_charge = 1'b0;
    mm_aw_part   = '0;
    mm_aw_none   = 1'b0;
    mm_aw_debit  = 1'b0;
  endtask

  task automatic tick();
    logic [PARTS-1:0] prior_hold;
    prior_hold = bw_hold;
    @(posedge clk);
    if (rst_n) model_edge();
    #1 cycle++;
    check_outputs();
    for (int p = 0; p < PARTS; p++) begin
      if (bw_hold[p] && !prior_hold[p]) holds_set++;
      if (!bw_hold[p] && prior_hold[p] && m_en[p]) holds_ended++;
    end
    idle_port();
    if (cycle % REPORT_CYCLES == 0)
      $display(
          "tb_isl_bw_reg: cycle %0d, %0d checks, %0d holds set, %0d ended",
          cycle,
          checks,
          holds_set,
          holds_ended
      );
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_port();
    clear_model();
    repeat (2) @(posedge clk);
    #1;
    checks++;
    if (bw_hold != '0 || bw_mon_part != '0 || bw_mon_none != '0) fail("outputs not idle in reset");
    rst_n = 1'b1;
  endtask

  // Drive the charges of the coming cycle
  task automatic charge_ar(input int part, input logic none, input logic debit);
    mm_ar_charge = 1'b1;
    mm_ar_part   = PART_W'(part);
    mm_ar_none   = none;
    mm_ar_debit  = debit;
  endtask

  task automatic charge_aw(input int part, input logic none, input logic debit);
    mm_aw_charge = 1'b1;
    mm_aw_part   = PART_W'(part);
    mm_aw_none   = none;
    mm_aw_debit  = debit;
  endtask

  // Stage one partition's limit and commit it with the others unchanged
  task automatic set_limit(input int p, input logic en, input int rate, input int burst);
    cf_bw_en[p] = en;
    cf_bw_rate[p*BW_RATE_W+:BW_RATE_W] = BW_RATE_W'(rate);
    cf_bw_burst[p*BW_BURST_W+:BW_BURST_W] = BW_BURST_W'(burst);
  endtask

  task automatic commit();
    cf_gen = cf_gen + 1'b1;
    commits++;
  endtask

  // Expect a hold level on one partition at the end of a step
  task automatic expect_hold(input int p, input logic held, input string what);
    checks++;
    if (bw_hold[p] !== held) fail($sformatf("%s: partition %0d hold %b", what, p, bw_hold[p]));
  endtask

  task automatic wait_hold(input int p, input logic held, input int limit, output int waited);
    waited = 0;
    while (bw_hold[p] !== held && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  // No limit: charges only count
  task automatic unlimited_case();
    $display("tb_isl_bw_reg: charges with no limit enabled");
    for (int p = 0; p < PARTS; p++) begin
      charge_ar(p, 1'b0, 1'b1);
      charge_aw(PARTS - 1 - p, 1'b0, 1'b1);
      tick();
    end
    charge_ar(3, 1'b1, 1'b1);
    charge_aw(3, 1'b1, 1'b0);
    tick();
    charge_ar(2, 1'b0, 1'b0);
    charge_aw(2, 1'b0, 1'b0);
    ticks(3);
    checks++;
    if (bw_hold != '0) fail("hold with no limit enabled");
  endtask

  // RATE 1 and BURST 4: a limit starts full, two reads empty it, and 1,024 cycles refill a beat
  task automatic rate_one_case();
    int waited;
    $display("tb_isl_bw_reg: RATE 1, BURST 4");
    set_limit(1, 1'b1, 1, 4);
    commit();
    tick();
    checks++;
    if (dut.bw_act_en[1]) fail("limit adopted at the first edge after the COMMIT");
    tick();
    checks++;
    if (dut_level(1) != 4 * BEAT) fail($sformatf("enabled limit starts at %0d", dut_level(1)));
    charge_ar(1, 1'b0, 1'b1);
    tick();
    charge_ar(1, 1'b0, 1'b1);
    tick();
    expect_hold(1, 1'b0, "one cycle after the second read");
    tick();
    expect_hold(1, 1'b1, "two cycles after the second read");
    wait_hold(1, 1'b0, 2000, waited);
    $display("tb_isl_bw_reg: RATE 1 hold released %0d cycles after it was set", waited);
    checks++;
    if (waited != BEAT - 1) fail($sformatf("RATE 1 hold released after %0d cycles", waited));
  endtask

  // RATE 2,048 and BURST 255, with both charges in every cycle
  task automatic rate_max_case();
    int waited;
    $display("tb_isl_bw_reg: RATE 2048, BURST 255, AR and AW in one cycle");
    set_limit(2, 1'b1, 2048, 255);
    commit();
    ticks(2);
    waited = 0;
    while (!bw_hold[2] && waited < 400) begin
      charge_ar(2, 1'b0, 1'b1);
      charge_aw(2, 1'b0, 1'b1);
      tick();
      waited++;
    end
    checks++;
    if (!bw_hold[2]) fail("partition 2 never held at four beats a cycle");
    $display("tb_isl_bw_reg: RATE 2048 held after %0d cycles of four beats", waited);
    charge_ar(2, 1'b0, 1'b1);
    charge_aw(2, 1'b0, 1'b1);
    tick();
    wait_hold(2, 1'b0, 100, waited);
    expect_hold(2, 1'b0, "RATE 2048 release");
  endtask

  // A full level of BURST 5 keeps exactly one beat after four, so it is not held
  task automatic one_beat_case();
    $display("tb_isl_bw_reg: BURST 5 debited down to one beat");
    set_limit(7, 1'b1, 1, 5);
    commit();
    ticks(2);
    charge_ar(7, 1'b0, 1'b1);
    charge_aw(7, 1'b0, 1'b1);
    ticks(2);
    checks++;
    if (dut_level(7) != BEAT) fail($sformatf("level %0d after four beats", dut_level(7)));
    expect_hold(7, 1'b0, "one beat left");
    charge_ar(7, 1'b0, 1'b1);
    ticks(2);
    expect_hold(7, 1'b1, "below one beat");
  endtask

  // A COMMIT with a smaller BURST clips a full level
  task automatic clip_case();
    $display("tb_isl_bw_reg: COMMIT clips a level");
    set_limit(3, 1'b1, 1, 255);
    commit();
    ticks(3);
    set_limit(3, 1'b1, 1, 4);
    commit();
    tick();
    checks++;
    if (dut_level(3) != 255 * BEAT)
      fail($sformatf("level %0d clipped a cycle early", dut_level(3)));
    tick();
    checks++;
    if (dut_level(3) != 4 * BEAT) fail($sformatf("clipped level %0d", dut_level(3)));
    charge_ar(3, 1'b0, 1'b1);
    charge_aw(3, 1'b0, 1'b1);
    ticks(2);
    expect_hold(3, 1'b1, "after four beats from a clipped level");
  endtask

  // Disable a held limit, then enable it again
  task automatic disable_case();
    $display("tb_isl_bw_reg: limit disabled while held");
    expect_hold(3, 1'b1, "before the disable");
    set_limit(3, 1'b0, 0, 0);
    commit();
    tick();
    expect_hold(3, 1'b1, "in the cycle after the disable");
    tick();
    expect_hold(3, 1'b0, "two cycles after the disable");
    charge_ar(3, 1'b0, 1'b1);
    ticks(3);
    expect_hold(3, 1'b0, "debit while disabled");
    set_limit(3, 1'b1, 16, 8);
    commit();
    ticks(2);
    expect_hold(3, 1'b0, "enabled again");
    checks++;
    if (dut_level(3) != 8 * BEAT) fail($sformatf("enabled again at %0d", dut_level(3)));
  endtask

  // Go into debt while held and wait for the refill to repay it
  task automatic debt_case();
    int waited;
    int debt;
    $display("tb_isl_bw_reg: debt repaid");
    set_limit(4, 1'b1, 64, 4);
    commit();
    ticks(2);
    for (int i = 0; i < 12; i++) begin
      charge_ar(4, 1'b0, 1'b1);
      charge_aw(4, 1'b0, 1'b1);
      tick();
    end
    ticks(2);
    checks++;
    if (dut_level(4) >= -32 * BEAT) fail($sformatf("level %0d after 48 beats", dut_level(4)));
    debt = -m_level[4];
    wait_hold(4, 1'b0, 2000, waited);
    $display("tb_isl_bw_reg: debt of %0d/1024 beats repaid in %0d cycles", debt, waited);
    checks++;
    if (waited != (debt + BEAT + 63) / 64) fail($sformatf("debt repaid in %0d cycles", waited));
    expect_hold(4, 1'b0, "debt repaid");
  endtask

  // Spend the whole debt bound after a hold starts: every core request, then a fill and a victim
  // write for each prefetch the slice can still charge
  task automatic prefetch_debt_case();
    int waited;
    int debt;
    int bottom;
    $display("tb_isl_bw_reg: debt bound with the prefetch share");
    set_limit(0, 1'b1, 64, 4);
    commit();
    ticks(2);
    charge_ar(0, 1'b0, 1'b1);
    charge_aw(0, 1'b0, 1'b1);
    tick();
    for (int i = 0; i < CORE_DEBT / 4 - 1; i++) begin
      charge_ar(0, 1'b0, 1'b1);
      charge_aw(0, 1'b0, 1'b1);
      tick();
    end
    for (int i = 0; i < P_PF_QUEUE + P_PF_MSHRS; i++) begin
      charge_ar(0, 1'b0, 1'b1);
      charge_aw(0, 1'b0, 1'b1);
      tick();
    end
    ticks(2);
    bottom = dut_level(0);
    $display("tb_isl_bw_reg: level %0d/1024 beats after %0d debited beats", bottom, DEBT);
    checks++;
    if (bottom >= -CORE_DEBT * BEAT || bottom < FLOOR)
      fail($sformatf("level %0d outside %0d to %0d", bottom, FLOOR, -CORE_DEBT * BEAT));
    expect_hold(0, 1'b1, "whole debt spent");
    debt = -m_level[0];
    wait_hold(0, 1'b0, 64 * (DEBT + 8), waited);
    $display("tb_isl_bw_reg: debt of %0d/1024 beats repaid in %0d cycles", debt, waited);
    checks++;
    if (waited != (debt + BEAT + 63) / 64) fail($sformatf("debt repaid in %0d cycles", waited));
  endtask

  // Charges to no partition and count-only charges leave the level alone
  task automatic none_case();
    int start_level;
    $display("tb_isl_bw_reg: charges to no partition and count-only charges");
    set_limit(5, 1'b1, 1, 4);
    commit();
    ticks(3);
    start_level = dut_level(5);
    for (int i = 0; i < 8; i++) begin
      charge_ar(5, 1'b1, 1'b1);
      charge_aw(5, i[0], 1'b0);
      tick();
    end
    ticks(2);
    checks++;
    if (dut_level(5) != start_level)
      fail($sformatf("level moved to %0d from %0d", dut_level(5), start_level));
    expect_hold(5, 1'b0, "after charges that do not debit");
  endtask

  // Settings change without a new generation, and a generation that jumps
  task automatic generation_case();
    $display("tb_isl_bw_reg: settings without a COMMIT, and a jump of GEN");
    set_limit(6, 1'b1, 8, 4);
    for (int i = 0; i < 3; i++) begin
      charge_ar(6, 1'b0, 1'b1);
      tick();
    end
    ticks(2);
    expect_hold(6, 1'b0, "limit staged without a COMMIT");
    cf_gen = cf_gen + 8'd5;
    ticks(2);
    checks++;
    if (dut_level(6) != 4 * BEAT) fail($sformatf("level %0d after a jump of GEN", dut_level(6)));
    charge_ar(6, 1'b0, 1'b1);
    charge_aw(6, 1'b0, 1'b1);
    ticks(2);
    expect_hold(6, 1'b1, "four beats after a jump of GEN");
  endtask

  // Limits committed before reset ends are adopted in the second cycle
  task automatic reset_case();
    $display("tb_isl_bw_reg: reset with limits committed");
    do_reset();
    tick();
    checks++;
    if (dut.bw_act_en != '0) fail("limits adopted in the first cycle after reset");
    tick();
    for (int p = 0; p < PARTS; p++) begin
      if (cf_bw_en[p]) begin
        checks++;
        if (dut_level(p) != burst_of(p) * BEAT)
          fail($sformatf("partition %0d starts at %0d after reset", p, dut_level(p)));
      end
    end
  endtask

  // Random settings for one partition, garbage when disabled
  task automatic random_limit(input int p);
    int pick;
    pick = $urandom_range(99);
    if (pick < 15) begin
      set_limit(p, 1'b0, $urandom_range((1 << BW_RATE_W) - 1), $urandom_range(255));
    end else begin
      set_limit(p, 1'b1, (pick < 40) ? $urandom_range(BW_RATE_MAX
                ) : (pick < 50) ? BW_RATE_MAX : (pick < 60) ? 1 : $urandom_range(1, 96),
                (pick % 3 == 0) ? $urandom_range(BW_BURST_MIN, 255
                ) : (pick % 3 == 1) ? BW_BURST_MIN : $urandom_range(BW_BURST_MIN, 16));
      if (cf_bw_rate[p*BW_RATE_W+:BW_RATE_W] == 0) cf_bw_rate[p*BW_RATE_W+:BW_RATE_W] = 1;
    end
  endtask

  // The level a debit would leave, with the registered charges taken as well
  function automatic logic may_debit(input int p, input int beats);
    int projected;
    if (!m_en[p]) return 1'b1;
    projected = m_level[p] - BEAT * (debit_beats(m_ar, p) + debit_beats(m_aw, p) + beats);
    return projected >= FLOOR + 4 * BEAT;
  endfunction

  function automatic int random_part();
    return ($urandom_range(99) < 60) ? $urandom_range(3) : $urandom_range(PARTS - 1);
  endfunction

  // Random charges and commits, within the debt bound of the specification
  task automatic random_case();
    int   density;
    int   part;
    logic none;
    logic debit;
    $display("tb_isl_bw_reg: random charges and commits over %0d cycles", RANDOM_CYCLES);
    for (int p = 0; p < PARTS; p++) random_limit(p);
    commit();
    density = 50;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if (i % 5000 == 0) density = $urandom_range(10, 95);
      if ($urandom_range(999) < 2) begin
        random_limit($urandom_range(PARTS - 1));
        if ($urandom_range(3) == 0) random_limit($urandom_range(PARTS - 1));
        if ($urandom_range(9) == 0) cf_gen = cf_gen + GEN_W'($urandom_range(2, 200));
        else commit();
      end
      if ($urandom_range(99) < density) begin
        part  = random_part();
        none  = $urandom_range(9) == 0;
        debit = $urandom_range(9) < 7;
        if (!none && debit && !may_debit(part, 2)) debit = 1'b0;
        charge_ar(part, none, debit);
      end
      if ($urandom_range(99) < density / 2) begin
        part  = random_part();
        none  = $urandom_range(7) == 0;
        debit = $urandom_range(9) < 5;
        if (!none && debit && !may_debit(
                part, mm_ar_charge && !mm_ar_none && mm_ar_debit && int'(mm_ar_part) == part ? 4 : 2
            ))
          debit = 1'b0;
        charge_aw(part, none, debit);
      end
      tick();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    level_checks = 0;
    cycle = 0;
    holds_set = 0;
    holds_ended = 0;
    debt_cycles = 0;
    clips = 0;
    commits = 0;
    lowest = 0;
    cf_gen = '0;
    cf_bw_en = '0;
    cf_bw_rate = '0;
    cf_bw_burst = '0;
    do_reset();
    $display(
        "tb_isl_bw_reg: %0d partitions, debt bound %0d beats (%0d of prefetches), level %0d bits",
        PARTS, DEBT, PF_DEBT, LEVEL_W);

    unlimited_case();
    rate_one_case();
    rate_max_case();
    one_beat_case();
    clip_case();
    disable_case();
    debt_case();
    prefetch_debt_case();
    none_case();
    generation_case();
    reset_case();
    random_case();

    // The run must have reached every case the checks are for
    checks++;
    if (holds_set == 0 || holds_ended == 0 || debt_cycles == 0 || clips == 0)
      fail($sformatf(
           "%0d holds set, %0d ended, %0d cycles in debt, %0d clips",
           holds_set,
           holds_ended,
           debt_cycles,
           clips
           ));
    $display("tb_isl_bw_reg: %0d commits, %0d holds set, %0d ended, %0d clips", commits, holds_set,
             holds_ended, clips);
    $display("tb_isl_bw_reg: %0d level checks, %0d cycles in debt, lowest level %0d beats",
             level_checks, debt_cycles, lowest / BEAT);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_bw_reg: FAIL");
    $display("tb_isl_bw_reg: PASS");
    $finish;
  end

endmodule
