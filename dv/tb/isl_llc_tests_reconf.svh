// Live reconfiguration stress test

`ifndef ISL_TB_SELFTEST

  // Way 15 is kept out of every mask and pinned set, so that it is invalid in every set when
  // the occupancy census reads through it
  localparam bit [15:0] RC_PROBE_WAY = 16'h8000;
  localparam bit [15:0] RC_WAYS = 16'h7FFF;
  localparam int RC_RACE_PART = 7;
  localparam int RC_RACE_CORES[3] = '{7, 6, 4};
  localparam int RC_PIN_PART = 6;
  localparam int RC_PF_PART = 5;
  localparam int RC_FRESH_SET = P_SETS / 2;
  localparam bit [31:0] RC_WIN_PAGE = 32'h7000;

  // Shadow and committed registers and the expected generation
  bit [15:0] rc_shadow_mask[8];
  bit [15:0] rc_shadow_pinned;
  bit [31:0] rc_shadow_win[4];
  bit [1:0] rc_shadow_win_en;
  bit [15:0] rc_mask[8];
  bit [15:0] rc_pinned;
  bit [31:0] rc_win[4];
  bit [1:0] rc_win_en;
  bit [7:0] rc_gen;
  bit [7:0] rc_slice_gen[MAX_SLICES];
  bit [31:0] rc_shadow_bw[8];
  bit [31:0] rc_bw[8];

  // Run state and counts
  bit rc_traffic;
  bit rc_sw_running;
  bit [2:0] rc_race_busy;
  bit rc_transition;
  bit rc_range_busy;
  bit rc_trace;
  int rc_watch_set = -1;
  int rc_watch_slice;
  bit rc_watch_tx[int];
  int unsigned rc_fresh;
  addr_t rc_lines[$];
  int unsigned rc_accepted;
  int unsigned rc_accepted_live;
  int unsigned rc_refused[4];
  int unsigned rc_busy_unknown;
  int unsigned rc_shrinks;
  int unsigned rc_unpins;
  int unsigned rc_pending_commits;
  int unsigned rc_doubles;
  int unsigned rc_races;
  int unsigned rc_race_inflight;
  int unsigned rc_unpin_runs;
  int unsigned rc_censuses;
  int unsigned rc_bw_episodes;
  int unsigned rc_bw_ends[4];
  bit rc_bw_allowed;
  int unsigned rc_bw_held;
  longint unsigned rc_commit_start;
  longint unsigned rc_commit_end;

  localparam int RC_NO_UNPINNED = 0;
  localparam int RC_WINDOW_MOVE = 1;
  localparam int RC_BUSY = 2;
  localparam int RC_BW_RANGE = 3;

  // Lowest RATE of the limits that random commits set. A hold then lasts at most
  // D * 1024 / 128 cycles (4,354 at full size), within the waits of the directed reads.
  localparam int unsigned RC_BW_FLOOR = 128;

  function automatic int unsigned rc_ones(bit [15:0] m);
    int unsigned n;
    n = 0;
    for (int k = 0; k < 16; k++) n += m[k];
    return n;
  endfunction

  // Pick one set bit of a mask at random
  function automatic bit [15:0] rc_one_way(bit [15:0] from);
    int unsigned k;
    if (from == 0) return 0;
    k = rnd(rc_ones(from));
    for (int b = 0; b < 16; b++)
    if (from[b]) begin
      if (k == 0) return 16'(1) << b;
      k--;
    end
    return 0;
  endfunction

  function automatic bit rc_valid(bit [15:0] masks[8], bit [15:0] pinned);
    for (int p = 0; p < PARTS; p++) if ((masks[p] & ~pinned) == 0) return 0;
    return 1;
  endfunction

  // Give every partition a way that is not pinned
  function automatic void rc_fix_masks(ref bit [15:0] masks[8], input bit [15:0] pinned);
    for (int p = 0; p < PARTS; p++)
    if ((masks[p] & ~pinned & RC_WAYS) == 0) masks[p] |= rc_one_way(RC_WAYS & ~pinned);
  endfunction

  // Set and slice that no other traffic touches, never handed out twice
  function automatic void rc_fresh_set(output int set, output int slice);
    set   = RC_FRESH_SET + int'(rc_fresh / P_SLICES);
    slice = int'(rc_fresh % P_SLICES);
    rc_fresh++;
    if (set >= P_SETS - 1) $fatal(1, "reconf: out of fresh sets");
  endfunction

  function automatic addr_t rc_new_line(int set, int slice, int n, int part);
    addr_t x;
    x = line_in_set(set, slice, n);
    fixed_part[x] = part;
    rc_lines.push_back(x);
    return x;
  endfunction

  // Write the shadow registers that differ from the model
  task automatic rc_write_shadow(bit [15:0] masks[8], bit [15:0] pinned, bit [31:0] win[4],
                                 bit [1:0] win_en);
    bit err;
    for (int p = 0; p < PARTS; p++)
    if (masks[p] != rc_shadow_mask[p]) begin
      apb_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, masks[p]}, err);
      check(!err, $sformatf("write of SHADOW_MASK%0d refused", p));
      rc_shadow_mask[p] = masks[p];
    end
    if (pinned != rc_shadow_pinned) begin
      apb_write(REG_SHADOW_PINNED, {16'h0, pinned}, err);
      check(!err, "write of SHADOW_PINNED refused");
      rc_shadow_pinned = pinned;
    end
    for (int k = 0; k < 4; k++)
    if (win[k] != rc_shadow_win[k]) begin
      apb_write(REG_SHADOW_WIN0_BASE + 12'(4 * k), win[k], err);
      check(!err, $sformatf("write of shadow window register %0d refused", k));
      rc_shadow_win[k] = win[k];
    end
    if (win_en != rc_shadow_win_en) begin
      apb_write(REG_SHADOW_WIN_EN, {30'h0, win_en}, err);
      check(!err, "write of SHADOW_WIN_EN refused");
      rc_shadow_win_en = win_en;
    end
  endtask

  function automatic bit rc_bw_any(bit [31:0] bw[8]);
    foreach (bw[p]) if (bw[p][BW_EN_BIT]) return 1;
    return 0;
  endfunction

  // Write the bandwidth limits that differ from the model. Enabled limits stop the reply bound
  // unless the commit must refuse them.
  task automatic rc_write_bw(bit [31:0] bw[8], bit refused = 0);
    bit err;
    if (!refused && rc_bw_any(bw)) reply_bound_stop();
    for (int p = 0; p < PARTS; p++)
    if (bw[p] != rc_shadow_bw[p]) begin
      apb_write(REG_SHADOW_BW0 + 12'(4 * p), bw[p], err);
      check(!err, $sformatf("write of SHADOW_BW%0d refused", p));
      rc_shadow_bw[p] = bw[p];
    end
  endtask

  // Read every committed and shadow register and compare with the model
  task automatic rc_check_registers(string what);
    bit [31:0] v;
    bit err;
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_MASK0 + 12'(4 * p), v, err);
      check(!err && v == {16'h0, rc_mask[p]}, $sformatf(
            "%s: MASK%0d reads %h, expected %h", what, p, v, rc_mask[p]));
    end
    apb_read(REG_PINNED, v, err);
    check(!err && v == {16'h0, rc_pinned}, $sformatf(
          "%s: PINNED reads %h, expected %h", what, v, rc_pinned));
    for (int k = 0; k < 4; k++) begin
      apb_read(REG_WIN0_BASE + 12'(4 * k), v, err);
      check(!err && v == rc_win[k], $sformatf(
            "%s: window register %0d reads %h, expected %h", what, k, v, rc_win[k]));
    end
    apb_read(REG_WIN_EN, v, err);
    check(!err && v == {30'h0, rc_win_en}, $sformatf("%s: WIN_EN reads %h", what, v));
    if (pf_churn) pf_check_committed(what);
    apb_read(REG_SHADOW_PINNED, v, err);
    check(!err && v == {16'h0, rc_shadow_pinned}, $sformatf(
          "%s: SHADOW_PINNED reads %h, expected %h", what, v, rc_shadow_pinned));

    // Read the limits of two partitions, to keep the commits under traffic frequent
    for (int n = 0; n < 2; n++) begin
      int p;
      p = rnd(PARTS);
      apb_read(REG_BW0 + 12'(4 * p), v, err);
      check(!err && v == rc_bw[p], $sformatf(
            "%s: BW%0d reads %h, expected %h", what, p, v, rc_bw[p]));
      apb_read(REG_SHADOW_BW0 + 12'(4 * p), v, err);
      check(!err && v == rc_shadow_bw[p], $sformatf(
            "%s: SHADOW_BW%0d reads %h, expected %h", what, p, v, rc_shadow_bw[p]));
    end
  endtask

  // Count one accepted commit of the shadow set
  function automatic void rc_accept();
    rc_transition = (rc_win_en != rc_shadow_win_en);
    if ((rc_pinned & ~rc_shadow_pinned) != 0) rc_unpins++;
    for (int p = 0; p < PARTS; p++)
    if (rc_ones(rc_shadow_mask[p] & ~rc_shadow_pinned) == 1 && rc_ones(rc_mask[p] & ~rc_pinned) > 1)
      rc_shrinks++;
    rc_gen++;
    rc_accepted++;
    if (rc_traffic) rc_accepted_live++;
    rc_mask = rc_shadow_mask;
    rc_pinned = rc_shadow_pinned;
    rc_win = rc_shadow_win;
    rc_win_en = rc_shadow_win_en;
    rc_bw = rc_shadow_bw;
    foreach (rc_bw[p]) begin
      if (!rc_bw[p][BW_EN_BIT]) continue;
      if (rc_bw[p][BW_RATE_LSB+:BW_RATE_W] == 1) rc_bw_ends[0]++;
      if (rc_bw[p][BW_RATE_LSB+:BW_RATE_W] == BW_RATE_MAX) rc_bw_ends[1]++;
      if (rc_bw[p][BW_BURST_LSB+:BW_BURST_W] == BW_BURST_MIN) rc_bw_ends[2]++;
      if (rc_bw[p][BW_BURST_LSB+:BW_BURST_W] == 255) rc_bw_ends[3]++;
    end
    if (rc_trace)
      $display("[%0d] generation %0d: masks %h %h %h %h %h %h %h %h, pinned %h", cycle, rc_gen,
               rc_mask[0], rc_mask[1], rc_mask[2], rc_mask[3], rc_mask[4], rc_mask[5], rc_mask[6],
               rc_mask[7], rc_pinned);
  endfunction

  // Commit and check GEN, PENDING and SLICE_GEN. Want is 1 for accepted, 0 for refused and -1
  // for either. Now and then a second commit follows at once, while the first may still be
  // pending. It must be refused when the first one started a window transition, because BUSY
  // is then set.
  task automatic rc_go(int want, string what, output bit accepted, input bit at_once = 0);
    bit err;
    bit [31:0] v;
    bit [31:0] slice_gens;
    if (!at_once) begin
      apb_read(REG_COMMIT, v, err);
      if (v[8]) rc_pending_commits++;
    end
    rc_commit_start = cycle;
    apb_write(REG_COMMIT, 32'h1, err);
    rc_commit_end = cycle;
    accepted = !err;
    if (want == 1) check(accepted, $sformatf("%s refused", what));
    if (want == 0) check(!accepted, $sformatf("%s accepted", what));
    if (accepted) rc_accept();
    if (accepted && !at_once && rnd(4) == 0) begin
      apb_read(REG_COMMIT, v, err);
      if (v[8]) rc_pending_commits++;
      apb_write(REG_COMMIT, 32'h1, err);
      if (rc_transition) check(err, $sformatf("%s: second commit during a window transition accepted", what));
      else check(!err, $sformatf("%s: second commit at once refused", what));
      if (!err) begin
        rc_accept();
        rc_doubles++;
      end
    end

    // The generation moves by one on every accepted commit only
    apb_read(REG_COMMIT, v, err);
    check(!err && v[7:0] == rc_gen, $sformatf(
          "%s: GEN reads %0d, expected %0d", what, v[7:0], rc_gen));

    // No slice goes back or ahead, and none lags once PENDING is clear
    apb_read(REG_SLICE_GEN, slice_gens, err);
    for (int sl = 0; sl < P_SLICES; sl++) begin
      bit [7:0] now;
      now = slice_gens[sl*8+:8];
      check(8'(now - rc_slice_gen[sl]) <= 8'(rc_gen - rc_slice_gen[sl]), $sformatf(
            "%s: slice %0d uses generation %0d after %0d, GEN %0d",
            what, sl, now, rc_slice_gen[sl], rc_gen));
      if (!v[8])
        check(now == rc_gen, $sformatf(
              "%s: PENDING clear but slice %0d uses generation %0d, GEN %0d", what, sl, now, rc_gen
              ));
      rc_slice_gen[sl] = now;
    end
    if (!accepted || rnd(8) == 0) rc_check_registers(what);
  endtask

  // Wait until every slice uses the committed generation
  task automatic rc_wait_adopted(string what);
    bit [31:0] v;
    bit err;
    longint unsigned t0;
    t0 = cycle;
    do apb_read(REG_COMMIT, v, err); while (v[8] && cycle - t0 < 2000);
    check(!v[8], $sformatf("%s: generation %0d not adopted after %0d cycles", what, v[7:0],
                           cycle - t0));
  endtask

  // Commit a full configuration
  task automatic rc_commit(bit [15:0] masks[8], bit [15:0] pinned, string what);
    bit accepted;
    rc_write_shadow(masks, pinned, rc_shadow_win, rc_shadow_win_en);
    rc_go(rc_valid(masks, pinned) ? 1 : 0, what, accepted);
  endtask

  // Random masks and pinned ways, some partitions shrunk to one way, window 0 moved
  function automatic void rc_random_config(output bit [15:0] masks[8], output bit [15:0] pinned,
                                           input int unsigned change_pct);
    masks = rc_mask;
    foreach (masks[p]) masks[p] &= RC_WAYS;
    case (rnd(4))
      0: pinned = 16'h0;
      1: pinned = rc_pinned;
      default: begin
        pinned = 16'h0;
        for (int n = rnd(4); n >= 0; n--) pinned |= rc_one_way(RC_WAYS & ~pinned);
      end
    endcase
    for (int p = 0; p < PARTS; p++) begin
      if (p == RC_RACE_PART || rnd(100) >= change_pct) continue;
      if (rnd(4) == 0) masks[p] = rc_one_way(RC_WAYS & ~pinned);
      else masks[p] = 16'(rng.next()) & RC_WAYS;
    end
    rc_fix_masks(masks, pinned);
  endfunction

  task automatic rc_random_commit();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] win[4];
    bit [31:0] bw[8];
    bit accepted;
    rc_random_config(masks, pinned, 40);

    // Move the disabled window now and then, which a commit may do
    win = rc_shadow_win;
    if (rnd(10) == 0) begin
      win[0] = 32'h6000 + rnd(256);
      win[1] = win[0] + rnd(4);
    end
    rc_write_shadow(masks, pinned, win, rc_shadow_win_en);

    // Change some limits to random legal ones, none below RC_BW_FLOOR
    bw = rc_shadow_bw;
    if (rc_bw_allowed)
      for (int p = 0; p < PARTS; p++) if (rnd(100) < 30) bw[p] = random_limit(50, RC_BW_FLOOR);
    rc_write_bw(bw);
    if (pf_churn && rnd(3) == 0) pf_random_shadow();
    rc_go(1, "random commit", accepted);
    if (pf_churn && rnd(8) == 0) pf_try_settle();
  endtask

  // An enabled limit out of range must be refused, with a valid mask change beside it
  task automatic rc_refuse_bw();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] bw[8];
    bit accepted;
    int p;
    rc_random_config(masks, pinned, 30);
    bw = rc_shadow_bw;
    p  = rnd(PARTS);
    bw[p] = illegal_limit();
    rc_write_shadow(masks, pinned, rc_shadow_win, rc_shadow_win_en);
    rc_write_bw(bw, 1);
    rc_go(0, $sformatf("commit of partition %0d limit %h", p, bw[p]), accepted);
    if (!accepted) rc_refused[RC_BW_RANGE]++;
    bw[p] = rc_bw[p];
    rc_write_bw(bw, 1);
  endtask

  // Hold one to three partitions at RATE 1 or 2 for a few hundred cycles, then lift them to
  // RATE 2,048 or disable them. Holds at such rates outlast the waits of the directed reads,
  // so they are kept short. A limit that becomes enabled starts full, so BURST is mostly 4.
  task automatic rc_bw_episode();
    bit [31:0] bw[8];
    bit [7:0] low;
    bit [31:0] v;
    bit err;
    bit accepted;
    bit held;
    bw  = rc_shadow_bw;
    low = 0;
    for (int n = 1 + rnd(3); n > 0; n--) begin
      int p;
      p = rnd(PARTS);
      low[p] = 1;
      bw[p] = bw_value(1, 1 + rnd(2), rnd(4) ? BW_BURST_MIN : 255);
    end
    if (rc_trace) $display("[%0d] low limits on partitions %b", cycle, low);
    rc_write_bw(bw);
    rc_go(1, "commit of low limits", accepted);
    held = 0;
    for (int n = 3 + rnd(4); n > 0; n--) begin
      tick(40);
      apb_read(REG_BW_HELD, v, err);
      if (v != 0) held = 1;
    end
    if (held) rc_bw_held++;
    for (int p = 0; p < PARTS; p++)
    if (low[p]) bw[p] = bw_value(rnd(2), BW_RATE_MAX, BW_BURST_MIN + rnd(256 - BW_BURST_MIN));
    rc_write_bw(bw);
    rc_go(1, "commit lifting low limits", accepted);
    rc_bw_episodes++;
  endtask

  // Disable every limit and check that no partition stays held
  task automatic rc_bw_off(string what);
    bit [31:0] bw[8];
    bit [31:0] v;
    bit err;
    bit accepted;
    foreach (bw[p]) bw[p] = rc_shadow_bw[p] & ~(32'h1 << BW_EN_BIT);
    rc_write_bw(bw);
    rc_go(1, $sformatf("commit disabling every limit %s", what), accepted);
    rc_wait_adopted(what);
    tick(4);
    apb_read(REG_BW_HELD, v, err);
    check(!err && v == 0, $sformatf("%s: BW_HELD reads %h with every limit disabled", what, v));
    reply_bound_start();
  endtask

  // An illegal prefetch setting must be refused, with a valid mask change beside it
  task automatic rc_refuse_pf();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] keep[PF_SETTINGS];
    bit accepted;
    rc_random_config(masks, pinned, 30);
    rc_write_shadow(masks, pinned, rc_shadow_win, rc_shadow_win_en);
    pf_illegal_shadow(keep);
    rc_go(0, "commit of an illegal prefetch setting", accepted);
    if (!accepted) pf_churn_refused++;
    pf_write_changed(keep);
  endtask

  // A partition whose every way is pinned must be refused
  task automatic rc_refuse_unpinned();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit accepted;
    int p;
    masks  = rc_mask;
    pinned = rc_pinned;
    if (pinned == 0) pinned = rc_one_way(RC_WAYS);
    p = rnd(PARTS);
    masks[p] = rnd(2) ? pinned : rc_one_way(pinned);
    rc_write_shadow(masks, pinned, rc_shadow_win, rc_shadow_win_en);
    rc_go(0, $sformatf("commit leaving partition %0d only pinned ways", p), accepted);
    if (!accepted) rc_refused[RC_NO_UNPINNED]++;
    rc_write_shadow(rc_mask, rc_pinned, rc_shadow_win, rc_shadow_win_en);
  endtask

  // Moving the enabled window must be refused, with a valid mask change beside it
  task automatic rc_refuse_window_move();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] win[4];
    bit accepted;
    int k;
    rc_random_config(masks, pinned, 30);
    win = rc_shadow_win;
    k = 2 + rnd(2);
    win[k] = win[k] + 1 + rnd(8);
    rc_write_shadow(masks, pinned, win, rc_shadow_win_en);
    rc_go(0, $sformatf("commit moving the %s of enabled window 1", k == 2 ? "base" : "limit"),
          accepted);
    if (!accepted) rc_refused[RC_WINDOW_MOVE]++;
    win[k] = rc_win[k];
    rc_write_shadow(rc_shadow_mask, rc_shadow_pinned, win, rc_shadow_win_en);
  endtask

  // A commit while a maintenance operation runs must be refused
  task automatic rc_refuse_busy();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] v;
    bit err;
    bit accepted;
    int unsigned took;
    int op;
    int s;
    rc_random_config(masks, pinned, 30);
    rc_write_shadow(masks, pinned, rc_shadow_win, rc_shadow_win_en);

    // A range operation once a phase, else a set-way operation, mostly on a crowded set whose
    // lines have holders to recall
    op = MNT_CLEAN + rnd(3);
    s  = rnd(4);
    if (rc_range_busy) begin
      addr_t x;
      x = all_lines[rnd(all_lines.size())];
      if (rc_trace) $display("[%0d] range operation %0d from page %h", cycle, op, page_of(x));
      mnt_start(op, 1, 0, 0, 0, page_of(x), page_of(x) + rnd(2), err);
      rc_range_busy = 0;
    end else begin
      int slice;
      int set;
      int way;
      if (rnd(4) == 0) begin
        slice = rnd(P_SLICES);
        set   = rnd(RC_FRESH_SET);
      end else begin
        slice = s % P_SLICES;
        set   = 3 + 7 * s;
      end
      way = rnd(P_WAYS);
      if (rc_trace)
        $display("[%0d] set-way operation %0d on slice %0d set %0d way %0d", cycle, op, slice, set,
                 way);
      mnt_start(op, 0, slice, set, way, 0, 0, err);
    end
    check(!err, "maintenance operation under traffic refused");
    if (err) return;

    // BUSY is set from the cycle after the START, so a COMMIT written in that cycle is refused
    rc_go(0, "commit in the cycle after a maintenance START", accepted, 1);
    if (!accepted) rc_refused[RC_BUSY]++;

    // Try again while BUSY has not cleared since the START, which it has not while it still
    // reads set after the commit
    apb_read(REG_MNT_STATUS, v, err);
    while (v[MNT_ST_BUSY] && !accepted) begin
      tick(rnd(400));
      rc_go(-1, "commit during a maintenance operation", accepted, 1);
      apb_read(REG_MNT_STATUS, v, err);
      if (v[MNT_ST_BUSY]) begin
        check(!accepted, "commit accepted while MNT_STATUS.BUSY was set");
        if (!accepted) rc_refused[RC_BUSY]++;
      end else if (!accepted) begin
        rc_busy_unknown++;
      end
    end
    mnt_wait(100000, took);
    apb_read(REG_MNT_STATUS, v, err);
    check(v[MNT_ST_DONE] && !v[MNT_ST_ERROR], $sformatf(
          "set-way operation %0d: MNT_STATUS reads %h at the end", op, v));
    apb_write(REG_MNT_STATUS, 32'h6, err);
  endtask

  // Send two misses to a fresh set, then commit a mask that takes every way of the old one
  // away from their partition
  task automatic rc_race(int slot);
    bit [15:0] masks[8];
    bit [15:0] free_ways;
    addr_t a;
    addr_t b;
    int set;
    int slice;
    int c;
    longint unsigned t0;
    free_ways = RC_WAYS & ~rc_mask[RC_RACE_PART] & ~rc_pinned;
    if (free_ways == 0) return;
    rc_fresh_set(set, slice);
    a = rc_new_line(set, slice, 0, RC_RACE_PART);
    b = rc_new_line(set, slice, 1, RC_RACE_PART);
    c = RC_RACE_CORES[slot];
    rc_race_busy[slot] = 1;
    l2_req(c, REQ_READ_SHARED, a, rnd(2), RC_RACE_PART);
    l2_req(c, REQ_READ_UNIQUE, b, rnd(2), RC_RACE_PART);

    // Commit once a read is on its way to memory, when its way is fixed
    t0 = cycle;
    while (!ar_cycle.exists(a) && !ar_cycle.exists(b) && cycle - t0 < 500) tick();
    tick(rnd(6));
    masks = rc_mask;
    masks[RC_RACE_PART] = rc_one_way(free_ways) | (16'(rng.next()) & free_ways);
    rc_commit(masks, rc_pinned, "commit removing the ways of outstanding fills");
    rc_races++;
    fork
      rc_race_check(slot, a, b, rc_commit_start, rc_commit_end);
    join_none
  endtask

  // Both lines must be installed and hit, wherever their fills were headed
  task automatic rc_race_check(int slot, addr_t a, addr_t b, longint unsigned commit_start,
                               longint unsigned commit_end);
    l2_done_t d;
    addr_t lines[2];
    longint unsigned beats[4];
    bit inflight;
    int c;
    c = RC_RACE_CORES[slot];
    lines = '{a, b};
    inflight = 0;
    for (int i = 0; i < 2; i++) begin
      l2_wait(c, d, 5000);
      expect_rsp(d, RSP_DATA, -1, $sformatf("miss to line %h across the commit", d.line));
    end
    foreach (lines[i]) begin
      addr_t x;
      x = lines[i];
      if (ar_cycle.exists(x) && ar_cycle[x] < commit_start && r_beat_cycle.exists(x * 2)
          && r_beat_cycle.exists(x * 2 + 1) && r_beat_cycle[x*2] > commit_end
          && r_beat_cycle[x*2+1] > commit_end)
        inflight = 1;
    end
    if (inflight) rc_race_inflight++;
    l2_req(c, REQ_EVICT, a, 0, RC_RACE_PART);
    l2_req(c, REQ_EVICT, b, 0, RC_RACE_PART);
    l2_wait(c, d, 5000);
    l2_wait(c, d, 5000);
    foreach (lines[i]) begin
      beats[2*i]   = r_beat_cycle.exists(lines[i] * 2) ? r_beat_cycle[lines[i]*2] : 0;
      beats[2*i+1] = r_beat_cycle.exists(lines[i] * 2 + 1) ? r_beat_cycle[lines[i]*2+1] : 0;
      l2_req(c, REQ_READ_SHARED, lines[i], rnd(2), RC_RACE_PART);
    end
    for (int i = 0; i < 2; i++) begin
      l2_wait(c, d, 5000);
      expect_rsp(d, RSP_DATA, -1, $sformatf("read of line %h after its fill", d.line));
    end
    foreach (lines[i]) begin
      check(r_beat_cycle[lines[i]*2] == beats[2*i] && r_beat_cycle[lines[i]*2+1] == beats[2*i+1],
            $sformatf("line %h filled across a commit missed when read again", lines[i]));
      l2_req(c, REQ_EVICT, lines[i], 0, RC_RACE_PART);
    end
    l2_wait(c, d, 5000);
    l2_wait(c, d, 5000);
    rc_race_busy[slot] = 0;
  endtask

  // A pinned stash line is granted S, turns ordinary when its way is unpinned, and is then
  // evicted by a core miss whose mask holds only that way
  task automatic rc_unpin_episode();
    bit [15:0] masks[8];
    bit [15:0] way;
    bit [15:0] pinned;
    addr_t a;
    addr_t b;
    int set;
    int slice;
    int unsigned writes;
    isl_stash_txn t;
    l2_done_t d;
    longint unsigned t0;
    rc_fresh_set(set, slice);
    a = rc_new_line(set, slice, 0, RC_PIN_PART);
    b = rc_new_line(set, slice, 1, RC_PIN_PART);
    way = rc_one_way(RC_WAYS);
    rc_unpin_runs++;

    // Pin one way and stash A into it
    masks = rc_mask;
    rc_fix_masks(masks, way);
    rc_commit(masks, way, "commit pinning one way");
    rc_wait_adopted("pinning one way");
    t = full_stash(a, 1, rnd(16), 1);
    t.user[3:1] = 3'(RC_PIN_PART);
    stash_q.push_back(t);
    wait_stash(t);
    l2_op(5, REQ_READ_SHARED, a, d, rnd(2), RC_PIN_PART);
    expect_rsp(d, RSP_DATA, GNT_S, $sformatf("ReadShared hit on pinned line %h", a));
    l2_op(5, REQ_EVICT, a, d, 0, RC_PIN_PART);

    // Unpin it and give partition 6 that way alone
    pinned = rc_pinned & ~way;
    if (rnd(2)) pinned = 16'h0;
    masks = rc_mask;
    masks[RC_PIN_PART] = way;
    rc_fix_masks(masks, pinned);
    rc_commit(masks, pinned, "commit unpinning a stash line");
    rc_wait_adopted("unpinning");
    l2_op(5, REQ_READ_SHARED, a, d, rnd(2), RC_PIN_PART);
    expect_rsp(d, RSP_DATA, GNT_E, $sformatf("ReadShared hit on unpinned line %h", a));
    l2_op(5, REQ_EVICT, a, d, 0, RC_PIN_PART);

    // A miss of partition 6 in the set can only take that way
    writes = mem_line_writes.exists(a) ? mem_line_writes[a] : 0;
    l2_op(5, REQ_READ_SHARED, b, d, rnd(2), RC_PIN_PART);
    expect_rsp(d, RSP_DATA, -1, $sformatf("miss to line %h beside an unpinned line", b));
    l2_op(5, REQ_EVICT, b, d, 0, RC_PIN_PART);
    t0 = cycle;
    while ((mem_line_writes.exists(a) ? mem_line_writes[a] : 0) == writes && cycle - t0 < 1000)
      tick();
    check((mem_line_writes.exists(a) ? mem_line_writes[a] : 0) == writes + 1, $sformatf(
          "unpinned stash line %h not written back when a core miss took its way", a));
  endtask

  // Software that commits under traffic, one step at a time
  task automatic rc_software();
    bit first;
    rc_sw_running = 1;
    first = 1;
    while (rc_traffic) begin
      int r;
      int slot;
      tick(rnd(12));
      if (!rc_traffic) break;

      // Limits run in the first half of each phase, opened by a run of low limits
      if (!rc_bw_allowed && rc_bw_any(rc_shadow_bw)) begin
        rc_bw_off("halfway through the phase");
        continue;
      end
      if (first) begin
        first = 0;
        rc_bw_episode();
        continue;
      end
      r = rnd(100);
      slot = rnd(3);
      if (r < 4) rc_refuse_unpinned();
      else if (r < 8) rc_refuse_window_move();
      else if (r < 12) rc_refuse_busy();
      else if (r < 14) rc_unpin_episode();
      else if (r < 24 && !rc_race_busy[slot]) rc_race(slot);
      else if (r < 26) rc_refuse_bw();
      else if (r < 27 && rc_bw_allowed) rc_bw_episode();
      else if (r < 28 && pf_churn) rc_refuse_pf();
      else rc_random_commit();
    end
    rc_sw_running = 0;
  endtask

  // Packet engine on the stash pool, both lines of a burst in one partition
  task automatic rc_stash_generator();
    isl_rng srng;
    srng = new(rng_seed(410));
    while (stash_gen_on) begin
      if (stash_q.size() < 4 && stash_outstanding < 24) begin
        int k;
        k = 2 * int'(srng.next() % (ro_pool.size() / 2));
        if (!stash_busy.exists(ro_pool[k]) && !stash_busy.exists(ro_pool[k+1])) begin
          isl_stash_txn t;
          t = random_stash(srng, ro_pool[k], 2, 1);
          t.user[3:1] = 3'(fixed_part[ro_pool[k]]);
          hint_random(t);
          foreach (t.lines[i]) stash_busy[t.lines[i]] = 1;
          stash_q.push_back(t);
        end
      end
      tick();
    end
  endtask

  // Read every line the traffic can touch through the probe way, with every fill failing on
  // its first beat. A hit returns data, and a miss installs nothing and evicts nothing.
  task automatic rc_census(string when);
    bit [15:0] masks[8];
    bit [31:0] v;
    bit err;
    int unsigned occ[8];
    int unsigned want[8];
    int unsigned sent[MAX_CORES];
    bit hit[addr_t];
    int unsigned resident;
    int unsigned took;
    l2_done_t d;
    rc_censuses++;
    $display("[%0d] census %s: %0d lines", cycle, when, rc_lines.size());
    flush_all();
    mnt_wait(100000, took);

    // Let victim writes finish, so that no read is served from a writeback entry
    tick(500);
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_OCC0 + 12'(4 * p), v, err);
      occ[p] = v[17:0];
    end
    foreach (masks[p]) masks[p] = RC_PROBE_WAY;

    // Turn prefetching off, because the census reads would otherwise fetch lines ahead
    if (pf_churn) pf_write_shadow(2'b00, PF_DIST_RESET, 0, 0, 0, 0);
    rc_commit(masks, 16'h0, "census commit");
    rc_wait_adopted("census");
    foreach (rc_lines[i]) begin
      mem_inj_t inj;
      inj.line = rc_lines[i];
      inj.r_beat = 0;
      inj.resp = AXI_RESP_DECERR;
      mem_inj_q.push_back(inj);
      l2_req(i % C, REQ_READ_SHARED, rc_lines[i], rnd(2), fixed_part[rc_lines[i]]);
      sent[i%C]++;
    end
    for (int c = 0; c < C; c++)
    for (int n = 0; n < sent[c]; n++) begin
      l2_wait(c, d, 20000);
      check(d.rsp == RSP_DATA || d.rsp == RSP_ERROR, $sformatf(
            "census read of line %h answered %0d", d.line, d.rsp));
      hit[d.line] = (d.rsp == RSP_DATA);
    end
    foreach (rc_lines[i])
    if (hit.exists(rc_lines[i]) && hit[rc_lines[i]])
      l2_req(i % C, REQ_EVICT, rc_lines[i], 0, fixed_part[rc_lines[i]]);
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();

    // Every miss read memory and no hit did
    resident = 0;
    foreach (rc_lines[i]) begin
      addr_t x;
      bit read_memory;
      x = rc_lines[i];
      read_memory = 1;
      foreach (mem_inj_q[k]) if (mem_inj_q[k].line == x) read_memory = 0;
      check(hit.exists(x) && hit[x] == !read_memory, $sformatf(
            "census line %h: %s but %s memory", x, hit[x] ? "hit" : "missed",
            read_memory ? "read" : "did not read"));
      if (hit[x]) begin
        want[fixed_part[x]]++;
        resident++;
      end
    end
    mem_inj_q.delete();

    // The reads change nothing, so OCC reads the same afterwards
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_OCC0 + 12'(4 * p), v, err);
      check(occ[p] == want[p], $sformatf(
            "census %s: OCC[%0d] read %0d, partition holds %0d lines", when, p, occ[p], want[p]));
      check(v[17:0] == occ[p], $sformatf(
            "census %s: OCC[%0d] read %0d and then %0d", when, p, occ[p], v[17:0]));
    end
    $display("[%0d] census %s: %0d of %0d lines resident, OCC %0d %0d %0d %0d %0d %0d %0d %0d",
             cycle, when, resident, rc_lines.size(), occ[0], occ[1], occ[2], occ[3], occ[4],
             occ[5], occ[6], occ[7]);

    // Only the census fills reported errors
    apb_read(REG_ERR_STATUS, v, err);
    check(v[5:0] == ((resident < rc_lines.size()) ? 6'(1 << ERR_MEM_READ) : 6'h0), $sformatf(
          "census %s: ERR_STATUS reads %h", when, v));
    apb_write(REG_ERR_STATUS, v, err);
  endtask

  // Traffic with commits for a number of cycles, then drain
  task automatic rc_phase(int unsigned cycles, bit with_range);
    int unsigned took;
    rc_traffic    = 1;
    rc_range_busy = with_range;
    rc_bw_allowed = 1;
    stash_gen_on  = 1;
    fork
      rc_stash_generator();
      rc_software();
    join_none
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    for (int unsigned t = 0; t < cycles; t += 1000) begin
      tick(1000);
      if (t + 1000 >= cycles / 2) rc_bw_allowed = 0;
      $display("[%0d] %0d requests done, %0d stashes done, %0d commits accepted, %0d checks passed",
               cycle, l2_completed, stash_done_count, rc_accepted, pass_count);
    end
    rc_traffic   = 0;
    stash_gen_on = 0;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    tick(2);
    while (rc_sw_running || rc_race_busy != 0) tick();
    rc_bw_off("before the drain");
    wait_quiet();
    mnt_wait(100000, took);
  endtask

  // Occupancy must read zero in every partition after an INVALIDATE of all memory
  task automatic rc_invalidate_all(string when);
    bit [31:0] v;
    bit err;
    mnt_run(MNT_INVALIDATE, 1, 0, 0, 0, 0, ALL_PAGES, $sformatf("range INVALIDATE %s", when));
    tick(10);
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_OCC0 + 12'(4 * p), v, err);
      check(!err && v[17:0] == 0, $sformatf(
            "OCC[%0d] reads %0d after INVALIDATE of all memory %s", p, v[17:0], when));
    end
  endtask

  task automatic test_reconf_stress();
    bit [15:0] masks[8];
    bit [15:0] pinned;
    bit [31:0] win[4];
    bit [31:0] v;
    bit err;
    bit accepted;
    int unsigned took;
    int unsigned phases;

    if (P_WAYS != 16) begin
      fail("the census needs 16 ways, way 15 being kept out of every mask");
      return;
    end


    // Pools as the random test has them, each line with one partition of its own
    core_pool.delete();
    ro_pool.delete();
    for (int s = 0; s < 4; s++)
    for (int n = 0; n < P_WAYS + 4; n++) core_pool.push_back(line_in_set(3 + 7 * s, s % P_SLICES, n));
    for (int i = 0; i < 64; i++) core_pool.push_back(line_in_set(32 + i, i % P_SLICES, 0));
    for (int i = 0; i < 32; i++) ro_pool.push_back(addr_t'(64'h80000 + i));
    foreach (core_pool[i]) begin
      fixed_part[core_pool[i]] = rnd(RC_RACE_PART);
      rc_lines.push_back(core_pool[i]);
    end
    foreach (ro_pool[i]) begin
      fixed_part[ro_pool[i]] = fixed_part.exists(ro_pool[i^1]) ? fixed_part[ro_pool[i^1]] : rnd(
          RC_RACE_PART);
      rc_lines.push_back(ro_pool[i]);
    end
    all_lines = rc_lines;

    // Prefetch regions cover only the ring, whose lines share one partition so that the census
    // knows the partition of every prefetched line
    pf_traffic_start(2, 20, '{});
    foreach (seq_pool[i]) begin
      fixed_part[seq_pool[i]] = RC_PF_PART;
      rc_lines.push_back(seq_pool[i]);
    end
    if (rc_trace) foreach (rc_lines[i]) $display("line %h partition %0d", rc_lines[i], fixed_part[rc_lines[i]]);
    mem_ready_pct   = 70;
    stash_ready_pct = 80;
    stash_w_gap_pct = 20;
    stash_w_early   = 1;
    l2_wdat_delay   = 12;
    l2_credit_delay = 20;

    // Start from an empty cache and the reset registers
    rc_invalidate_all("at the start");
    apb_read(REG_COMMIT, v, err);
    rc_gen = v[7:0];
    for (int sl = 0; sl < P_SLICES; sl++) rc_slice_gen[sl] = rc_gen;
    foreach (rc_mask[p]) rc_mask[p] = 16'hFFFF;
    rc_shadow_mask = rc_mask;
    rc_check_registers("after reset");
    hint_start(25);

    // Open window 1 over a page no traffic uses, with the first masks
    rc_random_config(masks, pinned, 100);
    masks[RC_RACE_PART] = rc_one_way(RC_WAYS & ~pinned) | (16'(rng.next()) & RC_WAYS);
    win = '{32'h0, 32'h0, RC_WIN_PAGE, RC_WIN_PAGE};
    rc_write_shadow(masks, pinned, win, 2'b10);
    rc_go(1, "commit opening window 1", accepted);
    wait_window(1, WIN_OPEN, 30000, took);
    $display("[%0d] window 1 open after %0d cycles", cycle, took);

    // Traffic in phases, each followed by an occupancy census
    phases = 4;
    for (int ph = 0; ph < phases; ph++) begin
      $display("[%0d] phase %0d of %0d", cycle, ph + 1, phases);
      rc_phase(run_cycles / phases, ph == 1);
      rc_census($sformatf("after phase %0d", ph + 1));
      rc_random_config(masks, pinned, 100);
      rc_commit(masks, pinned, "commit after the census");
    end

    pf_traffic_stop("reconfiguration traffic");
    hint_check("reconfiguration traffic");

    // Close the window, then compare all memory and empty the cache
    rc_write_shadow(rc_shadow_mask, rc_shadow_pinned, rc_shadow_win, 2'b00);
    rc_go(1, "commit closing window 1", accepted);
    wait_window(1, WIN_CLOSED, 30000, took);
    final_memory_check();
    rc_invalidate_all("at the end");

    $display("[%0d] %0d commits accepted, %0d of them under traffic", cycle, rc_accepted,
             rc_accepted_live);
    $display("[%0d] refused: %0d without an unpinned way, %0d moving the enabled window, %0d busy",
             cycle, rc_refused[RC_NO_UNPINNED], rc_refused[RC_WINDOW_MOVE], rc_refused[RC_BUSY]);
    $display("[%0d] %0d commits written at once after another, %0d of all while PENDING was read",
             cycle, rc_doubles, rc_pending_commits);
    $display("[%0d] %0d commits shrank a partition to one way, %0d unpinned ways", cycle, rc_shrinks,
             rc_unpins);
    $display("[%0d] %0d fill races, %0d with a fill in flight at the commit, %0d unpin runs, %0d censuses",
             cycle, rc_races, rc_race_inflight, rc_unpin_runs, rc_censuses);
    $display("[%0d] %0d limits refused, %0d runs of RATE 1 or 2, a hold seen in %0d of them", cycle,
             rc_refused[RC_BW_RANGE], rc_bw_episodes, rc_bw_held);
    $display("[%0d] limits committed with RATE 1 %0d, RATE 2048 %0d, BURST 4 %0d, BURST 255 %0d",
             cycle, rc_bw_ends[0], rc_bw_ends[1], rc_bw_ends[2], rc_bw_ends[3]);
    if (rc_busy_unknown != 0)
      $display("[%0d] %0d refused commits beside a set-way operation found it finished after", cycle,
               rc_busy_unknown);
    check(rc_accepted_live >= 200, $sformatf(
          "only %0d commits accepted under traffic, at least 200 wanted", rc_accepted_live));
    check(rc_race_inflight != 0 && rc_unpin_runs != 0 && rc_shrinks != 0 && rc_unpins != 0,
          "a kind of commit was never made");
    check(rc_refused[RC_NO_UNPINNED] != 0 && rc_refused[RC_WINDOW_MOVE] != 0
          && rc_refused[RC_BUSY] != 0 && rc_refused[RC_BW_RANGE] != 0,
          "a kind of refused commit was never tried");
    check(rc_bw_held != 0, "no run of low limits was seen holding reads");
  endtask

  // Print the port traffic of the watched set
  localparam int RC_LINE_W = P_PA - 6;

  function automatic bit rc_watched(addr_t x);
    return rc_watch_set >= 0 && set_of(x) == rc_watch_set && slice_of(x) == rc_watch_slice;
  endfunction

  task automatic rc_watch_ports();
    forever begin
      @(posedge clk);
      for (int c = 0; c < C; c++) begin
        addr_t x;
        int tx;
        x  = addr_t'(isl_llc_tb.req_addr[c*RC_LINE_W+:RC_LINE_W]);
        tx = c * 16 + int'(isl_llc_tb.req_txid[c*TXID_W+:TXID_W]);
        if (isl_llc_tb.req_valid[c] && rc_watched(x)) begin
          rc_watch_tx[tx] = 1;
          $display("[%0d] watch: core %0d request %0d line %h txid %0d partition %0d", cycle, c,
                   isl_llc_tb.req_op[c*REQ_OP_W+:REQ_OP_W], x, tx % 16,
                   isl_llc_tb.req_part[c*PART_W+:PART_W]);
        end
        x = addr_t'(isl_llc_tb.snp_addr[c*RC_LINE_W+:RC_LINE_W]);
        if (isl_llc_tb.snp_valid[c] && rc_watched(x))
          $display("[%0d] watch: core %0d snoop %0d line %h", cycle, c,
                   isl_llc_tb.snp_op[c*SNP_OP_W+:SNP_OP_W], x);
        tx = c * 16 + int'(isl_llc_tb.rdat_txid[c*TXID_W+:TXID_W]);
        if (isl_llc_tb.rdat_valid[c] && isl_llc_tb.rdat_last[c] && rc_watch_tx.exists(tx)) begin
          rc_watch_tx.delete(tx);
          $display("[%0d] watch: core %0d response %0d txid %0d", cycle, c,
                   isl_llc_tb.rdat_op[c*RSP_OP_W+:RSP_OP_W], tx % 16);
        end
      end
      if (isl_llc_tb.m_arvalid[rc_watch_slice] && isl_llc_tb.m_arready[rc_watch_slice]
          && rc_watched(addr_t'(isl_llc_tb.m_araddr[rc_watch_slice*P_PA+:P_PA]) >> 6))
        $display("[%0d] watch: AR line %h", cycle,
                 addr_t'(isl_llc_tb.m_araddr[rc_watch_slice*P_PA+:P_PA]) >> 6);
      if (isl_llc_tb.m_awvalid[rc_watch_slice] && isl_llc_tb.m_awready[rc_watch_slice]
          && rc_watched(addr_t'(isl_llc_tb.m_awaddr[rc_watch_slice*P_PA+:P_PA]) >> 6))
        $display("[%0d] watch: AW line %h", cycle,
                 addr_t'(isl_llc_tb.m_awaddr[rc_watch_slice*P_PA+:P_PA]) >> 6);
    end
  endtask

  // Send three misses of a partition shrunk to one way to one set. Each must evict the line
  // before it, whose grant may still wait for its CompAck.
  task automatic test_reconf_one_way();
    l2_done_t d;
    int unsigned answered;
    int unsigned rounds;
    bit [15:0] masks[8];
    foreach (masks[p]) masks[p] = 16'hFFFF;
    masks[1] = 16'h0001;
    commit_masks(masks, 16'h0000);
    rounds = 12;
    answered = 0;
    for (int i = 0; i < rounds; i++) begin
      addr_t x[3];
      int set;
      int slice;
      rc_fresh_set(set, slice);
      foreach (x[k]) x[k] = line_in_set(set, slice, k);
      $display("[%0d] lines %h %h %h of partition 1 to set %0d of slice %0d, gap %0d", cycle, x[0],
               x[1], x[2], set, slice, i % 4);
      l2_op(0, REQ_READ_SHARED, x[0], d, 0, 1);
      expect_rsp(d, RSP_DATA, -1, "first miss");
      l2_req(1, REQ_READ_SHARED, x[1], i % 2, 1);
      tick(i % 4);
      l2_req(2, REQ_READ_SHARED, x[2], (i / 2) % 2, 1);
      for (int c = 1; c <= 2; c++) begin
        l2_wait(c, d, 3000);
        expect_rsp(d, RSP_DATA, -1, $sformatf("miss %0d waiting for the only way", c + 1));
        if (d.rsp == RSP_DATA) answered++;
      end
      for (int c = 0; c <= 2; c++) l2_req(c, REQ_EVICT, x[c], 0, 1);
      wait_quiet(20000);
      for (int c = 0; c < C; c++) l2_done_q[c].delete();
    end
    $display("[%0d] %0d of %0d waiting misses answered", cycle, answered, 2 * rounds);
    foreach (masks[p]) masks[p] = 16'hFFFF;
    commit_masks(masks, 16'h0000);
  endtask

  // Read the trace and watch options
  task automatic reconf_options();
    // List every accepted commit with +reconf_trace, and the ports of one set with
    // +reconf_watch=SET and +reconf_slice=SLICE
    rc_trace = $test$plusargs("reconf_trace");
    if ($value$plusargs("reconf_watch=%d", rc_watch_set)) begin
      void'($value$plusargs("reconf_slice=%d", rc_watch_slice));
      fork
        rc_watch_ports();
      join_none
    end
  endtask

  `ISL_TEST("reconf_stress", begin reconf_options(); test_reconf_stress(); end)
  `ISL_TEST("reconf_one_way", begin reconf_options(); test_reconf_one_way(); end)

`endif
