// Bandwidth limit tests

  localparam int BW_BEAT = 1 << BW_UNIT_W;

  // Debt bound of the specification, for the 16 writeback entries of every top-level build
  localparam int BW_WBS = 16;
  localparam int BW_DEBT = 4 * REQ_CREDITS * P_CORES + 2 * BW_WBS;

  // Beats each test expects in each monitor, BW_BEATS_NONE last
  longint unsigned bw_want[PARTS+1];
  int unsigned bw_next_line[MAX_SLICES];

  function automatic bit [31:0] bw_value(bit en, int rate, int burst);
    bit [31:0] v;
    v = 0;
    v[BW_RATE_LSB+:BW_RATE_W] = BW_RATE_W'(rate);
    v[BW_BURST_LSB+:BW_BURST_W] = BW_BURST_W'(burst);
    v[BW_EN_BIT] = en;
    return v;
  endfunction

  function automatic int bw_bit(int slice, int part);
    return slice * PARTS + part;
  endfunction

  // A line of the slice in a set no other bandwidth test line has used, so a miss on it finds
  // an invalid way and has no victim
  function automatic addr_t bw_line(int slice);
    int unsigned n;
    int unsigned sets;
    sets = P_SETS - 32;
    n = bw_next_line[slice]++;
    return line_in_set(16 + n % sets, slice, n / sets);
  endfunction

  task automatic bw_reg_read(bit [11:0] a, output bit [31:0] d);
    bit err;
    apb_read(a, d, err);
    check(!err, $sformatf("APB read of %h refused", a));
  endtask

  task automatic bw_reg_write(bit [11:0] a, bit [31:0] d);
    bit err;
    apb_write(a, d, err);
    check(!err, $sformatf("APB write of %h to %h refused", d, a));
  endtask

  // Commit the shadow set and wait until every slice uses it
  task automatic bw_commit(string what);
    bit [31:0] v;
    bit err;
    longint unsigned t0;
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, $sformatf("commit %s refused", what));
    t0 = cycle;
    do bw_reg_read(REG_COMMIT, v); while (v[8] && cycle - t0 < 2000);
    check(!v[8], $sformatf("commit %s still pending after %0d cycles", what, cycle - t0));
  endtask

  // Write one limit, commit it and check its committed copy
  task automatic bw_limit(int p, bit en, int rate, int burst);
    bit [31:0] v;
    $display("[%0d] partition %0d limit %s, RATE %0d, BURST %0d", cycle, p,
             en ? "enabled" : "disabled", rate, burst);
    bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), bw_value(en, rate, burst));
    bw_commit($sformatf("of the limit of partition %0d", p));
    bw_reg_read(REG_BW0 + 12'(4 * p), v);
    check(v == bw_value(en, rate, burst), $sformatf("BW%0d reads %h after its commit", p, v));
  endtask

  task automatic bw_held_read(output bit [31:0] v);
    bw_reg_read(REG_BW_HELD, v);
  endtask

  task automatic bw_expect_held(int slice, int part, bit want, string what);
    bit [31:0] v;
    bw_held_read(v);
    check(v[bw_bit(slice, part)] == want, $sformatf(
          "%s: BW_HELD reads %h, partition %0d %s by slice %0d", what, v, part,
          want ? "not held" : "held", slice));
  endtask

  // Start a test with a fixed memory latency, an empty address log and cleared monitors
  task automatic bw_begin(int unsigned latency = 30);
    wait_quiet();
    mem_lat_min = latency;
    mem_lat_max = latency;
    mem_ready_pct = 100;
    mem_addr_log.delete();
    mem_addr_log_on = 1;
    foreach (bw_want[p]) bw_want[p] = 0;
    bw_monitors_clear();
    $display("[%0d] bandwidth monitors cleared", cycle);
  endtask

  // Completion of one request of a core, found by its line, or rsp -2 after the limit
  task automatic bw_wait_line(int c, addr_t line, output l2_done_t d, input int limit = 20000);
    longint unsigned t0;
    t0 = cycle;
    forever begin
      for (int i = 0; i < l2_done_q[c].size(); i++)
      if (l2_done_q[c][i].line == line && l2_done_q[c][i].op < CMD_STORE) begin
        d = l2_done_q[c][i];
        l2_done_q[c].delete(i);
        return;
      end
      if (cycle - t0 > limit) begin
        fail($sformatf("core %0d: request for line %h not answered in %0d cycles", c, line, limit));
        d = '{default: 0};
        d.rsp = -2;
        return;
      end
      tick();
    end
  endtask

  function automatic bit bw_done(int c, addr_t line);
    for (int i = 0; i < l2_done_q[c].size(); i++) if (l2_done_q[c][i].line == line) return 1;
    return 0;
  endfunction

  // Cycle of the first address handshake of a line at or after a cycle, or 0
  function automatic longint unsigned bw_addr_at(addr_t line, bit write, longint unsigned from = 0);
    foreach (mem_addr_log[i])
    if (mem_addr_log[i].line == line && mem_addr_log[i].write == write && mem_addr_log[i].at >= from)
      return mem_addr_log[i].at;
    return 0;
  endfunction

  function automatic int unsigned bw_writes_since(longint unsigned from);
    int unsigned n;
    n = 0;
    foreach (mem_addr_log[i]) if (mem_addr_log[i].write && mem_addr_log[i].at >= from) n++;
    return n;
  endfunction

  // Read a line that misses and is not held, wait for its data and count its two read beats
  task automatic bw_miss(int c, addr_t line, int part, int op = REQ_READ_SHARED);
    l2_done_t d;
    l2_req(c, op, line, int'(line % 2), part);
    bw_wait_line(c, line, d, 400);
    expect_rsp(d, RSP_DATA, GNT_E, $sformatf("miss of line %h in partition %0d", line, part));
    check(bw_addr_at(line, 0, d.issued) != 0, $sformatf("miss of line %h read no memory", line));
    bw_want[part] += 2;
  endtask

  // Wait until no address has been handshaken at the memory ports for a while
  task automatic bw_memory_idle(int unsigned quiet = 200);
    longint unsigned beats;
    int unsigned still;
    still = 0;
    while (still < quiet) begin
      beats = mem_port_beats;
      tick();
      still = (mem_port_beats == beats) ? still + 1 : 0;
    end
  endtask

  // Check every monitor against the beats the test expects from the charge table
  task automatic bw_expect_beats(string what);
    longint unsigned beats[PARTS+1];
    bw_memory_idle();
    mem_addr_hold = 1;
    tick(5);
    bw_monitors_read(beats);
    mem_addr_hold = 0;
    for (int p = 0; p <= PARTS; p++)
      check(beats[p] == bw_want[p], $sformatf(
            "%s: %s reads %0d beats, expected %0d", what,
            p < PARTS ? $sformatf("BW_BEATS%0d", p) : "BW_BEATS_NONE", beats[p], bw_want[p]));
    $display("[%0d] %s: monitors %p", cycle, what, beats);
  endtask

  // Level of one limit in one slice, cycle by cycle from a cycle at which it is full: each
  // cycle it gains RATE up to BURST beats and loses one beat for each beat charged that debits
  // it. The charges are the cycles of the address handshakes (two beats each).
  function automatic void bw_model(longint unsigned from, longint unsigned to, int rate,
                                   int burst, longint unsigned charges[$], output bit held[$],
                                   output longint lowest);
    longint level;
    level  = longint'(burst) * BW_BEAT;
    lowest = level;
    held.delete();
    for (longint unsigned t = from; t <= to; t++) begin
      level += rate;
      if (level > longint'(burst) * BW_BEAT) level = longint'(burst) * BW_BEAT;
      foreach (charges[i]) if (charges[i] == t) level -= 2 * BW_BEAT;
      if (level < lowest) lowest = level;
      held.push_back(level < BW_BEAT);
    end
  endfunction

  // Compare BW_HELD samples of one partition in one slice with the model. A hold takes
  // effect at most two cycles after its handshake and ends at most two cycles after the level
  // reaches one beat, a charge can reach a full level a cycle or two after its handshake, and
  // a read shows the register of its setup cycle, so a sample may differ from the model within
  // eight cycles after a change of the model or three before it.
  function automatic int bw_compare(longint unsigned from, bit model[$],
                                    longint unsigned at[$], bit seen[$], string what);
    int wrong;
    wrong = 0;
    foreach (at[i]) begin
      longint k;
      bit near;
      k = longint'(at[i]) - longint'(from);
      if (k < 0 || k >= model.size() || seen[i] == model[k]) continue;
      near = 0;
      for (longint j = k - 8; j <= k + 3; j++)
      if (j > 0 && j < model.size() && model[j] != model[j-1]) near = 1;
      if (!near) begin
        wrong++;
        if (wrong <= 5)
          fail($sformatf("%s: BW_HELD shows %0d at cycle %0d, the level model gives %0d", what,
                         seen[i], at[i], model[k]));
      end
    end
    return wrong;
  endfunction

  // Sample BW_HELD for one partition in one slice while waiting for lines of a core to be
  // answered, and for a few cycles after
  task automatic bw_sample(int slice, int part, int unsigned after, ref longint unsigned at[$],
                           ref bit seen[$], input int cores[$], input addr_t lines[$],
                           input int limit = 100000);
    bit [31:0] v;
    longint unsigned t0;
    longint unsigned quiet_from;
    bit open;
    t0 = cycle;
    quiet_from = cycle;
    do begin
      at.push_back(cycle);
      bw_held_read(v);
      seen.push_back(v[bw_bit(slice, part)]);
      open = 0;
      foreach (lines[i]) if (!bw_done(cores[i], lines[i])) open = 1;
      if (open || v[bw_bit(slice, part)]) quiet_from = cycle;
    end while (cycle - quiet_from < after && cycle - t0 < limit);
    check(cycle - t0 < limit, $sformatf("reads of partition %0d still open after %0d cycles", part,
                                        limit));
  endtask

  // Send reads of fresh lines of a slice one at a time until one is held. Returns the count
  // answered before it and the held line, which the caller releases.
  task automatic bw_until_held(int c, int part, int slice, int most, output int served,
                               output addr_t held_line);
    l2_done_t d;
    served = 0;
    held_line = 0;
    for (int i = 0; i < most; i++) begin
      addr_t x;
      longint unsigned t0;
      x = bw_line(slice);
      l2_req(c, REQ_READ_SHARED, x, i % 2, part);
      t0 = cycle;
      while (!bw_done(c, x) && cycle - t0 < 400) tick();
      if (!bw_done(c, x)) begin
        held_line = x;
        bw_want[part] += 2;
        bw_expect_held(slice, part, 1, $sformatf("miss %0d not answered in 400 cycles", i + 1));
        check(bw_addr_at(x, 0, t0) == 0, $sformatf("held read of line %h reached memory", x));
        $display("[%0d] %0d misses of partition %0d served, miss %0d held", cycle, served, part,
                 i + 1);
        return;
      end
      bw_wait_line(c, x, d, 10);
      expect_rsp(d, RSP_DATA, GNT_E, $sformatf("miss %0d of partition %0d", i + 1, part));
      bw_want[part] += 2;
      served++;
    end
    $display("[%0d] %0d misses of partition %0d served, none held", cycle, served, part);
  endtask

  // Limits enabled, changed and disabled by COMMIT while reads are held
  task automatic test_bw_commit_held();
    localparam int P = 2;
    addr_t held[$];
    l2_done_t d;
    bit [31:0] v;
    longint unsigned t0;
    bw_begin();

    $display("[%0d] spend the budget of slice 0 and hold two reads", cycle);
    bw_limit(P, 1, 1, 4);
    bw_miss(0, bw_line(0), P);
    bw_miss(0, bw_line(0), P);
    bw_expect_held(0, P, 1, "two misses at BURST 4");
    held.push_back(bw_line(0));
    held.push_back(bw_line(0));
    l2_req(1, REQ_READ_SHARED, held[0], 0, P);
    l2_req(2, REQ_READ_UNIQUE, held[1], 1, P);
    tick(200);
    bw_held_read(v);
    check(v == 32'(1) << bw_bit(0, P), $sformatf("BW_HELD reads %h, only slice 0 holds partition %0d",
                                                  v, P));
    check(!bw_done(1, held[0]) && !bw_done(2, held[1]), "reads of a held partition answered");

    $display("[%0d] raise BURST while held: the level is kept, the reads stay held", cycle);
    bw_limit(P, 1, 1, 8);
    tick(200);
    bw_expect_held(0, P, 1, "BURST raised while held");
    check(!bw_done(1, held[0]) && !bw_done(2, held[1]),
          "a commit that kept the limit enabled released the held reads");

    $display("[%0d] raise RATE to 2048 while held: the reads go", cycle);
    t0 = cycle;
    bw_limit(P, 1, 2048, 8);
    bw_wait_line(1, held[0], d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadShared held until RATE was raised");
    bw_wait_line(2, held[1], d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique held until RATE was raised");
    $display("[%0d] held reads answered %0d cycles after the commit began", cycle, cycle - t0);
    bw_want[P] += 4;

    $display("[%0d] back to RATE 1 and BURST 4, spend it, hold one read and disable the limit",
             cycle);
    bw_limit(P, 1, 1, 4);
    bw_miss(3, bw_line(0), P);
    bw_miss(3, bw_line(0), P);
    held.push_back(bw_line(0));
    l2_req(4, REQ_READ_SHARED, held[2], 0, P);
    tick(200);
    check(!bw_done(4, held[2]), "read held by the clipped level answered");
    bw_expect_held(0, P, 1, "level clipped to BURST 4 and spent");
    bw_limit(P, 0, 1, 4);
    bw_wait_line(4, held[2], d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held until the limit was disabled");
    bw_want[P] += 2;
    bw_held_read(v);
    check(v == 0, $sformatf("BW_HELD reads %h with no limit enabled", v));

    $display("[%0d] enable again: the limit starts full although its level was spent", cycle);
    bw_limit(P, 1, 1, 4);
    bw_miss(5, bw_line(0), P);
    bw_expect_held(0, P, 0, "one miss after the limit was enabled again");
    bw_limit(P, 0, 0, 0);
    bw_expect_beats("limit changed while reads were held");
    flush_all();
  endtask

  // Misses that go before the first hold of a limit that starts full, and a COMMIT that
  // clips the level to a smaller BURST
  task automatic test_bw_burst_clip();
    localparam int P = 1;
    int served;
    addr_t held;
    l2_done_t d;
    bw_begin(20);

    // A level below one beat holds, so from BURST beats (RATE 1 adds well under a beat here)
    // ceil(BURST / 2) misses of two beats go
    $display("[%0d] BURST 9 starting full", cycle);
    bw_limit(P, 1, 1, 9);
    bw_until_held(0, P, 0, 12, served, held);
    check(served == 5, $sformatf("%0d misses before the first hold at BURST 9, expected 5", served));
    bw_limit(P, 0, 1, 9);
    bw_wait_line(0, held, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held at BURST 9");

    $display("[%0d] BURST 4 starting full", cycle);
    bw_limit(P, 1, 1, 4);
    bw_until_held(1, P, 0, 12, served, held);
    check(served == 2, $sformatf("%0d misses before the first hold at BURST 4, expected 2", served));
    bw_limit(P, 0, 1, 4);
    bw_wait_line(1, held, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held at BURST 4");

    $display("[%0d] BURST 20 starting full, clipped to 6 by a commit", cycle);
    bw_limit(P, 1, 1, 20);
    bw_limit(P, 1, 1, 6);
    bw_until_held(2, P, 0, 12, served, held);
    check(served == 3, $sformatf("%0d misses after clipping to BURST 6, expected 3", served));
    bw_limit(P, 0, 1, 6);
    bw_wait_line(2, held, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held after the clip");

    $display("[%0d] clipped to 6, one miss, then BURST raised to 20: the level stays at 4", cycle);
    bw_limit(P, 1, 1, 20);
    bw_limit(P, 1, 1, 6);
    bw_miss(3, bw_line(0), P);
    bw_limit(P, 1, 1, 20);
    bw_until_held(3, P, 0, 12, served, held);
    check(served == 2, $sformatf("%0d misses after BURST was raised from a level of 4, expected 2",
                                 served));
    bw_limit(P, 0, 1, 20);
    bw_wait_line(3, held, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held after BURST was raised");

    // Slice 1 kept its own full level throughout
    $display("[%0d] slice 1 has its own level", cycle);
    bw_limit(P, 1, 1, 6);
    bw_until_held(4, P, 1, 12, served, held);
    check(served == 3, $sformatf("%0d misses at BURST 6 in slice 1, expected 3", served));
    bw_expect_held(0, P, 0, "slice 1 spent, slice 0 at BURST 6");
    bw_limit(P, 0, 1, 6);
    bw_wait_line(4, held, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read held by slice 1");
    bw_expect_beats("misses counted to the first hold");
    flush_all();
  endtask

  // A burst of reads admitted before the hold takes effect leaves the level in debt, which the
  // refill repays before the hold ends
  task automatic test_bw_debt();
    localparam int P = 3;
    localparam int RATE = 64;
    localparam int BURST = 4;
    int cores[$];
    addr_t lines[$];
    longint unsigned at[$];
    bit seen[$];
    longint unsigned charges[$];
    bit model[$];
    longint lowest;
    longint unsigned from;
    longint unsigned longest;
    longint unsigned run;
    l2_done_t d;
    bw_begin();
    bw_limit(P, 1, RATE, BURST);
    from = cycle;

    $display("[%0d] sixteen misses of partition %0d to slice 0 at once", cycle, P);
    for (int k = 0; k < 2; k++)
      for (int c = 0; c < C; c++) begin
        addr_t x;
        x = bw_line(0);
        cores.push_back(c);
        lines.push_back(x);
        l2_req(c, REQ_READ_SHARED, x, k, P);
      end
    bw_sample(0, P, 300, at, seen, cores, lines);
    foreach (lines[i]) begin
      bw_wait_line(cores[i], lines[i], d, 10);
      expect_rsp(d, RSP_DATA, -1, $sformatf("read %0d of the burst", i));
      charges.push_back(bw_addr_at(lines[i], 0, from));
      check(charges[$] != 0, $sformatf("read of line %h reached no memory", lines[i]));
    end
    bw_want[P] += 2 * lines.size();

    // Compare with the level model
    bw_model(from, cycle, RATE, BURST, charges, model, lowest);
    $display("[%0d] the level model goes down to %0d/1024 beats", cycle, lowest);
    check(lowest < 0, "the burst left no debt, so its repayment was not seen");
    check(bw_compare(from, model, at, seen, "debt after a burst") == 0,
          "BW_HELD differs from the level model");

    // Check the longest hold against the bound of the specification
    longest = 0;
    run = 0;
    foreach (model[i]) begin
      run = model[i] ? run + 1 : 0;
      if (run > longest) longest = run;
    end
    $display("[%0d] longest hold %0d cycles, bound %0d", cycle, longest,
             (BW_DEBT * BW_BEAT + RATE - 1) / RATE + 2);
    check(longest > BW_BEAT / RATE, "no hold longer than the refill of one beat");
    check(longest <= (BW_DEBT * BW_BEAT + RATE - 1) / RATE + 2, "hold longer than the bound");
    bw_limit(P, 0, 0, 0);
    bw_expect_beats("burst and its debt");
    flush_all();
  endtask

  // Try a commit that must be refused and check that it changed nothing
  task automatic bw_refuse(int p, bit [31:0] value, string what);
    bit [31:0] gen0;
    bit [31:0] gen1;
    bit [31:0] old_value;
    bit [31:0] v;
    bit [31:0] mask;
    bit err;
    bw_reg_read(REG_COMMIT, gen0);
    bw_reg_read(REG_BW0 + 12'(4 * p), old_value);
    bw_reg_write(REG_SHADOW_MASK0 + 12'd28, 32'h00F0);
    bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), value);
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, $sformatf("commit with %s (SHADOW_BW%0d %h) not refused", what, p, value));
    tick(20);
    bw_reg_read(REG_COMMIT, gen1);
    check(gen1[7:0] == gen0[7:0], $sformatf("refused commit with %s moved GEN", what));
    bw_reg_read(REG_BW0 + 12'(4 * p), v);
    check(v == old_value, $sformatf("refused commit with %s changed BW%0d to %h", what, p, v));
    bw_reg_read(REG_MASK0 + 12'd28, mask);
    check(mask == 32'hFFFF, $sformatf("refused commit with %s changed MASK7 to %h", what, mask));
    bw_reg_read(REG_SHADOW_BW0 + 12'(4 * p), v);
    check(v == value, $sformatf("SHADOW_BW%0d reads %h after a refused commit", p, v));
    bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), old_value);
    bw_reg_write(REG_SHADOW_MASK0 + 12'd28, 32'hFFFF);
  endtask

  // Register access of the limits, and each case of the COMMIT refusal
  task automatic test_bw_commit_refused();
    bit [31:0] v;
    bit err;
    bw_begin();

    $display("[%0d] reset values and access of the limit registers", cycle);
    for (int p = 0; p < PARTS; p++) begin
      bw_reg_read(REG_SHADOW_BW0 + 12'(4 * p), v);
      check(v == 0, $sformatf("SHADOW_BW%0d reads %h after reset", p, v));
      bw_reg_read(REG_BW0 + 12'(4 * p), v);
      check(v == 0, $sformatf("BW%0d reads %h after reset", p, v));
    end
    bw_held_read(v);
    check(v == 0, $sformatf("BW_HELD reads %h after reset", v));
    bw_reg_write(REG_SHADOW_BW0 + 12'd4, 32'hFFFF_FFFF);
    bw_reg_read(REG_SHADOW_BW0 + 12'd4, v);
    check(v == 32'h80FF_0FFF, $sformatf("SHADOW_BW1 reads %h after writing all ones", v));
    apb_access(1'b1, REG_SHADOW_BW0 + 12'd4, 32'h0012_0345, v, err, 4'b0100);
    check(!err, "byte write of SHADOW_BW1 refused");
    bw_reg_read(REG_SHADOW_BW0 + 12'd4, v);
    check(v == 32'h8012_0FFF, $sformatf("SHADOW_BW1 reads %h after a write of byte 2", v));
    bw_reg_write(REG_SHADOW_BW0 + 12'd4, 32'h0);
    for (int i = 0; i < 2; i++) begin
      bit [11:0] a;
      a = i == 0 ? REG_BW0 + 12'd8 : REG_BW_HELD;
      apb_write(a, 32'h8004_0001, err);
      check(err, $sformatf("write to read-only register %h not refused", a));
      bw_reg_read(a, v);
      check(v == 0, $sformatf("register %h reads %h after a refused write", a, v));
    end

    $display("[%0d] monitors clear on a write of any value", cycle);
    bw_miss(0, bw_line(0), 6);
    bw_memory_idle();
    mem_addr_hold = 1;
    tick(5);
    bw_reg_read(REG_BW_BEATS0 + 12'd24, v);
    check(v == 2, $sformatf("BW_BEATS6 reads %0d after one miss", v));
    bw_reg_write(REG_BW_BEATS0 + 12'd24, 32'hDEAD_BEEF);
    bw_reg_read(REG_BW_BEATS0 + 12'd24, v);
    check(v == 0, $sformatf("BW_BEATS6 reads %h after a write", v));
    mem_port_beats -= 2;
    mem_addr_hold = 0;
    bw_want[6] = 0;

    $display("[%0d] refused: RATE 0, RATE above 2048, BURST below 4, each with EN set", cycle);
    bw_refuse(0, bw_value(1, 0, 4), "RATE 0");
    bw_refuse(1, bw_value(1, 2049, 4), "RATE 2049");
    bw_refuse(2, bw_value(1, 4095, 255), "RATE 4095");
    bw_refuse(3, bw_value(1, 1, 3), "BURST 3");
    bw_refuse(4, bw_value(1, 2048, 0), "BURST 0");
    bw_refuse(7, bw_value(1, 0, 0), "RATE 0 and BURST 0");

    // One good and one bad limit in one commit: neither is taken
    bw_reg_write(REG_SHADOW_BW0 + 12'd20, bw_value(1, 100, 10));
    bw_refuse(6, bw_value(1, 3000, 10), "one of two limits out of range");
    bw_reg_read(REG_BW0 + 12'd20, v);
    check(v == 0, $sformatf("BW5 reads %h after a refused commit that carried it", v));
    bw_reg_write(REG_SHADOW_BW0 + 12'd20, 32'h0);

    $display("[%0d] accepted: the same fields with EN clear, and the limits of the range", cycle);
    bw_limit(0, 0, 0, 4);
    bw_limit(1, 0, 2049, 4);
    bw_limit(2, 0, 4095, 255);
    bw_limit(3, 0, 1, 3);
    bw_limit(4, 0, 2048, 0);
    bw_limit(5, 1, 1, 4);
    bw_limit(6, 1, 2048, 255);
    bw_limit(7, 1, 2048, 4);

    // A disabled limit never holds, whatever its fields
    for (int i = 0; i < 4; i++) bw_miss(1, bw_line(0), 0);
    for (int i = 0; i < 4; i++) bw_miss(2, bw_line(0), 3);
    bw_expect_held(0, 0, 0, "RATE 0 with EN clear");
    bw_expect_held(0, 3, 0, "BURST 3 with EN clear");
    bw_held_read(v);
    check(v == 0, $sformatf("BW_HELD reads %h with only RATE 2048 and unspent limits", v));
    bw_expect_beats("after the refused commits");
    for (int p = 0; p < PARTS; p++) bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), 32'h0);
    bw_commit("clearing every limit");
  endtask

  // Hits of a held partition are held with its misses, and the other partitions are not
  task automatic test_bw_hits_held();
    localparam int P = 5;
    localparam int Q = 6;
    addr_t hits[$];
    l2_done_t d;
    longint unsigned t0;
    bw_begin();

    // Put four lines of slice 0 and one of slice 1 in the cache with no holder
    for (int i = 0; i < 5; i++) begin
      hits.push_back(bw_line(i < 4 ? 0 : 1));
      bw_miss(7, hits[i], 7);
      l2_op(7, REQ_EVICT, hits[i], d);
    end

    bw_limit(P, 1, 1, 4);
    bw_miss(0, bw_line(0), P);
    bw_miss(0, bw_line(0), P);
    bw_expect_held(0, P, 1, "two misses at BURST 4");
    t0 = cycle;

    $display("[%0d] hits of partition %0d in slice 0 are held", cycle, P);
    l2_req(1, REQ_READ_SHARED, hits[0], 0, P);
    l2_req(2, REQ_READ_UNIQUE, hits[1], 1, P);

    $display("[%0d] a hit of partition %0d in slice 0 and one of partition %0d in slice 1 go", cycle,
             Q, P);
    l2_req(3, REQ_READ_SHARED, hits[2], 0, Q);
    bw_wait_line(3, hits[2], d, 200);
    expect_rsp(d, RSP_DATA, GNT_E, "hit of an unlimited partition beside a held one");
    l2_req(1, REQ_READ_SHARED, hits[4], 1, P);
    bw_wait_line(1, hits[4], d, 200);
    expect_rsp(d, RSP_DATA, GNT_E, "hit in slice 1 of a partition held by slice 0");

    tick(300);
    check(!bw_done(1, hits[0]) && !bw_done(2, hits[1]), "hits of a held partition answered");
    bw_expect_held(0, P, 1, "hits waiting");
    bw_limit(P, 0, 1, 4);
    bw_wait_line(1, hits[0], d, 500);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadShared hit held with the misses");
    bw_wait_line(2, hits[1], d, 500);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique hit held with the misses");
    foreach (hits[i])
      check(bw_addr_at(hits[i], 0, t0) == 0, $sformatf("hit of line %h read memory", hits[i]));
    bw_expect_beats("hits held and served");
    flush_all();
  endtask

  // A held read of a core sits before its CleanUnique, WriteBack and Evict, which go on, while
  // its later reads to that slice wait behind it whatever their partition
  task automatic test_bw_queue_order();
    localparam int P = 4;
    localparam int CORE = 3;
    addr_t dirty[2];
    addr_t clean[2];
    addr_t shared;
    addr_t hit;
    addr_t x;
    addr_t other;
    addr_t later[$];
    longint unsigned released;
    l2_done_t d;
    bw_begin();

    // Lines core 3 holds in slice 0: two modified, two exclusive, one shared with core 5
    for (int i = 0; i < 2; i++) begin
      dirty[i] = bw_line(0);
      bw_miss(CORE, dirty[i], 0, REQ_READ_UNIQUE);
      l2_op(CORE, CMD_STORE, dirty[i], d);
      clean[i] = bw_line(0);
      bw_miss(CORE, clean[i], 0);
    end
    shared = bw_line(0);
    bw_miss(CORE, shared, 0);
    l2_op(5, REQ_READ_SHARED, shared, d);
    expect_rsp(d, RSP_DATA, GNT_S, "second reader of the shared line");
    hit = bw_line(0);
    bw_miss(6, hit, 0);
    l2_op(6, REQ_EVICT, hit, d);

    bw_limit(P, 1, 1, 4);
    bw_miss(0, bw_line(0), P);
    bw_miss(0, bw_line(0), P);

    $display("[%0d] core %0d: read of held partition %0d, then CleanUnique, WriteBack, Evict",
             cycle, CORE, P);
    x = bw_line(0);
    l2_req(CORE, REQ_READ_SHARED, x, 1, P);
    l2_req(CORE, REQ_CLEAN_UNIQUE, shared, 0, P);
    l2_req(CORE, REQ_WRITE_BACK, dirty[0]);
    l2_req(CORE, REQ_EVICT, clean[0]);
    bw_wait_line(CORE, shared, d, 300);
    expect_rsp(d, RSP_GRANT, GNT_E, "CleanUnique behind a held read");
    bw_wait_line(CORE, dirty[0], d, 300);
    expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack behind a held read");
    bw_wait_line(CORE, clean[0], d, 300);
    expect_rsp(d, RSP_EVICT_ACK, -1, "Evict behind a held read");

    $display("[%0d] core %0d: hit of unheld partition 0 in slice 0 waits, a miss in slice 1 goes",
             cycle, CORE);
    l2_req(CORE, REQ_READ_SHARED, hit, 0, 0);
    other = bw_line(1);
    l2_req(CORE, REQ_READ_SHARED, other, 0, 0);
    bw_wait_line(CORE, other, d, 400);
    expect_rsp(d, RSP_DATA, GNT_E, "read to slice 1 beside a held read to slice 0");
    bw_want[0] += 2;

    // Fill every credit but the last with reads to slice 0, then WriteBack and Evict on it
    $display("[%0d] core %0d: thirteen more reads to slice 0, then WriteBack and Evict on the last credit",
             cycle, CORE);
    for (int i = 0; i < 13; i++) begin
      later.push_back(bw_line(0));
      l2_req(CORE, REQ_READ_SHARED, later[i], i % 2, i % 2 ? 0 : P);
    end
    l2_req(CORE, REQ_WRITE_BACK, dirty[1]);
    l2_req(CORE, REQ_EVICT, clean[1]);
    bw_wait_line(CORE, dirty[1], d, 2000);
    expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack on the last credit");
    bw_wait_line(CORE, clean[1], d, 2000);
    expect_rsp(d, RSP_EVICT_ACK, -1, "Evict on the last credit");
    check(l2_open[CORE] == 15, $sformatf("core %0d has %0d requests open, expected 15", CORE,
                                         l2_open[CORE]));
    tick(200);
    check(!bw_done(CORE, x) && !bw_done(CORE, hit), "read behind a held read answered");
    foreach (later[i]) check(!bw_done(CORE, later[i]), "later read behind a held read answered");
    bw_expect_held(0, P, 1, "reads of core 3 waiting");

    released = cycle;
    bw_limit(P, 0, 1, 4);
    bw_wait_line(CORE, x, d, 2000);
    expect_rsp(d, RSP_DATA, GNT_E, "held read");
    bw_wait_line(CORE, hit, d, 2000);
    expect_rsp(d, RSP_DATA, GNT_E, "hit that waited behind the held read");
    check(d.first > released, "hit behind the held read answered before the limit was lifted");
    foreach (later[i]) begin
      bw_wait_line(CORE, later[i], d, 2000);
      expect_rsp(d, RSP_DATA, GNT_E, "later read behind the held read");
      bw_want[i % 2 ? 0 : P] += 2;
    end
    bw_want[P] += 2;
    bw_expect_beats("reads held in order");
    flush_all();
  endtask

  // A window opens while a partition is held by slice 0, with dirty lines of the range at the
  // held cores: the range recall's WriteBacks are not held
  task automatic test_bw_window_held();
    localparam int P = 1;
    bit [31:0] page;
    addr_t in_range[$];
    addr_t burst[$];
    addr_t waiting[4];
    l2_done_t d;
    bit err;
    int unsigned took;
    page = 32'h2000;

    // Every held core owns modified lines of the range, half of them homed by slice 0
    for (int c = 0; c < 4; c++)
      for (int k = 0; k < 4; k++) begin
        addr_t x;
        x = line_of_slice(page, k < 2 ? 0 : k % P_SLICES, 2 * c + k % 2);
        in_range.push_back(x);
        l2_op(c, REQ_READ_UNIQUE, x, d);
        expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique of a line of the range");
        l2_op(c, CMD_STORE, x, d);
      end
    bw_begin();

    $display("[%0d] six misses of partition %0d to slice 0 at once leave the level in debt", cycle, P);
    bw_limit(P, 1, 1, 4);
    for (int c = 0; c < 6; c++) begin
      burst.push_back(bw_line(0));
      l2_req(c, REQ_READ_SHARED, burst[c], 0, P);
    end
    tick(150);
    bw_expect_held(0, P, 1, "after a burst at BURST 4");
    for (int c = 0; c < 4; c++) begin
      waiting[c] = bw_line(0);
      l2_req(c, REQ_READ_SHARED, waiting[c], 1, P);
    end
    tick(50);

    $display("[%0d] opening window 0 over pages %h..%h", cycle, page, page + 1);
    set_window(0, page, page + 1, 1, err);
    check(!err, "commit opening a window refused");
    wait_window(0, WIN_OPEN, 20000, took);
    $display("[%0d] window open after %0d cycles", cycle, took);
    check_open_clean(page, page + 1, "opened while partition 1 was held");
    bw_expect_held(0, P, 1, "window open");
    for (int c = 0; c < 4; c++)
      check(!bw_done(c, waiting[c]), $sformatf(
            "read of core %0d answered before the window opened, so the hold ended too soon", c));
    mnt_wait(2000, took);
    bw_limit(P, 0, 1, 4);
    for (int c = 0; c < 6; c++) begin
      bw_wait_line(c, burst[c], d, 2000);
      expect_rsp(d, RSP_DATA, GNT_E, "read of the burst");
    end
    for (int c = 0; c < 4; c++) begin
      bw_wait_line(c, waiting[c], d, 2000);
      expect_rsp(d, RSP_DATA, GNT_E, "read held across the opening");
    end
    bw_want[P] += 20;

    // The recalled data reaches the readers of the open window
    foreach (in_range[i]) begin
      l2_op(4 + i % 4, REQ_READ_SHARED, in_range[i], d);
      expect_rsp(d, RSP_DATA, GNT_RO, "read of a recalled line in the open window");
    end
    bw_expect_beats("window opened while held");
    set_window(0, page, page + 1, 0, err);
    check(!err, "commit closing the window refused");
    wait_window(0, WIN_CLOSED, 20000, took);
    flush_all();
  endtask

  // Stashes and pulls into a limited partition are counted but never debit it
  task automatic test_bw_stash();
    localparam int P = 6;
    localparam int RATE = 16;
    localparam int BURST = 8;
    localparam int CROWD = 100;
    isl_stash_txn txns[$];
    addr_t reads[$];
    addr_t hinted[$];
    longint unsigned t0;
    longint unsigned took;
    bit [31:0] v;
    bit ever_held;
    int unsigned pulls_missed;
    bw_begin();

    // Give partition 6 one way, so hinted stashes into one set evict each other's lines
    set_part_mask(P, 16'h0001);
    l2s_answer_wait[7] = 150;
    bw_limit(P, 1, RATE, BURST);
    bw_monitors_clear();
    t0 = cycle;

    $display("[%0d] stash stream into partition %0d while core 0 reads it", cycle, P);
    for (int i = 0; i < 24; i++) begin
      isl_stash_txn t;
      t = partial_stash(bw_line(0), i % 16);
      t.user = stash_user(0, P, 0, 0);
      txns.push_back(t);
      if (i % 2 == 0) begin
        addr_t h;
        h = line_in_set(CROWD, 0, i / 2);
        hinted.push_back(h);
        txns.push_back(l2s_stash(h, 1, (i + 1) % 16, 7, 0, P));
      end
    end
    foreach (txns[i]) stash_q.push_back(txns[i]);
    reads = '{bw_line(0), bw_line(2 % P_SLICES), bw_line(0)};
    foreach (reads[i]) l2_req(0, REQ_READ_SHARED, reads[i], 0, P);

    // Sample the held vector until the stream and the reads are done
    ever_held = 0;
    do begin
      bw_held_read(v);
      for (int sl = 0; sl < P_SLICES; sl++) if (v[bw_bit(sl, P)]) ever_held = 1;
    end while ((stash_q.size() != 0 || stash_outstanding != 0 || l2_busy[7] != 0 ||
                !bw_done(0, reads[0]) || !bw_done(0, reads[1]) || !bw_done(0, reads[2])) &&
               cycle - t0 < 20000);
    took = cycle - t0;
    check(!ever_held, "stash and pull traffic held partition 6");
    foreach (reads[i]) begin
      l2_done_t d;
      bw_wait_line(0, reads[i], d, 10);
      expect_rsp(d, RSP_DATA, GNT_E, "read of partition 6 during the stash stream");
      check(d.done - d.issued < 400, $sformatf("read of partition 6 took %0d cycles",
                                               d.done - d.issued));
    end
    wait_quiet();
    bw_memory_idle();

    // Everything at the ports is partition 6's
    pulls_missed = 0;
    foreach (hinted[i]) if (bw_addr_at(hinted[i], 0, t0) != 0) pulls_missed++;
    $display("[%0d] %0d beats at the ports in %0d cycles, %0d pulls missed, budget %0d beats", cycle,
             mem_port_beats, took, pulls_missed, BURST + took * RATE / BW_BEAT);

    // Ask for twice the budget, because the stream is not spread evenly over the time
    check(pulls_missed != 0, "no pull missed, so no pull was charged");
    check(mem_port_beats > 2 * (BURST + took * RATE / BW_BEAT),
          "stash traffic too small to exhaust the budget of partition 6");
    bw_want[P] = mem_port_beats;
    bw_expect_beats("stash stream into a limited partition");
    l2s_answer_wait[7] = 0;
    stash_busy.delete();
    flush_all();
  endtask

  // A clean victim held E is dropped with no write and costs nothing, a dirty one is charged to
  // the partition whose read evicted it
  task automatic test_bw_clean_victim();
    localparam int P = 2;
    localparam int Q = 3;
    localparam int SET = 77;
    addr_t v[6];
    l2_done_t d;
    longint unsigned t0;
    bw_begin();
    for (int k = 0; k < 6; k++) v[k] = line_in_set(SET, 0, k);
    set_part_mask(P, 16'h0001);
    set_part_mask(Q, 16'h0001);
    bw_monitors_clear();

    // Each line takes way 0 and evicts the one before it. With BURST 9 the level is 7, 5 and
    // 3 beats after the first three misses, whose victims are clean.
    bw_limit(P, 1, 1, 9);
    t0 = cycle;
    bw_miss(1, v[0], P);
    bw_miss(2, v[1], P);
    check(ref_model.state_of(1, v[0]) == ST_I, "clean victim kept by its owner");
    bw_miss(1, v[2], P);
    check(bw_writes_since(t0) == 0, "a clean victim held E was written to memory");
    bw_expect_beats("clean victims");
    bw_expect_held(0, P, 0, "level at 3 beats");

    // The dirty victim's write debits too and takes the level below one beat, where the read
    // alone would leave it above
    l2_op(1, CMD_STORE, v[2], d);
    bw_miss(2, v[3], P);
    while (bw_addr_at(v[2], 1, t0) == 0 && cycle - t0 < 5000) tick();
    check(bw_addr_at(v[2], 1, t0) != 0, "dirty victim not written to memory");
    tick(4);
    bw_want[P] += 2;
    bw_expect_held(0, P, 1, "read whose dirty victim was written");
    bw_expect_beats("dirty victim");

    // A dirty line of partition 3 evicted by a read of partition 2 is charged to partition 2
    bw_limit(P, 1, 2048, 9);
    bw_miss(4, v[4], Q, REQ_READ_UNIQUE);
    l2_op(4, CMD_STORE, v[4], d);
    bw_miss(5, v[5], P);
    bw_memory_idle();
    check(bw_addr_at(v[4], 1, t0) != 0, "dirty victim of partition 3 not written to memory");
    bw_want[P] += 2;
    check(bw_writes_since(t0) == 2, $sformatf("%0d memory writes, expected 2", bw_writes_since(t0)));
    bw_expect_beats("victim charged to the partition of the read");
    bw_limit(P, 0, 0, 0);
    flush_all();
  endtask

  // Maintenance writebacks are charged to no partition and hold none
  task automatic test_bw_mnt_clean();
    bit [31:0] page;
    addr_t dirty[$];
    l2_done_t d;
    bit [31:0] v;
    int unsigned set;
    page = 32'h2400;

    // Make twelve lines of one page dirty in the cache with no holder
    for (int i = 0; i < 12; i++) begin
      addr_t x;
      x = page_first(page) + 5 * i;
      dirty.push_back(x);
      l2_op(i % C, REQ_READ_UNIQUE, x, d);
      l2_op(i % C, CMD_STORE, x, d);
      l2_op(i % C, REQ_WRITE_BACK, x, d);
      expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack of a line to clean");
    end
    bw_begin();

    // Limit every partition tightly
    for (int p = 0; p < PARTS; p++)
      bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), bw_value(1, 4, 4));
    bw_commit("limiting every partition");

    $display("[%0d] range CLEAN of the page with every partition limited", cycle);
    mnt_run(MNT_CLEAN, 1, 0, 0, 0, page, page, "range CLEAN");
    bw_memory_idle();
    foreach (dirty[i]) check(bw_addr_at(dirty[i], 1) != 0, $sformatf(
                             "range CLEAN did not write line %h", dirty[i]));
    bw_want[PARTS] += 2 * dirty.size();
    bw_held_read(v);
    check(v == 0, $sformatf("BW_HELD reads %h after a range CLEAN", v));
    bw_expect_beats("range CLEAN");

    // Dirty one line again and clean its set way by way
    l2_op(0, REQ_READ_UNIQUE, dirty[0], d);
    l2_op(0, CMD_STORE, dirty[0], d);
    l2_op(0, REQ_WRITE_BACK, dirty[0], d);
    set = set_of(dirty[0]);
    for (int w = 0; w < P_WAYS; w++)
      mnt_run(MNT_CLEAN, 0, slice_of(dirty[0]), set, w, 0, 0, $sformatf("CLEAN of way %0d", w));
    bw_memory_idle();
    bw_want[PARTS] += 2;
    bw_expect_beats("set-way CLEAN");

    // Every level is still full: each partition's reads go
    for (int p = 0; p < PARTS; p++) bw_miss(p % C, bw_line(0), p);
    bw_held_read(v);
    check(v == 0, $sformatf("BW_HELD reads %h after one miss per partition at BURST 4", v));
    bw_expect_beats("one miss per partition after the CLEANs");
    for (int p = 0; p < PARTS; p++) bw_reg_write(REG_SHADOW_BW0 + 12'(4 * p), 32'h0);
    bw_commit("clearing every limit");
    flush_all();
  endtask

  // RATE 2048 refills two beats a cycle and RATE 1 one beat in 1,024 cycles
  task automatic test_bw_rate_limits();
    int cores[$];
    addr_t lines[$];
    longint unsigned at[$];
    bit seen[$];
    longint unsigned charges[$];
    bit model[$];
    longint lowest;
    longint unsigned from;
    addr_t held;
    longint unsigned released;
    longint unsigned held_at;
    l2_done_t d;
    bw_begin(40);

    // Misses without victims take at most one address a cycle, two beats, which RATE 2048
    // refills at once
    $display("[%0d] forty-eight misses of partition 0 at RATE 2048, BURST 4", cycle);
    bw_limit(0, 1, 2048, 4);
    from = cycle;
    for (int k = 0; k < 6; k++)
      for (int c = 0; c < C; c++) begin
        lines.push_back(bw_line(k % P_SLICES));
        cores.push_back(c);
        l2_req(c, REQ_READ_SHARED, lines[$], k % 2, 0);
      end
    begin
      bit [31:0] v;
      bit open;
      do begin
        bw_held_read(v);
        for (int sl = 0; sl < P_SLICES; sl++)
          check(!v[bw_bit(sl, 0)], $sformatf("slice %0d held partition 0 at RATE 2048", sl));
        open = 0;
        foreach (lines[i]) if (!bw_done(cores[i], lines[i])) open = 1;
      end while (open && cycle - from < 20000);
    end
    foreach (lines[i]) begin
      bw_wait_line(cores[i], lines[i], d, 10);
      expect_rsp(d, RSP_DATA, GNT_E, "miss at RATE 2048");
    end
    bw_want[0] += 2 * lines.size();

    $display("[%0d] RATE 1, BURST 4: two misses, then a read held until the level refills", cycle);
    bw_limit(1, 1, 1, 4);
    from = cycle;
    lines.delete();
    cores.delete();
    for (int i = 0; i < 2; i++) begin
      lines.push_back(bw_line(0));
      bw_miss(0, lines[i], 1);
      charges.push_back(bw_addr_at(lines[i], 0, from));
    end
    held = bw_line(0);
    l2_req(1, REQ_READ_SHARED, held, 0, 1);
    at.delete();
    seen.delete();
    lines.delete();
    lines.push_back(held);
    cores.push_back(1);
    held_at = cycle;
    bw_sample(0, 1, 40, at, seen, cores, lines);
    bw_wait_line(1, held, d, 10);
    expect_rsp(d, RSP_DATA, GNT_E, "read held at RATE 1");
    charges.push_back(bw_addr_at(held, 0, from));
    bw_want[1] += 2;
    bw_model(from, cycle, 1, 4, charges, model, lowest);
    check(bw_compare(from, model, at, seen, "RATE 1") == 0, "BW_HELD differs from the level model");

    // The held read reaches memory only after the model's level is one beat again
    released = 0;
    foreach (model[i])
    if (i > 0 && model[i-1] && !model[i] && released == 0 && from + i > held_at) released = from + i;
    $display("[%0d] level model releases at cycle %0d, held read's AR at %0d (issued %0d)", cycle,
             released, charges[2], held_at);
    check(released > held_at + 500, "RATE 1 released the hold within 500 cycles");
    check(charges[2] >= released, "held read reached memory before the level refilled");
    bw_limit(0, 0, 0, 0);
    bw_limit(1, 0, 0, 0);
    bw_expect_beats("RATE 2048 and RATE 1");
    flush_all();
  endtask

  // Reset while reads are held, then a read and an APB access in the first cycle after it
  task automatic test_bw_reset();
    localparam int P = 0;
    addr_t waiting[$];
    addr_t x;
    l2_done_t d;
    bit [31:0] v;
    bit err;
    longint unsigned beats[PARTS+1];
    bw_begin();

    bw_limit(P, 1, 1, 4);
    bw_miss(0, bw_line(0), P);
    bw_miss(0, bw_line(0), P);
    for (int c = 1; c < 5; c++) begin
      waiting.push_back(bw_line(0));
      l2_req(c, REQ_READ_SHARED, waiting[$], 0, P);
    end
    tick(200);
    bw_expect_held(0, P, 1, "before the reset");
    foreach (waiting[i]) check(!bw_done(i + 1, waiting[i]), "read of a held partition answered");

    $display("[%0d] reset asserted with four reads held", cycle);
    #3;
    rst_n = 1'b0;
    for (int c = 0; c < C; c++) begin
      l2_cmd_q[c].delete();
      l2_done_q[c].delete();
    end
    tick(8);
    ref_model.reset_from_memory();

    // Queue a read of the held partition and keep an APB read up through the release
    x = waiting[0];
    l2_req(1, REQ_READ_SHARED, x, 0, P);
    rst_n = 1'b1;
    $display("[%0d] reset released, first-cycle accesses", cycle);
    apb_read(REG_BW_HELD, v, err);
    check(!err && v == 0, $sformatf("BW_HELD reads %h (error %0d) in the first access after reset",
                                    v, err));
    bw_wait_line(1, x, d, 6000);
    expect_rsp(d, RSP_DATA, GNT_E, "read of the held partition after reset");
    for (int p = 0; p < PARTS; p++) begin
      bw_reg_read(REG_SHADOW_BW0 + 12'(4 * p), v);
      check(v == 0, $sformatf("SHADOW_BW%0d reads %h after reset", p, v));
      bw_reg_read(REG_BW0 + 12'(4 * p), v);
      check(v == 0, $sformatf("BW%0d reads %h after reset", p, v));
    end
    bw_memory_idle();
    bw_monitors_read(beats);
    check(beats[P] == 2 && mem_port_beats == 2, $sformatf(
          "BW_BEATS%0d reads %0d and the ports took %0d beats after reset, one miss", P, beats[P],
          mem_port_beats));
    foreach (bw_want[p]) bw_want[p] = 0;
    bw_want[P] = 2;

    // Limits work again after the reset
    bw_limit(P, 1, 1, 4);
    bw_miss(2, bw_line(0), P);
    bw_miss(2, bw_line(0), P);
    bw_expect_held(0, P, 1, "two misses after reset");
    x = bw_line(0);
    l2_req(3, REQ_READ_SHARED, x, 0, P);
    tick(100);
    check(!bw_done(3, x), "read of a held partition answered after reset");
    bw_limit(P, 0, 1, 4);
    bw_wait_line(3, x, d, 1000);
    expect_rsp(d, RSP_DATA, GNT_E, "read released after reset");
    bw_want[P] += 2;
    bw_expect_beats("after the reset");
    flush_all();
  endtask

  `ISL_TEST("bw_commit_held", test_bw_commit_held())
  `ISL_TEST("bw_burst_clip", test_bw_burst_clip())
  `ISL_TEST("bw_debt", test_bw_debt())
  `ISL_TEST("bw_commit_refused", test_bw_commit_refused())
  `ISL_TEST("bw_hits_held", test_bw_hits_held())
  `ISL_TEST("bw_queue_order", test_bw_queue_order())
  `ISL_TEST("bw_window_held", test_bw_window_held())
  `ISL_TEST("bw_stash", test_bw_stash())
  `ISL_TEST("bw_clean_victim", test_bw_clean_victim())
  `ISL_TEST("bw_mnt_clean", test_bw_mnt_clean())
  `ISL_TEST("bw_rate_limits", test_bw_rate_limits())
  `ISL_TEST("bw_reset", test_bw_reset())
