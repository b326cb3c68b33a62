// Allocator unit test

module tb_isl_alloc;

  parameter P_WAYS = 16;
  parameter ROUNDS = 20000;

  localparam WAY_W = (P_WAYS > 1) ? $clog2(P_WAYS) : 1;
  localparam RRPV_W = 2;
  localparam RANK_W = WAY_W;

  logic [P_WAYS-1:0] part_mask;
  logic [P_WAYS-1:0] pinned;
  logic pin_req;
  logic [P_WAYS-1:0] valid;
  logic [P_WAYS-1:0] perr;
  logic [P_WAYS-1:0] block;
  logic [P_WAYS*RRPV_W-1:0] rrpv;
  logic [P_WAYS*RANK_W-1:0] rank;
  logic victim_found;
  logic [P_WAYS-1:0] victim_onehot;
  logic [WAY_W-1:0] victim_way;
  logic victim_pinned;
  logic parity_only;
  logic [P_WAYS-1:0] age_mask;
  logic [RRPV_W-1:0] gap;

  int passed;
  int failed;

  isl_alloc #(
      .P_WAYS(P_WAYS)
  ) dut (
      .al_part_mask(part_mask),
      .al_pinned(pinned),
      .al_pin_req(pin_req),
      .al_valid(valid),
      .al_perr(perr),
      .al_block(block),
      .al_rrpv(rrpv),
      .al_rank(rank),
      .al_victim_found(victim_found),
      .al_victim_onehot(victim_onehot),
      .al_victim_way(victim_way),
      .al_victim_pinned(victim_pinned),
      .al_parity_only(parity_only),
      .al_age_mask(age_mask),
      .al_gap(gap)
  );

  // Reference model, written from the replacement rules
  typedef struct {
    bit found;
    int way;
    bit use_pinned;
    bit parity_only;
    bit aging;
    int gap;
    bit [P_WAYS-1:0] cand;
  } expect_t;

  function automatic expect_t reference();
    expect_t e;
    bit [P_WAYS-1:0] base;
    int best;
    e.found = 0;
    e.way = 0;
    e.aging = 0;
    e.gap = 0;
    e.use_pinned = pin_req && (pinned != 0);
    base = e.use_pinned ? pinned : (part_mask & ~pinned);
    e.parity_only = (base & ~perr) == 0;
    e.cand = base & ~perr & ~block;
    if (e.cand == 0) return e;
    e.found = 1;

    // Invalid way first, lowest index
    for (int w = 0; w < P_WAYS; w++) begin
      if (e.cand[w] && !valid[w]) begin
        e.way = w;
        return e;
      end
    end

    // Pinned ways go oldest first, the largest rank being the oldest
    if (e.use_pinned) begin
      best = -1;
      for (int w = 0; w < P_WAYS; w++) begin
        if (e.cand[w] && (best < 0 || rank[w*RANK_W+:RANK_W] > rank[best*RANK_W+:RANK_W])) best = w;
      end
      e.way = best;
      return e;
    end

    // SRRIP, first way at the highest value after ageing every candidate by the gap to 3
    best = 0;
    for (int w = 0; w < P_WAYS; w++) begin
      if (e.cand[w] && rrpv[w*RRPV_W+:RRPV_W] > best) best = rrpv[w*RRPV_W+:RRPV_W];
    end
    e.aging = 1;
    e.gap   = 3 - best;
    for (int w = 0; w < P_WAYS; w++) begin
      if (e.cand[w] && rrpv[w*RRPV_W+:RRPV_W] + e.gap == 3) begin
        e.way = w;
        return e;
      end
    end
    return e;
  endfunction

  task automatic check(input string what);
    expect_t e;
    #1;
    e = reference();
    if (victim_found !== e.found || (e.found && victim_way !== e.way[WAY_W-1:0]) ||
        victim_pinned !== e.use_pinned || parity_only !== e.parity_only ||
        (e.found && e.aging && (age_mask !== e.cand || gap !== e.gap[RRPV_W-1:0])) ||
        (e.found && !e.aging && age_mask !== '0)) begin
      failed++;
      $error(
          "%s: got found %0b way %0d pinned %0b parity_only %0b age %b gap %0d, expected %0b %0d %0b %0b %b %0d",
          what, victim_found, victim_way, victim_pinned, parity_only, age_mask, gap, e.found,
          e.way, e.use_pinned, e.parity_only, e.aging ? e.cand : '0, e.gap);
    end else begin
      passed++;
    end
  endtask

  // Give every way a distinct rank
  task automatic shuffle_ranks();
    int order[P_WAYS];
    for (int w = 0; w < P_WAYS; w++) order[w] = w;
    order.shuffle();
    for (int w = 0; w < P_WAYS; w++) rank[w*RANK_W+:RANK_W] = order[w];
  endtask

  initial begin
    passed = 0;
    failed = 0;
    $display("tb_isl_alloc: %0d ways", P_WAYS);

    // Directed: all invalid, core miss takes the first unpinned way of its mask
    part_mask = '1;
    pinned = 'b11;
    pin_req = 0;
    valid = '0;
    perr = '0;
    block = '0;
    rrpv = '1;
    shuffle_ranks();
    check("invalid first");
    if (victim_way !== 2) begin
      failed++;
      $error("invalid first: way %0d, expected 2", victim_way);
    end

    // Directed: all valid at RRPV 1 except way 3 at 2, gap is 1
    valid  = '1;
    pinned = '0;
    for (int w = 0; w < P_WAYS; w++) rrpv[w*RRPV_W+:RRPV_W] = (w == 3) ? 2 : 1;
    check("srrip gap");
    if (victim_way !== 3 || gap !== 1) begin
      failed++;
      $error("srrip gap: way %0d gap %0d, expected 3 and 1", victim_way, gap);
    end

    // Directed: pinned stash falls back to the mask without pinned ways when none is pinned
    pin_req = 1;
    pinned = '0;
    part_mask = 'b1100;
    check("pin fallback");

    // Directed: every candidate failed parity
    pin_req = 0;
    perr = 'b1100;
    check("parity only");
    if (!parity_only || victim_found) begin
      failed++;
      $error("parity only: flag %0b found %0b", parity_only, victim_found);
    end
    $display("tb_isl_alloc: directed cases done, %0d passed, %0d failed", passed, failed);

    // Random
    for (int r = 0; r < ROUNDS; r++) begin
      part_mask = $urandom;
      if ($urandom_range(0, 3) == 0) part_mask = '1;
      pinned = $urandom_range(0, 1) ? ($urandom & $urandom) : '0;
      pin_req = $urandom_range(0, 1);
      valid = $urandom_range(0, 1) ? '1 : ($urandom | $urandom);
      perr = ($urandom_range(0, 7) == 0) ? ($urandom & $urandom) : '0;
      block = $urandom_range(0, 1) ? ($urandom & $urandom) : '0;
      rrpv = {$urandom, $urandom};
      shuffle_ranks();
      check($sformatf("random %0d", r));
      if (r % 5000 == 4999) $display("tb_isl_alloc: %0d random cases, %0d failed", r + 1, failed);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_alloc FAILED");
    $finish;
  end

endmodule
