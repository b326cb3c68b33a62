// Stream prefetcher tests

  localparam bit [31:0] PF_PAGE = 32'h5000;
  localparam bit [31:0] PF_PAGE_MASK = 32'((64'd1 << (P_PA - 12)) - 1);

  // Counter offsets in the order of pf_count_t
  localparam bit [11:0] PF_COUNTER_REGS[4] = '{
      REG_PF_ISSUED, REG_PF_DROPPED, REG_PF_READS, REG_PF_LATE
  };

  typedef struct {
    longint unsigned issued;
    longint unsigned dropped;
    longint unsigned reads;
    longint unsigned late;
  } pf_count_t;

  function automatic bit [31:0] pf_ctrl(bit [1:0] en, int distance);
    return (32'(distance & 63) << PF_CTRL_DIST_LSB) | (32'(en) << PF_CTRL_EN_LSB);
  endfunction

  function automatic addr_t pf_line(bit [31:0] page, int i);
    return (addr_t'(page) << 6) + addr_t'(i);
  endfunction

  // Lines handed out as prefetch targets, with their two training lines and the line after
  bit pf_used[addr_t];

  // Sets that a test has taken in each slice, by slice times P_SETS plus set
  bit pf_sets_taken[int unsigned];

  function automatic int unsigned pf_set_key(addr_t x);
    return slice_of(x) * P_SETS + set_of(x);
  endfunction

  function automatic void pf_take_set(addr_t x);
    pf_sets_taken[pf_set_key(x)] = 1;
  endfunction

  // A set of a slice that no line of the test has taken, taken now
  function automatic int unsigned pf_fresh_set(int slice);
    for (int unsigned s = 0; s < P_SETS; s++)
    if (!pf_sets_taken.exists(slice * P_SETS + s)) begin
      pf_sets_taken[slice*P_SETS+s] = 1;
      return s;
    end
    $fatal(1, "no fresh set left in slice %0d", slice);
    return 0;
  endfunction

  // A fresh line of a page homed by a slice whose two lines before it are homed elsewhere, so
  // that a stream trained on those two reaches it without touching the slice. The line after
  // it is kept out of later use, because a core that reads the target expects that line next.
  // With fresh_sets the target and its two training lines also lie in sets that no other line
  // of the test has taken, which matters once the region's pages wrap around a small cache.
  function automatic addr_t pf_target(bit [31:0] page, int slice, bit fresh_sets = 0);
    addr_t x;
    if (!pf_find_target(page, slice, fresh_sets, x))
      $fatal(1, "no fresh line of page %h in slice %0d", page, slice);
    return x;
  endfunction

  function automatic bit pf_find_target(bit [31:0] page, int slice, bit fresh_sets,
                                        output addr_t x);
    for (int i = 2; i < 63; i++) begin
      x = pf_line(page, i);
      if (slice_of(x) != slice || slice_of(x - 1) == slice || slice_of(x - 2) == slice) continue;
      if (pf_used.exists(x - 2) || pf_used.exists(x - 1) || pf_used.exists(x)
          || pf_used.exists(x + 1))
        continue;
      if (fresh_sets && (pf_sets_taken.exists(pf_set_key(x - 2))
          || pf_sets_taken.exists(pf_set_key(x - 1)) || pf_sets_taken.exists(pf_set_key(x))))
        continue;
      for (addr_t k = x - 2; k <= x + 1; k++) pf_used[k] = 1;
      if (fresh_sets) for (addr_t k = x - 2; k <= x; k++) pf_take_set(k);
      return 1;
    end
    x = 0;
    return 0;
  endfunction

  // A target in fresh sets on the first page from first_page to last_page that has one
  function automatic addr_t pf_fresh_target(bit [31:0] first_page, bit [31:0] last_page,
                                            int slice);
    addr_t x;
    for (bit [31:0] page = first_page; page <= last_page; page++)
      if (pf_find_target(page, slice, 1, x)) return x;
    $fatal(1, "no fresh line of pages %h to %h in slice %0d", first_page, last_page, slice);
    return 0;
  endfunction

  // Reads of a line at the memory ports since a cycle
  function automatic int pf_reads_of(addr_t x, longint unsigned from);
    int n;
    n = 0;
    foreach (mem_addr_log[i])
    if (!mem_addr_log[i].write && mem_addr_log[i].line == x && mem_addr_log[i].at >= from) n++;
    return n;
  endfunction

  task automatic pf_counters(output pf_count_t v);
    bit [31:0] r[4];
    foreach (r[k]) bw_reg_read(PF_COUNTER_REGS[k], r[k]);
    v = '{issued: r[0], dropped: r[1], reads: r[2], late: r[3]};
  endtask

  // Wait until every prefetch issued has been dropped or has read memory, and the counters
  // hold still over 20 cycles
  task automatic pf_balance(string when, output pf_count_t v, input int limit = 5000);
    pf_count_t again;
    longint unsigned t0;
    bit ok;
    t0 = cycle;
    do begin
      pf_counters(v);
      tick(20);
      pf_counters(again);
      ok = (v == again) && (v.issued == v.dropped + v.reads);
    end while (!ok && cycle - t0 < limit);
    $display("[%0d] %s: PF_ISSUED %0d, PF_DROPPED %0d, PF_READS %0d, PF_LATE %0d", cycle, when,
             v.issued, v.dropped, v.reads, v.late);
    check(ok, $sformatf(
          "%s: PF_ISSUED %0d is not PF_DROPPED %0d plus PF_READS %0d after %0d cycles", when,
          v.issued, v.dropped, v.reads, cycle - t0));
    check(v.reads >= pf_reads_seen, $sformatf(
          "%s: PF_READS %0d, but %0d reads with no demand behind them reached memory", when,
          v.reads, pf_reads_seen));
    if (ok) pf_settled();
  endtask

  // Clear the counters once nothing is in flight
  task automatic pf_clear();
    pf_count_t v;
    pf_balance("before clearing the counters", v);
    foreach (PF_COUNTER_REGS[k]) bw_reg_write(PF_COUNTER_REGS[k], 32'h0);
  endtask

  // Check the counters moved by the given amounts since a reading, once balanced
  task automatic pf_expect(string what, pf_count_t from, int issued, int dropped, int reads,
                           int late = -1);
    pf_count_t v;
    pf_balance(what, v);
    check(v.issued - from.issued == issued && v.dropped - from.dropped == dropped
          && v.reads - from.reads == reads && (late < 0 || v.late - from.late == late), $sformatf(
          "%s: counters moved by issued %0d, dropped %0d, reads %0d, late %0d; expected %0d %0d %0d %0d",
          what, v.issued - from.issued, v.dropped - from.dropped, v.reads - from.reads,
          v.late - from.late, issued, dropped, reads, late));
  endtask

  // Write and commit the prefetch settings
  task automatic pf_settings(bit [1:0] en, int distance, bit [31:0] base0, bit [31:0] limit0,
                             bit [31:0] base1 = 0, bit [31:0] limit1 = 0);
    bw_reg_write(REG_SHADOW_PF0_BASE, base0);
    bw_reg_write(REG_SHADOW_PF0_LIMIT, limit0);
    bw_reg_write(REG_SHADOW_PF1_BASE, base1);
    bw_reg_write(REG_SHADOW_PF1_LIMIT, limit1);
    bw_reg_write(REG_SHADOW_PF_CTRL, pf_ctrl(en, distance));
    bw_commit($sformatf("of prefetch enables %b, DISTANCE %0d", en, distance));
  endtask

  task automatic pf_off();
    pf_settings(2'b00, PF_DIST_RESET, 0, 0);
  endtask

  // Start a test with the address log on, nothing enabled and cleared counters
  task automatic pf_begin();
    wait_quiet();
    mem_addr_log.delete();
    mem_addr_log_on = 1;
    pf_off();
    pf_clear();
  endtask

  task automatic pf_end();
    pf_off();
    mem_lat_min = 20;
    mem_lat_max = 80;
    mem_interleave = 1;
    mem_ready_pct = 80;
    for (int sl = 0; sl < MAX_SLICES; sl++) mem_pause[sl] = 0;
    flush_all();
    final_memory_check();
  endtask

  // Read two lines of a region in turn, so that the core's stream goes live expecting the next.
  // With wait_last clear the second read is only sent and pf_train_end collects it later. Use
  // this to act on a prefetch fill while it is outstanding, because the prefetch is issued when
  // the second read reaches the crossbar and its fill can install before that read returns.
  task automatic pf_train(int c, addr_t first, int part = 0, bit keep = 0, bit wait_last = 1);
    l2_done_t d;
    l2_op(c, REQ_READ_SHARED, first, d, 0, part);
    expect_rsp(d, RSP_DATA, -1, $sformatf("training read of line %h", first));
    if (!keep) l2_op(c, REQ_EVICT, first, d, 0, part);
    l2_req(c, REQ_READ_SHARED, first + 1, 0, part);
    if (wait_last) pf_train_end(c, first + 1, part, keep);
  endtask

  // Collect the second training read and drop its line unless kept
  task automatic pf_train_end(int c, addr_t last, int part = 0, bit keep = 0);
    l2_done_t d;
    bw_wait_line(c, last, d);
    expect_rsp(d, RSP_DATA, -1, $sformatf("training read of line %h", last));
    if (!keep) l2_op(c, REQ_EVICT, last, d, 0, part);
  endtask

  // Wait for the first read of a line at a memory port since a cycle
  task automatic pf_wait_read(addr_t x, longint unsigned from, int limit, output bit seen);
    longint unsigned t0;
    t0 = cycle;
    while (pf_reads_of(x, from) == 0 && cycle - t0 < limit) tick();
    seen = pf_reads_of(x, from) != 0;
    check(seen, $sformatf("no prefetch of line %h reached memory within %0d cycles", x, limit));
  endtask

  // Register access, reset values, COMMIT refusals and counter clearing
  task automatic pf_registers();
    bit [31:0] v;
    bit [31:0] gen;
    bit err;
    pf_count_t c;

    $display("[%0d] prefetch registers after reset", cycle);
    for (int a = 12'h468; a < 12'h500; a += 4) begin
      bit known;
      bit [31:0] want;
      known = 1;
      want  = 0;
      if (a == REG_SHADOW_PF_CTRL || a == REG_PF_CTRL) want = PF_CTRL_RESET;
      else if (!((a >= REG_SHADOW_PF0_BASE && a <= REG_SHADOW_PF_CTRL)
                 || (a >= REG_PF0_BASE && a <= REG_PF_CTRL) || (a >= REG_PF_ISSUED && a <= REG_PF_LATE)))
        known = 0;
      apb_read(12'(a), v, err);
      if (!known) check(err, $sformatf("read of %h, which has no register, not refused", a));
      else
        check(!err && v == want, $sformatf(
              "register %h reads %h (error %0d) after reset, expected %h", a, v, err, want));
    end

    $display("[%0d] prefetch fields, byte strobes and read-only copies", cycle);
    for (int k = 0; k < PF_SETTINGS; k++) begin
      bit [11:0] a;
      a = REG_SHADOW_PF0_BASE + 12'(4 * k);
      bw_reg_write(a, 32'hFFFF_FFFF);
      bw_reg_read(a, v);
      check(v == pf_field_mask(k), $sformatf(
            "shadow prefetch register %h reads %h after writing all ones", a, v));
      bw_reg_write(a, 32'h0);
    end
    apb_access(1'b1, REG_SHADOW_PF_CTRL, 32'h0000_0503, v, err, 4'b0010);
    check(!err, "byte write of SHADOW_PF_CTRL refused");
    bw_reg_read(REG_SHADOW_PF_CTRL, v);
    check(v == 32'h0000_0500, $sformatf("SHADOW_PF_CTRL reads %h after a write of byte 1", v));
    apb_access(1'b1, REG_SHADOW_PF0_LIMIT, 32'h1234_5678, v, err, 4'b0101);
    bw_reg_read(REG_SHADOW_PF0_LIMIT, v);
    check(v == (32'h0034_0078 & PF_PAGE_MASK), $sformatf(
          "SHADOW_PF0_LIMIT reads %h after a write of bytes 0 and 2", v));
    for (int a = REG_PF0_BASE; a <= REG_PF_CTRL; a += 4) begin
      apb_write(12'(a), 32'h0000_2A03, err);
      check(err, $sformatf("write to read-only register %h not refused", a));
      bw_reg_read(12'(a), v);
      check(v == (a == REG_PF_CTRL ? PF_CTRL_RESET : 0), $sformatf(
            "register %h reads %h after a refused write", a, v));
    end

    $display("[%0d] COMMIT refused for a reversed region or a DISTANCE out of range", cycle);
    bw_reg_read(REG_COMMIT, gen);
    pf_refuse(2'b01, 16, 32'h5010, 32'h500F, 0, 0, "region 0 with base above limit");
    pf_refuse(2'b10, 16, 0, 0, 32'h6001, 32'h6000, "region 1 with base above limit");
    pf_refuse(2'b11, 16, 32'h5000, 32'h5000, 32'h6002, 32'h6000, "region 1 reversed beside a good one");
    pf_refuse(2'b01, 0, 32'h5000, 32'h5001, 0, 0, "DISTANCE 0");
    pf_refuse(2'b10, 33, 0, 0, 32'h6000, 32'h6000, "DISTANCE 33");
    pf_refuse(2'b11, 63, 32'h5000, 32'h5000, 32'h6000, 32'h6000, "DISTANCE 63");
    bw_reg_read(REG_COMMIT, v);
    check(v[7:0] == gen[7:0], $sformatf("refused commits moved GEN from %0d to %0d", gen[7:0], v[7:0]));

    $display("[%0d] COMMIT accepted at the limits and with the enables clear", cycle);
    pf_accept(2'b00, 0, 32'h5010, 32'h500F, 32'h6001, 32'h6000, "reversed regions, both disabled");
    pf_accept(2'b00, 63, 0, 0, 0, 0, "DISTANCE 63 with no region enabled");
    pf_accept(2'b01, 1, 32'h5000, 32'h5000, 32'h6001, 32'h6000, "DISTANCE 1, region 1 reversed and disabled");
    pf_accept(2'b11, 32, 32'h5000, 32'h5003, PF_PAGE_MASK, PF_PAGE_MASK, "DISTANCE 32, the last page");
    pf_accept(2'b10, 16, 0, PF_PAGE_MASK, 0, 0, "region 1 over every page");
    pf_off();

    // Let a stream run so that the counters have something to clear
    $display("[%0d] counters count a stream and clear on a write of any value", cycle);
    pf_settings(2'b01, 4, PF_PAGE + 32'h40, PF_PAGE + 32'h40);
    pf_train(0, pf_line(PF_PAGE + 32'h40, 0));
    pf_balance("after a stream of DISTANCE 4", c);
    check(c.issued == 4 && c.reads == 4 && c.dropped == 0, $sformatf(
          "a stream of DISTANCE 4 issued %0d prefetches, %0d read memory", c.issued, c.reads));
    pf_off();
    foreach (PF_COUNTER_REGS[k]) begin
      bw_reg_write(PF_COUNTER_REGS[k], k == 0 ? 32'hFFFF_FFFF : 32'h1234_0000 + k);
      bw_reg_read(PF_COUNTER_REGS[k], v);
      check(v == 0, $sformatf("counter %h reads %h after a write", PF_COUNTER_REGS[k], v));
    end
    flush_all();
  endtask

  // Write a set of prefetch settings into the shadow registers
  task automatic pf_write_shadow(bit [1:0] en, int distance, bit [31:0] base0, bit [31:0] limit0,
                                 bit [31:0] base1, bit [31:0] limit1);
    bit [31:0] v[PF_SETTINGS];
    v = '{base0, limit0, base1, limit1, pf_ctrl(en, distance)};
    for (int k = 0; k < PF_SETTINGS; k++)
      if (v[k] != pf_shadow[k]) bw_reg_write(REG_SHADOW_PF0_BASE + 12'(4 * k), v[k]);
  endtask

  // Check every committed copy against the committed settings the testbench follows
  task automatic pf_check_committed(string what);
    bit [31:0] v;
    for (int k = 0; k < PF_SETTINGS; k++) begin
      bw_reg_read(REG_PF0_BASE + 12'(4 * k), v);
      check(v == pf_committed[k], $sformatf(
            "%s: committed prefetch register %0d reads %h, expected %h", what, k, v,
            pf_committed[k]));
    end
  endtask

  // A COMMIT with these settings and a mask change beside them must change nothing
  task automatic pf_refuse(bit [1:0] en, int distance, bit [31:0] base0, bit [31:0] limit0,
                           bit [31:0] base1, bit [31:0] limit1, string what);
    bit [31:0] v;
    bit [31:0] gen;
    bit err;
    bw_reg_read(REG_COMMIT, gen);
    bw_reg_write(REG_SHADOW_MASK0 + 12'd28, 32'h00F0);
    pf_write_shadow(en, distance, base0, limit0, base1, limit1);
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, $sformatf("commit with %s not refused", what));
    tick(20);
    bw_reg_read(REG_COMMIT, v);
    check(v[7:0] == gen[7:0], $sformatf("refused commit with %s moved GEN", what));
    bw_reg_read(REG_MASK0 + 12'd28, v);
    check(v == 32'hFFFF, $sformatf("refused commit with %s changed MASK7 to %h", what, v));
    pf_check_committed($sformatf("after the refused commit with %s", what));
    bw_reg_read(REG_SHADOW_PF_CTRL, v);
    check(v == pf_ctrl(en, distance), $sformatf(
          "SHADOW_PF_CTRL reads %h after the refused commit with %s", v, what));
    bw_reg_write(REG_SHADOW_MASK0 + 12'd28, 32'hFFFF);
  endtask

  task automatic pf_accept(bit [1:0] en, int distance, bit [31:0] base0, bit [31:0] limit0,
                           bit [31:0] base1, bit [31:0] limit1, string what);
    pf_write_shadow(en, distance, base0, limit0, base1, limit1);
    bw_commit($sformatf("with %s", what));
    pf_check_committed($sformatf("after the commit with %s", what));
  endtask

  // PF1: a read merges into a prefetch fill, then a full-line stash and a ReadUnique from
  // another core. The stash must recall every merged reader.
  task automatic test_pf_merge_stash();
    int offsets[6] = '{0, 20, 120, 0, 60, 150};
    int merged;
    pf_count_t c0;
    pf_begin();
    mem_lat_min = 200;
    mem_lat_max = 200;
    pf_settings(2'b01, 1, PF_PAGE, PF_PAGE);
    pf_counters(c0);
    merged = 0;
    foreach (offsets[i]) begin
      addr_t x;
      int readers[$];
      longint unsigned t0;
      bit seen;
      l2_done_t d;
      isl_stash_txn t;
      x = pf_target(PF_PAGE, i % P_SLICES);
      readers = (i < 3) ? '{1} : '{1, 3};
      $display("[%0d] prefetch of line %h, %0d readers %0d cycles after its AR, then a stash",
               cycle, x, readers.size(), offsets[i]);
      t0 = cycle;
      pf_train(0, x - 2, 0, 0, 0);
      pf_wait_read(x, t0, 400, seen);
      tick(offsets[i]);
      foreach (readers[k]) l2_req(readers[k], REQ_READ_SHARED, x, 0);
      foreach (readers[k]) begin
        l2_wait(readers[k], d);
        expect_rsp(d, RSP_DATA, GNT_S, $sformatf(
                   "core %0d read %0d cycles after the AR of a prefetch fill", readers[k],
                   d.issued - ar_cycle[x]));
        merged++;
      end
      pf_train_end(0, x - 1);
      check(pf_reads_of(x, t0) == 1, $sformatf(
            "line %h read from memory %0d times for a prefetch and its merged reads", x,
            pf_reads_of(x, t0)));
      wait_quiet();

      // The stash must find every merged reader present
      t = full_stash(x, 1, i, 0);
      stash_q.push_back(t);
      wait_stash(t);
      stash_busy.delete(x);
      foreach (readers[k])
        check(ref_model.state_of(readers[k], x) == ST_I, $sformatf(
              "core %0d kept line %h, merged into a prefetch, through a full-line stash",
              readers[k], x));
      l2_op(2, REQ_READ_UNIQUE, x, d);
      expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique after the stash");
      check(d.data == t.line_bytes[x], $sformatf("ReadUnique of line %h lacks the stash data", x));
      foreach (readers[k]) begin
        l2_op(readers[k], CMD_LOAD, x, d);
        check(d.rsp != 0, $sformatf("core %0d still holds line %h beside an E copy", readers[k], x));
      end
      l2_op(2, REQ_EVICT, x, d);
    end
    pf_expect("after the merged reads", c0, $size(offsets), 0, $size(offsets), merged);
    pf_end();
  endtask

  // PF2: a full-line stash over an untargeted prefetch fill, at offsets from the fill's AR
  // that place it in the MSHR, between the beats, in the install buffer and after the install
  task automatic test_pf_stash_over();
    int offsets[$] = '{0, 40, 95, 100, 101, 102, 103, 104, 105, 106, 107, 108, 110, 112, 116, 130};
    int unsigned b_lat[$];
    pf_count_t c0;
    pf_begin();
    mem_lat_min = 100;
    mem_lat_max = 100;
    mem_interleave = 0;
    pf_settings(2'b01, 1, PF_PAGE, PF_PAGE + 3);
    pf_counters(c0);
    for (int i = 0; i < offsets.size() + 3; i++) begin
      addr_t x;
      longint unsigned t0;
      bit seen;
      bit partial;
      l2_done_t d;
      isl_stash_txn t;
      int reads;
      partial = i >= offsets.size();
      x = pf_target(PF_PAGE + i / 8, i % P_SLICES);
      t0 = cycle;
      pf_train(0, x - 2, 0, 0, 0);
      pf_wait_read(x, t0, 400, seen);
      while (seen && cycle < ar_cycle[x] + (partial ? 30 : offsets[i])) tick();
      check(!seen || cycle <= ar_cycle[x] + (partial ? 30 : offsets[i]) + 2, $sformatf(
            "stash of line %h placed %0d cycles after the prefetch AR, planned %0d", x,
            cycle - ar_cycle[x], partial ? 30 : offsets[i]));
      $display("[%0d] %s stash of line %h, %0d cycles after the prefetch AR", cycle,
               partial ? "partial" : "full-line", x, seen ? cycle - ar_cycle[x] : 0);
      t = partial ? partial_stash(x, i % 16) : full_stash(x, 1, i % 16, 0);
      stash_q.push_back(t);
      wait_stash(t);
      stash_busy.delete(x);
      pf_train_end(0, x - 1);
      if (!partial) begin
        b_lat.push_back(int'(t.t_b - t.t_last_w));
        check(t.t_b <= t.t_last_w + 20, $sformatf(
              "stash of line %h over a prefetch fill answered %0d cycles after its last W beat",
              x, t.t_b - t.t_last_w));
      end else if (seen) begin
        check(r_beat_cycle.exists(x * 2 + 1) && t.t_b > r_beat_cycle[x*2+1], $sformatf(
              "partial stash of line %h acknowledged before the prefetch fill arrived", x));
      end

      // The stash must stay after the fill has come and gone
      wait_quiet();
      tick(150);
      reads = pf_reads_of(x, t0);
      l2_op(1, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, GNT_E, "read after a stash over a prefetch");
      check(d.data == ref_model.cur(x), $sformatf("read of line %h after the stash lacks its data", x));
      if (!partial)
        check(d.data == t.line_bytes[x], $sformatf("the prefetch fill overwrote the stash of line %h", x));
      check(pf_reads_of(x, t0) == reads, $sformatf("line %h missed after its stash", x));
      l2_op(1, REQ_EVICT, x, d);
    end
    measure("full-line stash over a prefetch fill, last W to B", maximum(b_lat), 20, b_lat.size());
    pf_expect("after the stashes", c0, offsets.size() + 3, 0, offsets.size() + 3, 0);
    pf_end();
  endtask

  // PF3: a read placed in each cycle around the first R beat of a prefetch fill, with the
  // second beat at once or held back
  task automatic test_pf_first_beat();
    int n;
    pf_count_t c0;
    int late;
    pf_begin();
    mem_lat_min = 30;
    mem_lat_max = 30;
    mem_interleave = 0;
    pf_settings(2'b01, 1, PF_PAGE, PF_PAGE + 3);
    pf_counters(c0);
    n = 0;
    late = 0;
    for (int split = 0; split < 2; split++)
    for (int k = -6; k <= 6; k++) begin
      addr_t x;
      int sl;
      longint unsigned t0;
      bit seen;
      l2_done_t d;
      sl = n % P_SLICES;
      x  = pf_target(PF_PAGE + n / 8, sl);
      n++;
      mem_pause[sl] = 1;
      t0 = cycle;
      pf_train(0, x - 2);
      pf_wait_read(x, t0, 400, seen);
      tick(40);

      // Let exactly one beat through, with the read k cycles after it
      if (k < 0) begin
        l2_req(1, REQ_READ_SHARED, x, 0);
        tick(-k);
      end
      mem_pause[sl] = 0;
      tick();
      mem_pause[sl] = split;
      if (k >= 0) begin
        tick(k);
        l2_req(1, REQ_READ_SHARED, x, 0);
      end
      if (split) begin
        tick(12);
        mem_pause[sl] = 0;
      end
      l2_wait(1, d);
      $display("[%0d] line %h: read issued at %0d, first R beat at %0d, %s, answered at %0d", cycle,
               x, d.issued, r_beat_cycle.exists(x * 2) ? r_beat_cycle[x*2] : 0,
               split ? "second beat held" : "beats together", d.done);
      expect_rsp(d, RSP_DATA, -1, $sformatf("read %0d cycles from the first beat of a prefetch", k));
      check(d.gnt == GNT_S || d.gnt == GNT_E, $sformatf("read of line %h granted %0d", x, d.gnt));
      check(d.data == ref_model.cur(x) && d.psn == 0, $sformatf(
            "read of line %h around the first beat of its prefetch got a wrong line", x));
      if (seen) begin
        late++;
        check(pf_reads_of(x, t0) == 1, $sformatf(
              "line %h read from memory %0d times for a prefetch and one read", x,
              pf_reads_of(x, t0)));

        // A read merges only when served before the first beat, and gets S only by merging
        if (r_beat_cycle.exists(x * 2) && d.issued > r_beat_cycle[x*2])
          check(d.gnt == GNT_E, $sformatf(
                "read of line %h issued after the first beat of its prefetch granted %0d", x,
                d.gnt));
        if (d.gnt == GNT_S)
          check(r_beat_cycle.exists(x * 2) && d.issued < r_beat_cycle[x*2], $sformatf(
                "read of line %h granted S, issued at %0d after the first beat at %0d", x,
                d.issued, r_beat_cycle.exists(x * 2) ? r_beat_cycle[x*2] : 0));
      end
      l2_op(1, REQ_EVICT, x, d);
    end
    pf_expect("after the reads around the first beat", c0, n, 0, n);
    $display("[%0d] %0d reads met a prefetch fill of their line", cycle, late);
    pf_end();
  endtask

  // Open demand misses on every MSHR of slice 0 and hold their fills. The misses take the
  // given sets of slice 0 in order, and those past the 32nd wait behind the full MSHRs.
  task automatic pf_hold_mshrs(ref addr_t held[$], input int unsigned sets[$]);
    int unsigned r0;
    longint unsigned t0;
    mem_pause[0] = 1;
    r0 = mem_reads[0];
    for (int n = 0; n < 32; n++) begin
      held.push_back(line_in_set(sets[n], 0, 0));
      l2_req(n % C, REQ_READ_SHARED, held[$], rnd(2));
    end
    t0 = cycle;
    while (mem_reads[0] < r0 + 32 && cycle - t0 < 3000) tick();
    check(mem_reads[0] == r0 + 32, $sformatf(
          "%0d of 32 demand misses of slice 0 reached memory", mem_reads[0] - r0));
    for (int n = 32; n < sets.size(); n++) begin
      held.push_back(line_in_set(sets[n], 0, 0));
      l2_req((n - 32) % C, REQ_READ_SHARED, held[$], rnd(2));
    end
    tick(50);
  endtask

  task automatic pf_release_mshrs(addr_t held[$]);
    l2_done_t d;
    mem_pause[0] = 0;
    foreach (held[i]) begin
      bw_wait_line(i % C, held[i], d, 5000);
      expect_rsp(d, RSP_DATA, -1, $sformatf("demand miss %0d of slice 0 held behind full MSHRs", i));
    end
    foreach (held[i]) l2_req(i % C, REQ_EVICT, held[i]);
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
  endtask

  // PF5: every MSHR of a slice held by demand misses while a stream sends it prefetches
  task automatic test_pf_mshr_full();
    addr_t held[$];
    int unsigned sets[$];
    addr_t first;
    int in_slice0;
    pf_count_t c0;
    pf_begin();
    mem_lat_min = 30;
    mem_lat_max = 30;
    mem_ready_pct = 100;
    for (int i = 0; i < 62; i++) begin
      first = pf_line(PF_PAGE, i);
      if (slice_of(first) != 0 && slice_of(first + 1) != 0) break;
    end
    in_slice0 = 0;
    for (int i = 2; i < 34; i++) if (slice_of(first + i) == 0) in_slice0++;
    pf_settings(2'b01, 32, PF_PAGE, PF_PAGE + 1);
    pf_counters(c0);

    $display("[%0d] 32 demand misses hold every MSHR of slice 0, 8 more wait", cycle);
    for (int n = 0; n < 40; n++) sets.push_back(200 + n);
    pf_hold_mshrs(held, sets);
    $display("[%0d] stream from line %h, DISTANCE 32, %0d of its prefetches homed by slice 0",
             cycle, first, in_slice0);
    pf_train(1, first);
    pf_expect("with every MSHR of slice 0 held", c0, 32, in_slice0, 32 - in_slice0);
    for (int i = 2; i < 34; i++)
      check(pf_reads_of(first + i, 0) == (slice_of(first + i) == 0 ? 0 : 1), $sformatf(
            "line %h of slice %0d read from memory %0d times", first + i, slice_of(first + i),
            pf_reads_of(first + i, 0)));

    $display("[%0d] fills of slice 0 released", cycle);
    pf_release_mshrs(held);
    pf_end();
  endtask

  // One prefetch of line x from a stream of core c, which must be dropped or read memory
  task automatic pf_one(string what, addr_t x, bit dropped, int c = 0, int part = 0);
    pf_count_t c0;
    longint unsigned t0;
    int reads;
    pf_counters(c0);
    t0 = cycle;
    reads = pf_reads_of(x, 0);
    $display("[%0d] %s: prefetch of line %h", cycle, what, x);
    pf_train(c, x - 2, part);
    pf_expect(what, c0, 1, dropped, !dropped);
    check(pf_reads_of(x, t0) == (dropped ? 0 : 1), $sformatf(
          "%s: line %h read from memory %0d times", what, x, pf_reads_of(x, t0)));
  endtask

  // Give partition 1 the ways of a mask, with every other partition on all ways
  task automatic pf_masks(bit [15:0] mask1, bit [15:0] pinned);
    for (int p = 0; p < PARTS; p++)
      bw_reg_write(REG_SHADOW_MASK0 + 12'(4 * p), p == 1 ? {16'h0, mask1} : 32'hFFFF);
    bw_reg_write(REG_SHADOW_PINNED, {16'h0, pinned});
    bw_commit("of the masks");
  endtask

  // Writeback entries of a slice that allocations may take, the others being kept for
  // maintenance
  localparam int PF_WBS_FREE = BW_WBS - 2;

  // Prefetch MSHRs a slice may have open, in every top-level build
  localparam int PF_MSHRS = 8;

  // Cases of the drop test, each marked once its condition was seen at the ports, in the
  // registers or in the models
  string pf_cases[$];
  bit pf_reached[string];

  function automatic void pf_case(string what, bit seen, string missing);
    bit listed;
    listed = 0;
    foreach (pf_cases[i]) if (pf_cases[i] == what) listed = 1;
    check(listed, $sformatf("case \"%s\" is not in the list of the test", what));
    check(seen, $sformatf("%s: case not reached, %s", what, missing));
    if (listed && seen) pf_reached[what] = 1;
  endfunction

  function automatic void pf_cases_check();
    int n;
    n = 0;
    foreach (pf_cases[i]) begin
      check(pf_reached.exists(pf_cases[i]), $sformatf("case \"%s\" was not reached", pf_cases[i]));
      if (pf_reached.exists(pf_cases[i])) n++;
    end
    $display("[%0d] %0d of %0d drop cases reached", cycle, n, pf_cases.size());
  endfunction

  // Core requests of a list of lines, line n from core n mod cores, that have been answered
  function automatic int pf_answered(addr_t lines[$], int cores);
    int n;
    n = 0;
    foreach (lines[i]) if (bw_done(i % cores, lines[i])) n++;
    return n;
  endfunction

  // Every drop reason, seen through the counters and the memory reads. Every line and set of
  // the test comes from pf_target or pf_fresh_set, so the cases share no set at any P_SETS.
  task automatic test_pf_drops();
    bit [31:0] page;
    bit [31:0] win_page;
    addr_t x;
    l2_done_t d;
    bit err;
    bit [31:0] v;
    bit was_met;
    bit still_met;
    int unsigned took;
    int unsigned sets[$];
    addr_t held[$];
    addr_t lines[$];
    pf_count_t c0;
    pf_count_t c1;
    longint unsigned t0;
    longint unsigned t1;
    int unsigned beats;
    int answered;
    int settled;
    int sl;
    pf_begin();
    mem_lat_min = 40;
    mem_lat_max = 40;
    mem_ready_pct = 100;
    page = PF_PAGE;
    win_page = 32'h5800;
    pf_cases = '{
        "fresh line",
        "line present",
        "line with a fill open",
        "line with a fill and a parked request",
        "line in an open window",
        "window 1 opening in slice 0",
        "range CLEAN sweeping",
        "every MSHR of slice 0 held",
        "every unpinned way held",
        "every way of the partition held or pinned",
        "every writeback entry of slice 0 taken",
        "partition held before its stream trains",
        "partition held while its prefetch waits in the queue"
    };
    pf_reached.delete();
    for (int i = 0; i < 64; i++) pf_take_set(pf_line(win_page, i));
    $display("[%0d] drop cases at %0d sets per slice", cycle, P_SETS);
    pf_settings(2'b01, 1, page, page + 15);

    // Fresh line: no copy and a free way, so the prefetch reads memory
    x = pf_target(page, 0, 1);
    pf_one("fresh line", x, 0);
    pf_case("fresh line", pf_reads_of(x, 0) == 1, "its prefetch read no memory");

    // Hit: the line is in the cache with no holder, and a read after the drop still hits
    x = pf_target(page, 1, 1);
    l2_op(4, REQ_READ_SHARED, x, d);
    l2_op(4, REQ_EVICT, x, d);
    t0 = cycle;
    pf_one("line present", x, 1);
    l2_op(4, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, -1, "read after a prefetch dropped on a present line");
    l2_op(4, REQ_EVICT, x, d);
    pf_case("line present", pf_reads_of(x, 0) == 1 && pf_reads_of(x, t0) == 0,
            "the line was read from memory again after its first read");

    // Busy: a demand fill of the line is held at the memory, with and without a parked request
    for (int parked = 0; parked < 2; parked++) begin
      string what;
      l2_done_t dp;
      what = parked ? "line with a fill and a parked request" : "line with a fill open";
      sl = 2 % P_SLICES;
      x = pf_target(page, sl, 1);
      mem_pause[sl] = 1;
      t0 = cycle;
      l2_req(4, REQ_READ_SHARED, x, 0);
      while (pf_reads_of(x, t0) == 0 && cycle - t0 < 500) tick();
      if (parked) begin
        l2_req(5, REQ_READ_UNIQUE, x, 0);
        tick(20);
      end
      t0 = cycle;
      pf_one(what, x, 1);
      t1 = cycle;
      mem_pause[sl] = 0;
      l2_wait(4, d);
      expect_rsp(d, RSP_DATA, -1, "demand read under a dropped prefetch");
      l2_op(4, REQ_EVICT, x, dp);
      was_met = pf_reads_of(x, 0) == 1 && d.first > t1;
      if (parked) begin
        l2_wait(5, dp);
        expect_rsp(dp, RSP_DATA, GNT_E, "parked ReadUnique under a dropped prefetch");
        was_met &= dp.issued < t0 && dp.first > t1;
        l2_op(5, REQ_EVICT, x, dp);
      end
      pf_case(what, was_met, "the demand fill or the waiting ReadUnique ended before the drop");
    end

    // Window: region page 1 inside an open window
    set_window(0, page + 1, page + 1, 1, err);
    check(!err, "commit opening a window over the region refused");
    wait_window(0, WIN_OPEN, 20000, took);
    apb_read(REG_WIN_STATE, v, err);
    was_met = v[1:0] == WIN_OPEN;
    pf_one("line in an open window", pf_target(page + 1, 0, 1), 1);
    apb_read(REG_WIN_STATE, v, err);
    pf_case("line in an open window", was_met && v[1:0] == WIN_OPEN, $sformatf(
            "window 0 was not OPEN in slice 0 on both sides of the prefetch (states %h)", v));
    set_window(0, page + 1, page + 1, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);

    // Window transition: window 1 opens over a page that cores hold. A fill held at the memory
    // of a slice that the stream does not use keeps that slice in step 2 of opening, and the
    // barrier of step 3 then keeps slice 0 in OPENING until the fill is released.
    for (int i = 0; i < 64; i++) begin
      l2_req(i % C, REQ_READ_UNIQUE, pf_line(win_page, i));
      l2_req(i % C, CMD_STORE, pf_line(win_page, i));
    end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    x = pf_target(page + 2, 0, 1);
    sl = 1;
    while (sl == slice_of(x - 1) || sl == slice_of(x - 2)) sl++;
    lines.delete();
    lines.push_back(line_in_set(pf_fresh_set(sl), sl, 0));
    mem_pause[sl] = 1;
    t0 = cycle;
    l2_req(3, REQ_READ_SHARED, lines[0], 0);
    while (pf_reads_of(lines[0], t0) == 0 && cycle - t0 < 500) tick();
    check(pf_reads_of(lines[0], t0) == 1, $sformatf(
          "fill of line %h held in slice %0d did not reach memory", lines[0], sl));
    set_window(1, win_page, win_page, 1, err);
    check(!err, "commit opening window 1 refused");
    pf_wait_opening(0, was_met);
    pf_one("window 1 opening in slice 0", x, 1);
    pf_wait_opening(0, still_met);
    pf_case("window 1 opening in slice 0", was_met && still_met,
            "window 1 was not OPENING in slice 0 on both sides of the prefetch");
    mem_pause[sl] = 0;
    bw_wait_line(3, lines[0], d);
    expect_rsp(d, RSP_DATA, -1, "read held across the opening of window 1");
    l2_op(3, REQ_EVICT, lines[0], d);
    wait_window(1, WIN_OPEN, 40000, took);
    set_window(1, win_page, win_page, 0, err);
    wait_window(1, WIN_CLOSED, 40000, took);

    // Sweep: a range CLEAN of all memory runs in every slice. The stream is trained up to its
    // last read before START, so that its prefetch comes soon after START at any P_SETS.
    x = pf_target(page + 3, 1 % P_SLICES, 1);
    pf_prime(0, x);
    pf_counters(c0);
    t0 = cycle;
    mnt_start(MNT_CLEAN, 1, 0, 0, 0, 0, ALL_PAGES, err);
    check(!err, "range CLEAN refused");
    apb_read(REG_MNT_STATUS, v, err);
    was_met = v[MNT_ST_BUSY];
    $display("[%0d] range CLEAN sweeping: prefetch of line %h", cycle, x);
    l2_req(0, REQ_READ_SHARED, x - 1, 0);
    do pf_counters(c1); while (c1.dropped == c0.dropped && cycle - t0 < 2000);
    t1 = cycle;
    apb_read(REG_MNT_STATUS, v, err);
    check(v[MNT_ST_BUSY], "range CLEAN ended before the prefetch was dropped");
    pf_train_end(0, x - 1);
    pf_expect("range CLEAN sweeping", c0, 1, 1, 0);
    check(pf_reads_of(x, t0) == 0, $sformatf(
          "range CLEAN sweeping: line %h read from memory %0d times", x, pf_reads_of(x, t0)));
    pf_case("range CLEAN sweeping", was_met && v[MNT_ST_BUSY],
            "MNT_STATUS.BUSY was clear before the prefetch or at its drop");
    mnt_wait(100000, took);
    $display("[%0d] range CLEAN done %0d cycles after the drop was counted", cycle, cycle - t1);
    apb_write(REG_MNT_STATUS, 32'h6, err);

    // No MSHR: every MSHR of slice 0 held by demand misses whose fills the memory holds
    sets.delete();
    for (int n = 0; n < 32; n++) sets.push_back(pf_fresh_set(0));
    beats = mem_r_beats[0];
    pf_hold_mshrs(held, sets);
    pf_one("every MSHR of slice 0 held", pf_target(page + 4, 0, 1), 1);
    pf_case("every MSHR of slice 0 held", mem_r_beats[0] == beats && pf_answered(held, C) == 0,
            "a fill of slice 0 moved before the drop");
    pf_release_mshrs(held);

    // No victim: partition 1 has ways 0 to 3, two of them pinned and the other two held by cores
    pf_masks(16'h000F, 16'h000C);
    for (int pinned = 0; pinned < 2; pinned++) begin
      string what;
      what = pinned ? "every way of the partition held or pinned" : "every unpinned way held";
      x = pf_target(page + 5, 0, 1);
      isl_llc_tb.g_l2[1].u_l2.snoop_log.delete();
      isl_llc_tb.g_l2[2].u_l2.snoop_log.delete();
      was_met = 1;
      for (int n = 1; n <= 2; n++) begin
        l2_op(n, REQ_READ_SHARED, line_in_set(set_of(x), 0, 100 + 4 * pinned + n), d, 0, 1);
        expect_rsp(d, RSP_DATA, -1, "read filling the ways of partition 1");
        was_met &= d.rsp == RSP_DATA;
      end
      if (pinned) begin
        for (int n = 1; n <= 2; n++) begin
          isl_stash_txn t;
          t = full_stash(line_in_set(set_of(x), 0, 120 + n), 1, n, 1);
          t.user[3:1] = 3'd1;
          stash_q.push_back(t);
          wait_stash(t);
        end
        stash_busy.delete();
      end
      was_met &= isl_llc_tb.g_l2[1].u_l2.snoop_log.size() == 0
          && isl_llc_tb.g_l2[2].u_l2.snoop_log.size() == 0;
      pf_one(what, x, 1, 0, 1);
      check(isl_llc_tb.g_l2[1].u_l2.snoop_log.size() == 0
            && isl_llc_tb.g_l2[2].u_l2.snoop_log.size() == 0,
            "a prefetch snooped the holders of its set");
      pf_case(what, was_met && isl_llc_tb.g_l2[1].u_l2.snoop_log.size() == 0
              && isl_llc_tb.g_l2[2].u_l2.snoop_log.size() == 0,
              "cores 1 and 2 did not both hold their lines from their reads to the drop");
      for (int n = 1; n <= 2; n++)
        l2_op(n, REQ_EVICT, line_in_set(set_of(x), 0, 100 + 4 * pinned + n), d, 0, 1);
    end

    // No writeback entry: partition 1 has way 0 alone, LLC dirty in every set used. The AW
    // channels are held while 16 misses of partition 1 evict those lines, so each miss that
    // is answered leaves its victim in a writeback entry, and the other misses wait for one.
    // Core 7 sends no miss, because it trains the stream while the answers wait in the queues.
    pf_masks(16'h0001, 16'h0000);
    x = pf_target(page + 6, 0, 1);
    sets.delete();
    for (int n = 0; n < 16; n++) sets.push_back(pf_fresh_set(0));
    for (int n = 0; n < 17; n++) begin
      addr_t y;
      y = n < 16 ? line_in_set(sets[n], 0, 0) : line_in_set(set_of(x), 0, 200);
      l2_op(n % C, REQ_READ_UNIQUE, y, d, 0, 1);
      l2_op(n % C, CMD_STORE, y, d);
      l2_op(n % C, REQ_WRITE_BACK, y, d, 0, 1);
    end
    for (int i = 1; i <= 2; i++) begin
      l2_op(7, REQ_READ_SHARED, x - i, d, 0, 1);
      l2_op(7, REQ_EVICT, x - i, d, 0, 1);
    end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    lines.delete();
    for (int n = 0; n < 16; n++) lines.push_back(line_in_set(sets[n], 0, 1));
    mem_aw_hold = 1;
    t0 = cycle;
    foreach (lines[n]) l2_req(n % (C - 1), REQ_READ_SHARED, lines[n], 0, 1);

    // Let the answered misses settle
    answered = -1;
    do begin
      settled = answered;
      tick(100);
      answered = pf_answered(lines, C - 1);
    end while (answered != settled && cycle - t0 < 3000);
    $display("[%0d] %0d of 16 misses with a dirty victim answered, AW held", cycle, answered);
    was_met = answered == PF_WBS_FREE;
    check(was_met, $sformatf(
          "%0d misses with a dirty victim answered while AW was held, expected %0d", answered,
          PF_WBS_FREE));
    pf_one_held("every writeback entry of slice 0 taken", x, 1);
    foreach (lines[n]) begin
      bw_wait_line(n % (C - 1), lines[n], d, 5000);
      expect_rsp(d, RSP_DATA, -1, "miss waiting for a writeback entry");
    end
    foreach (lines[n]) l2_req(n % (C - 1), REQ_EVICT, lines[n], 0, 1);
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();

    // Each victim was written once the AW channels were released, and the prefetch took none
    t1 = cycle;
    still_met = 1;
    for (int n = 0; n < 16; n++) begin
      while (bw_addr_at(line_in_set(sets[n], 0, 0), 1, t0) == 0 && cycle - t1 < 2000) tick();
      still_met &= bw_addr_at(line_in_set(sets[n], 0, 0), 1, t0) != 0;
    end
    check(still_met, "a victim of the misses was not written to memory");
    check(bw_addr_at(line_in_set(set_of(x), 0, 200), 1, t0) == 0, $sformatf(
          "line %h, the victim of the dropped prefetch, was written to memory",
          line_in_set(set_of(x), 0, 200)));
    pf_case("every writeback entry of slice 0 taken", was_met && still_met, $sformatf(
            "%0d misses with a dirty victim answered with AW held, not %0d", answered,
            PF_WBS_FREE));
    pf_masks(16'hFFFF, 16'h0000);

    // Held partition: a stream of partition 2 waits while slice 0 holds it, and goes after
    pf_held_case(page + 7, page + 8, page + 15);
    pf_cases_check();
    pf_end();
  endtask

  // Read the line two before a target, so that the core's next read of the line before the
  // target makes its stream live
  task automatic pf_prime(int c, addr_t x, int part = 0);
    l2_done_t d;
    l2_op(c, REQ_READ_SHARED, x - 2, d, 0, part);
    expect_rsp(d, RSP_DATA, -1, $sformatf("training read of line %h", x - 2));
    l2_op(c, REQ_EVICT, x - 2, d, 0, part);
  endtask

  // As pf_one, with the AW channels held while the prefetch is issued and released after the
  // counters have had time to settle
  task automatic pf_one_held(string what, addr_t x, bit dropped);
    pf_count_t c0;
    pf_count_t c1;
    longint unsigned t0;
    pf_counters(c0);
    t0 = cycle;
    $display("[%0d] %s: prefetch of line %h", cycle, what, x);
    pf_train(7, x - 2, 1);
    tick(200);
    pf_counters(c1);
    check(c1.issued - c0.issued == 1 && c1.dropped - c0.dropped == dropped, $sformatf(
          "%s: %0d issued and %0d dropped with the AW channels held", what,
          c1.issued - c0.issued, c1.dropped - c0.dropped));
    check(pf_reads_of(x, t0) == 0, $sformatf(
          "%s: line %h read from memory with the AW channels held", what, x));
    mem_aw_hold = 0;
    pf_expect(what, c0, 1, dropped, !dropped);
    check(pf_reads_of(x, t0) == (dropped ? 0 : 1), $sformatf(
          "%s: line %h read from memory %0d times", what, x, pf_reads_of(x, t0)));
  endtask

  // Check that window 1 is OPENING in a slice, waiting a little for the slice to adopt it
  task automatic pf_wait_opening(int slice, output bit opening);
    bit [31:0] v;
    bit err;
    longint unsigned t0;
    t0 = cycle;
    do apb_read(REG_WIN_STATE, v, err);
    while (v[slice*4+2+:2] != WIN_OPENING && cycle - t0 < 500);
    opening = v[slice*4+2+:2] == WIN_OPENING;
    check(opening, $sformatf("window 1 not OPENING in slice %0d (states %h)", slice, v));
  endtask

  // A partition held by a slice gets no prefetch issued to that slice until the hold ends. A
  // prefetch already in the slice's queue when the hold starts is dropped. To keep it in the
  // queue until then, fills held at the memory fill every prefetch MSHR of slice 0, and the
  // queue issues only below that cap.
  task automatic pf_held_case(bit [31:0] page, bit [31:0] fill_page, bit [31:0] last_page);
    addr_t x;
    addr_t fills[PF_MSHRS];
    addr_t misses[2];
    l2_done_t d;
    pf_count_t c0;
    pf_count_t c1;
    longint unsigned t0;
    longint unsigned t1;
    bit [31:0] v;
    bit held_before;
    bit capped;
    bit queued;
    int unsigned beats;

    $display("[%0d] partition 2 held by slice 0 before its stream trains", cycle);
    x = pf_target(page, 0, 1);
    bw_limit(2, 1, 1, 4);
    bw_miss(0, line_in_set(pf_fresh_set(0), 0, 0), 2);
    bw_miss(0, line_in_set(pf_fresh_set(0), 0, 0), 2);
    bw_expect_held(0, 2, 1, "two misses at RATE 1");
    bw_held_read(v);
    held_before = v[bw_bit(0, 2)];
    pf_counters(c0);
    t0 = cycle;
    l2_op(1, REQ_READ_SHARED, x - 2, d, 0, 2);
    l2_op(1, REQ_READ_SHARED, x - 1, d, 0, 2);
    tick(200);
    pf_counters(c1);
    bw_held_read(v);
    check(c1.issued == c0.issued && pf_reads_of(x, t0) == 0, $sformatf(
          "prefetch of line %h for a held partition: %0d issued, %0d reads", x,
          c1.issued - c0.issued, pf_reads_of(x, t0)));
    pf_case("partition held before its stream trains", held_before && v[bw_bit(0, 2)],
            "BW_HELD did not show partition 2 held by slice 0 from the training to the check");

    // The level regains one beat in 1,024 cycles at RATE 1, and the waiting stream then issues
    tick(1100);
    pf_expect("stream of a partition no longer held", c0, 1, 0, 1);
    l2_op(1, REQ_EVICT, x - 2, d, 0, 2);
    l2_op(1, REQ_EVICT, x - 1, d, 0, 2);
    bw_limit(2, 0, 1, 4);

    $display("[%0d] partition 2 held while its prefetch waits in the queue of slice 0", cycle);

    // Commit the limit before training, because a COMMIT clears every stream
    bw_limit(2, 1, 1, 4);
    pf_counters(c0);
    t0 = cycle;

    // Open every prefetch MSHR of slice 0 on a fill that the memory holds
    mem_pause[0] = 1;
    beats = mem_r_beats[0];
    for (int k = 0; k < PF_MSHRS; k++) begin
      fills[k] = pf_fresh_target(fill_page, last_page, 0);
      pf_train(k % C, fills[k] - 2);
    end
    t1 = cycle;
    capped = 0;
    while (!capped && cycle - t1 < 2000) begin
      capped = mem_r_beats[0] == beats;
      foreach (fills[k]) capped &= pf_reads_of(fills[k], t0) == 1;
      tick();
    end
    check(capped, "the prefetch MSHRs of slice 0 were not all opened on held fills");
    $display("[%0d] %0d prefetch fills of slice 0 held at the memory", cycle, PF_MSHRS);

    // A stream of partition 2 sends its prefetch to the queue, where it must wait
    x = pf_target(page, 0, 1);
    pf_train(1, x - 2, 2);
    t1 = cycle;
    do pf_counters(c1);
    while (c1.issued - c0.issued < PF_MSHRS + 1 && cycle - t1 < 1000);
    tick(100);
    pf_counters(c1);
    queued = c1.issued - c0.issued == PF_MSHRS + 1 && c1.reads - c0.reads == PF_MSHRS
        && c1.dropped == c0.dropped && pf_reads_of(x, t0) == 0;
    check(queued, $sformatf(
          "prefetch of line %h not waiting in the queue of slice 0: %0d issued, %0d dropped, %0d reads",
          x, c1.issued - c0.issued, c1.dropped - c0.dropped, c1.reads - c0.reads));

    // Two misses of partition 2 spend its budget in slice 0 while the prefetch waits
    foreach (misses[k]) begin
      misses[k] = line_in_set(pf_fresh_set(0), 0, 0);
      l2_req(2 * k, REQ_READ_SHARED, misses[k], 0, 2);
    end
    t1 = cycle;
    do bw_held_read(v);
    while (!v[bw_bit(0, 2)] && cycle - t1 < 500);
    held_before = v[bw_bit(0, 2)];
    check(held_before, $sformatf("two misses at RATE 1 did not hold partition 2 (BW_HELD %h)", v));

    // Release the fills: the queue issues the prefetch once a prefetch MSHR closes
    mem_pause[0] = 0;
    t1 = cycle;
    do pf_counters(c1);
    while (c1.dropped == c0.dropped && cycle - t1 < 1000);
    bw_held_read(v);
    check(c1.dropped - c0.dropped == 1 && v[bw_bit(0, 2)], $sformatf(
          "prefetch of line %h: %0d dropped, BW_HELD %h after the drop", x,
          c1.dropped - c0.dropped, v));
    pf_expect("prefetch of a partition held while it waited in the queue", c0, PF_MSHRS + 1, 1,
              PF_MSHRS);
    check(pf_reads_of(x, t0) == 0, $sformatf("line %h of a held partition read from memory", x));
    pf_case("partition held while its prefetch waits in the queue",
            capped && queued && held_before && c1.dropped - c0.dropped == 1 && v[bw_bit(0, 2)],
            "the prefetch was not in the queue when the hold started, or left it after the hold");
    foreach (misses[k]) begin
      bw_wait_line(2 * k, misses[k], d, 2000);
      expect_rsp(d, RSP_DATA, -1, "miss of partition 2 that started the hold");
      l2_op(2 * k, REQ_EVICT, misses[k], d, 0, 2);
    end
    bw_limit(2, 0, 1, 4);
  endtask

  // DECERR and SLVERR on a prefetch fill, alone and with a merged reader
  task automatic test_pf_fill_errors();
    pf_begin();
    mem_lat_min = 150;
    mem_lat_max = 150;
    pf_settings(2'b01, 1, PF_PAGE, PF_PAGE + 1);
    reg_clear_errors();
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      mem_inj_t inj;
      bit merge;
      bit decerr;
      bit seen;
      longint unsigned t0;
      l2_done_t d;
      bit [31:0] st;
      bit [31:0] info;
      bit [31:0] a;
      int reads;
      x = pf_target(PF_PAGE + i / 4, i % P_SLICES);
      merge = i % 2;
      decerr = (i / 2) % 2 == 0;
      inj.line = x;
      inj.r_beat = (i / 4) % 2;
      inj.resp = decerr ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      mem_inj_q.push_back(inj);
      $display("[%0d] %s on R beat %0d of the prefetch fill of line %h, %s", cycle,
               decerr ? "DECERR" : "SLVERR", inj.r_beat, x, merge ? "a reader merged" : "no reader");
      t0 = cycle;
      pf_train(0, x - 2, 0, 0, 0);
      pf_wait_read(x, t0, 400, seen);

      // Keep a missing prefetch from moving the error to a later demand read
      if (!seen) mem_inj_q.delete();
      if (merge) begin
        tick(20);
        l2_op(2, REQ_READ_SHARED, x, d, 0);
        $display("[%0d] read of line %h issued %0d cycles after the prefetch AR", cycle, x,
                 seen ? d.issued - ar_cycle[x] : 0);
        if (seen && decerr && inj.r_beat == 0)
          expect_rsp(d, RSP_ERROR, GNT_NONE, "merged read of a fill with DECERR on its first beat");
        else if (seen) begin
          expect_rsp(d, RSP_DATA, GNT_S, "merged read of a fill with an error");
          check(d.psn == (2'b01 << inj.r_beat), $sformatf(
                "merged read of line %h has poison %b after an error on beat %0d", x, d.psn,
                inj.r_beat));
        end
        if (d.rsp == RSP_DATA) l2_op(2, REQ_EVICT, x, d);
      end
      pf_train_end(0, x - 1);
      tick(200);
      check(!seen || irq === 1'b1, "no interrupt after an error on a prefetch fill");
      bw_reg_read(REG_ERR_STATUS, st);
      check(!seen || st[ERR_MEM_READ], $sformatf("ERR_STATUS %h after an error on a prefetch fill", st));
      bw_reg_read(REG_ERR_MEM_INFO, info);
      bw_reg_read(REG_ERR_MEM_ADDR, a);
      if (seen) begin
        check(info[31] && info[26:24] == 3'd2 && info[21:20] == 2'(slice_of(x)) && a == 32'(x),
              $sformatf("memory error log %h %h after an error on the prefetch fill of line %h",
                        info, a, x));
      end
      reg_clear_errors();

      // A line left out misses again, and a poisoned one hits with its poison
      reads = pf_reads_of(x, 0);
      l2_op(3, REQ_READ_SHARED, x, d, 1);
      expect_rsp(d, RSP_DATA, -1, "read after an error on a prefetch fill");
      if (decerr && inj.r_beat == 0)
        check(!seen || pf_reads_of(x, 0) == reads + 1, $sformatf(
              "line %h hit after DECERR on the first beat of its prefetch", x));
      else begin
        check(pf_reads_of(x, 0) == reads, $sformatf(
              "line %h missed after an error on its prefetch fill", x));
        check(d.psn == (2'b01 << inj.r_beat), $sformatf(
              "read of line %h has poison %b after an error on beat %0d of its prefetch", x, d.psn,
              inj.r_beat));
      end
      l2_op(3, REQ_EVICT, x, d);
    end
    pf_end();
  endtask

  // Clear every error status bit and the interrupt
  task automatic reg_clear_errors();
    bit [31:0] st;
    bw_reg_write(REG_ERR_STATUS, 32'h3F);
    tick(4);
    bw_reg_read(REG_ERR_STATUS, st);
    check(st[5:0] == 0, $sformatf("ERR_STATUS reads %h after clearing every bit", st));
  endtask

  // A core streams through a region of four pages while window 0 opens and closes over its
  // second page. No line of the window is fetched without a core reading it while it is open.
  task automatic test_pf_window();
    bit [31:0] win_page;
    bit err;
    int unsigned took;
    int pos;
    int unsigned open_from;
    int unsigned open_to;
    int fetched;
    pf_count_t c0;
    pf_count_t c1;
    pf_begin();
    mem_lat_min = 30;
    mem_lat_max = 30;
    win_page = PF_PAGE + 1;
    pf_settings(2'b01, 8, PF_PAGE, PF_PAGE + 3);
    pf_counters(c0);
    pos = 0;

    $display("[%0d] core 0 streams the region from page %h, window over page %h", cycle, PF_PAGE,
             win_page);
    pf_stream(0, PF_PAGE, 4, pos, 96);
    pf_counters(c1);
    check(c1.reads > c0.reads, "no prefetch read memory before the window opened");
    set_window(0, win_page, win_page, 1, err);
    check(!err, "commit opening the window refused");

    // Count from 200 cycles after the commit, by when a fill opened before it has read memory
    tick(200);
    open_from = pf_read_log.size();
    pf_stream(0, PF_PAGE, 4, pos, 64);
    wait_window(0, WIN_OPEN, 30000, took);
    pf_stream(0, PF_PAGE, 4, pos, 256);
    check_open_clean(win_page, win_page, "window over a streamed region");

    // Stop counting at the closing commit, because a slice that reaches CLOSED first may fetch
    open_to = pf_read_log.size();
    set_window(0, win_page, win_page, 0, err);
    check(!err, "commit closing the window refused");
    pf_stream(0, PF_PAGE, 4, pos, 64);
    wait_window(0, WIN_CLOSED, 30000, took);
    fetched = 0;
    for (int unsigned i = open_from; i < open_to; i++)
      if (page_of(pf_read_log[i].line) == win_page) fetched++;
    check(fetched == 0, $sformatf(
          "%0d lines of the window fetched with no reader while it was not CLOSED", fetched));
    check_closed_clean(win_page, win_page, "window over a streamed region");

    // Prefetches reach the page again once it is CLOSED and its lines have left the cache
    mnt_run(MNT_INVALIDATE, 1, 0, 0, 0, win_page, win_page, "range INVALIDATE of the window page");
    open_from = pf_read_log.size();
    pf_stream(0, PF_PAGE, 4, pos, 320);
    fetched = 0;
    for (int unsigned i = open_from; i < pf_read_log.size(); i++)
      if (page_of(pf_read_log[i].line) == win_page) fetched++;
    check(fetched != 0, "no line of the closed window page fetched ahead of the reader");
    pf_counters(c1);
    check(c1.dropped > c0.dropped, "no prefetch dropped while the window was not CLOSED");
    pf_end();
  endtask

  // Read n lines of a region in order from a position, one every 16 cycles, each evicted after
  task automatic pf_stream(int c, bit [31:0] first_page, int pages, ref int pos, input int n);
    l2_done_t d;
    for (int i = 0; i < n; i++) begin
      addr_t x;
      x = pf_line(first_page, pos);
      pos = (pos + 1) % (64 * pages);
      l2_req(c, REQ_READ_SHARED, x, 0);
      l2_req(c, REQ_EVICT, x, 0);
      tick(16);
      while (l2_done_q[c].size() != 0) begin
        d = l2_done_q[c].pop_front();
        if (d.op == REQ_READ_SHARED) expect_rsp(d, RSP_DATA, -1, "streamed read");
      end
    end
    wait_quiet();
    while (l2_done_q[c].size() != 0) begin
      d = l2_done_q[c].pop_front();
      if (d.op == REQ_READ_SHARED) expect_rsp(d, RSP_DATA, -1, "streamed read");
    end
  endtask

  // A COMMIT that moves the partition of a stream from way A to way B while its prefetch fills
  // are open. Every other way of the prepared sets keeps its line.
  task automatic test_pf_commit();
    localparam int WAY_A = 3;
    localparam int WAY_B = 9;
    localparam int TARGETS = 32;
    addr_t first;
    addr_t fills[TARGETS][16];
    int second_half_b;
    l2_done_t d;
    pf_count_t c0;
    pf_begin();
    first = pf_line(PF_PAGE, 0);

    // Place line k of every target's set in way k, through a mask of that way alone
    for (int j = 0; j < TARGETS; j++)
      for (int k = 0; k < 16; k++) begin
        int n;
        n = 1 + k;
        fills[j][k] = line_in_set(set_of(first + 2 + j), slice_of(first + 2 + j), n);
        if (fills[j][k] == first + 2 + j) fills[j][k] = line_in_set(set_of(first + 2 + j),
                                                                  slice_of(first + 2 + j), 40);
      end
    $display("[%0d] filling the sets of %0d prefetch targets way by way", cycle, TARGETS);
    for (int k = 0; k < 16; k++) begin
      pf_masks(16'(1) << k, 16'h0000);
      for (int j = 0; j < TARGETS; j++) l2_req(j % C, REQ_READ_SHARED, fills[j][k], 0, 1);
      wait_quiet();
      for (int j = 0; j < TARGETS; j++) l2_req(j % C, REQ_EVICT, fills[j][k], 0, 1);
      wait_quiet();
      for (int c = 0; c < C; c++) l2_done_q[c].delete();
    end

    // Stream in partition 2 on way A, and move it to way B while the fills are open
    for (int p = 0; p < PARTS; p++)
      bw_reg_write(REG_SHADOW_MASK0 + 12'(4 * p), p == 2 ? 32'(1 << WAY_A) : 32'h0001);
    bw_commit("giving partition 2 way A");
    mem_lat_min = 120;
    mem_lat_max = 120;
    pf_settings(2'b01, 16, PF_PAGE, PF_PAGE);
    pf_counters(c0);
    pf_train(0, first, 2);
    tick(30);
    $display("[%0d] commit moving partition 2 to way B under %0d prefetch fills", cycle,
             pf_read_log.size());
    bw_reg_write(REG_SHADOW_MASK0 + 12'd8, 32'(1 << WAY_B));
    bw_commit("moving partition 2 to way B");

    // Read the first half, which advances the stream over the second half
    for (int j = 0; j < TARGETS / 2; j++) begin
      l2_op(0, REQ_READ_SHARED, first + 2 + j, d, 0, 2);
      expect_rsp(d, RSP_DATA, -1, "streamed read across the commit");
      l2_op(0, REQ_EVICT, first + 2 + j, d, 0, 2);
    end

    // The commit clears the stream, so the read of the first target starts a new one, which
    // the second makes live. It issues DISTANCE lines from the third, all but the last two
    // already present or filling, and each later read of the first half issues one more.
    pf_expect("after the stream across the commit", c0, TARGETS + 14, 14, TARGETS);
    pf_off();

    // Way 15 of partition 1 only takes misses, after it has been checked
    pf_masks(16'h8000, 16'h0000);
    second_half_b = 0;
    for (int j = 0; j < TARGETS; j++) begin
      bit hit[16];
      int lost;
      for (int kk = 15; kk >= 0; kk--) begin
        int reads;
        reads = pf_reads_of(fills[j][kk], 0);
        l2_op(j % C, REQ_READ_SHARED, fills[j][kk], d, 0, 1);
        hit[kk] = pf_reads_of(fills[j][kk], 0) == reads;
        l2_op(j % C, REQ_EVICT, fills[j][kk], d, 0, 1);
      end
      lost = 0;
      for (int k = 0; k < 16; k++) begin
        if (k == WAY_A || k == WAY_B) continue;
        if (!hit[k]) lost++;
      end
      check(lost == 0, $sformatf("set of target %h lost %0d lines outside ways A and B", first + 2 + j,
                                 lost));
      if (j < TARGETS / 2)
        check(hit[WAY_A] != hit[WAY_B], $sformatf(
              "set of target %h: way A %s and way B %s, exactly one must be replaced", first + 2 + j,
              hit[WAY_A] ? "kept" : "replaced", hit[WAY_B] ? "kept" : "replaced"));
      else begin
        check(hit[WAY_A], $sformatf(
              "set of target %h: way A replaced by a prefetch after the commit", first + 2 + j));
        if (!hit[WAY_B]) second_half_b++;
      end
    end
    check(second_half_b == TARGETS / 2, $sformatf(
          "%0d of %0d prefetches after the commit replaced way B", second_half_b, TARGETS / 2));
    pf_masks(16'hFFFF, 16'h0000);
    bw_reg_write(REG_SHADOW_MASK0 + 12'd8, 32'hFFFF);
    bw_commit("restoring partition 2");
    pf_end();
  endtask

  // Reset in mid-stream with prefetch fills open, then a read and an APB access in the first
  // cycle after it
  task automatic test_pf_reset();
    int pos;
    bit [31:0] v;
    bit err;
    l2_done_t d;
    pf_count_t c;
    addr_t x;
    pf_begin();
    mem_lat_min = 60;
    mem_lat_max = 60;
    pf_settings(2'b01, 8, PF_PAGE, PF_PAGE + 1);
    pos = 0;
    pf_stream(0, PF_PAGE, 2, pos, 40);
    for (int i = 0; i < 3; i++) begin
      l2_req(0, REQ_READ_SHARED, pf_line(PF_PAGE, pos), 0);
      pos++;
      tick(16);
    end
    tick(20);
    $display("[%0d] reset asserted with %0d prefetch reads seen, the stream at line %0d", cycle,
             pf_reads_seen, pos);
    #3;
    rst_n = 1'b0;
    for (int c = 0; c < C; c++) begin
      l2_cmd_q[c].delete();
      l2_done_q[c].delete();
    end
    tick(8);
    ref_model.reset_from_memory();
    x = pf_line(PF_PAGE, pos);
    l2_req(1, REQ_READ_SHARED, x, 0);
    rst_n = 1'b1;
    $display("[%0d] reset released, first-cycle accesses", cycle);
    apb_read(REG_PF_CTRL, v, err);
    check(!err && v == PF_CTRL_RESET, $sformatf(
          "PF_CTRL reads %h (error %0d) in the first access after reset", v, err));
    l2_wait(1, d);
    expect_rsp(d, RSP_DATA, GNT_E, "read of the region in the first cycle after reset");
    l2_op(1, REQ_EVICT, x, d);
    for (int k = 0; k < PF_SETTINGS; k++) begin
      bw_reg_read(REG_SHADOW_PF0_BASE + 12'(4 * k), v);
      check(v == (k == PF_CTRL_INDEX ? PF_CTRL_RESET : 0), $sformatf(
            "shadow prefetch register %0d reads %h after reset", k, v));
    end
    pf_check_committed("after reset");
    pf_counters(c);
    check(c == '{default: 0}, $sformatf("prefetch counters %0d %0d %0d %0d after reset",
                                        c.issued, c.dropped, c.reads, c.late));

    // Nothing is fetched ahead of a reader after reset until a region is enabled again
    pf_stream(2, PF_PAGE, 2, pos, 16);
    check(pf_reads_seen == 0, $sformatf("%0d prefetch reads after reset with nothing enabled",
                                        pf_reads_seen));
    pf_settings(2'b01, 8, PF_PAGE, PF_PAGE + 1);
    pf_stream(2, PF_PAGE, 2, pos, 40);
    pf_balance("stream after reset", c);
    check(c.reads != 0, "no prefetch read memory after reset and a new commit");
    pf_end();
  endtask

  // Slowed range operations over live streams. Four readers stream through the first pages of
  // the range, whose lines lie in every slice. The pages after them give one slice slow work,
  // dirty lines whose writes are answered late on B or lines held by cores whose snoop answers
  // come late, so the operation runs long after the other slices have scanned their sets.
  localparam int PF_MNT_READERS = 4;
  localparam int PF_MNT_READER_PAGES = 2;
  localparam int PF_MNT_DIRTY_PAGES = 8;
  localparam int PF_MNT_HELD_PAGES = 8;
  localparam int PF_MNT_DIST = 8;
  localparam int PF_MNT_TRAIN = 4;
  localparam int PF_MNT_READS = 96;
  localparam int PF_MNT_READ_GAP = 40;
  localparam int PF_MNT_B_LAT = 4000;
  localparam int PF_MNT_SNOOP_HOLD = 400;
  localparam int PF_MNT_GAP_FLOOR = 100;

  // Cycle of the START write, cycle of DONE, and the lines that cores read in between
  longint unsigned pf_mnt_start;
  longint unsigned pf_mnt_done;
  bit pf_mnt_read[addr_t];
  bit pf_mnt_watching;

  // First page, work pages and slowed slice of the case that runs
  bit [31:0] pf_mnt_base;
  int pf_mnt_work_pages;
  int pf_mnt_slice;

  function automatic bit [31:0] pf_mnt_page(int n);
    return pf_mnt_base + 32'(n);
  endfunction

  function automatic bit [31:0] pf_mnt_last_page();
    return pf_mnt_page(PF_MNT_READERS * PF_MNT_READER_PAGES + pf_mnt_work_pages - 1);
  endfunction

  function automatic addr_t pf_mnt_reader_line(int r, int i);
    return pf_line(pf_mnt_page(r * PF_MNT_READER_PAGES), i);
  endfunction

  function automatic addr_t pf_mnt_work_line(int i);
    return pf_line(pf_mnt_page(PF_MNT_READERS * PF_MNT_READER_PAGES), i);
  endfunction

  // Readers are cores 4 to 7, so that cores 0 to 3 can hold the work lines
  function automatic int pf_mnt_reader_core(int r);
    return C - PF_MNT_READERS + r;
  endfunction

  // Note DONE from irq, which ERR_ENABLE.MNT_DONE raises one cycle after it
  task automatic pf_mnt_watch_done();
    pf_mnt_done = 0;
    pf_mnt_watching = 1;
    fork
      begin
        while (irq !== 1'b1 && pf_mnt_watching) @(posedge clk);
        if (pf_mnt_watching) pf_mnt_done = cycle - 1;
        pf_mnt_watching = 0;
      end
    join_none
  endtask

  // Read n lines of each reader's pages from a position, a line per reader every
  // PF_MNT_READ_GAP cycles, each evicted after its data
  task automatic pf_mnt_readers(int from, int n, bit note);
    l2_done_t d;
    bit busy;
    for (int i = from; i < from + n; i++) begin
      for (int r = 0; r < PF_MNT_READERS; r++) begin
        l2_req(pf_mnt_reader_core(r), REQ_READ_SHARED, pf_mnt_reader_line(r, i), 0);
        l2_req(pf_mnt_reader_core(r), REQ_EVICT, pf_mnt_reader_line(r, i), 0);
        if (note) pf_mnt_read[pf_mnt_reader_line(r, i)] = 1;
      end
      tick(PF_MNT_READ_GAP);
      for (int r = 0; r < PF_MNT_READERS; r++)
      while (l2_done_q[pf_mnt_reader_core(r)].size() != 0) begin
        d = l2_done_q[pf_mnt_reader_core(r)].pop_front();
        if (d.op == REQ_READ_SHARED) expect_rsp(d, RSP_DATA, -1, "streamed read");
      end
    end

    // Wait for the readers alone, because the holders of the work lines answer late
    do begin
      tick();
      busy = 0;
      for (int r = 0; r < PF_MNT_READERS; r++)
      busy |= l2_busy[pf_mnt_reader_core(r)] != 0 || l2_cmd_q[pf_mnt_reader_core(r)].size() != 0;
    end while (busy);
    for (int r = 0; r < PF_MNT_READERS; r++)
    while (l2_done_q[pf_mnt_reader_core(r)].size() != 0) begin
      d = l2_done_q[pf_mnt_reader_core(r)].pop_front();
      if (d.op == REQ_READ_SHARED) expect_rsp(d, RSP_DATA, -1, "streamed read");
    end
  endtask

  // Make every work line of the slowed slice LLC dirty with no holder, or held shared by one
  // of cores 0 to 3
  task automatic pf_mnt_work(bit held);
    int n;
    n = 0;
    for (int i = 0; i < 64 * pf_mnt_work_pages; i++) begin
      int c;
      if (slice_of(pf_mnt_work_line(i)) != pf_mnt_slice) continue;
      c = n % PF_MNT_READERS;
      n++;
      if (held) l2_req(c, REQ_READ_SHARED, pf_mnt_work_line(i));
      else begin
        l2_req(c, REQ_READ_UNIQUE, pf_mnt_work_line(i));
        l2_req(c, CMD_STORE, pf_mnt_work_line(i));
        l2_req(c, REQ_WRITE_BACK, pf_mnt_work_line(i));
      end
    end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
  endtask

  // Cycles from START to DONE at which the operation acted on a work line of a slice: memory
  // writes, or snoops taken by cores 0 to 3
  function automatic void pf_mnt_effects(bit snoops, int slice, ref longint unsigned at[$]);
    at.delete();
    if (!snoops) begin
      foreach (mem_addr_log[i])
      if (mem_addr_log[i].write && mem_addr_log[i].slice == slice) at.push_back(mem_addr_log[i].at);
    end else begin
      foreach (isl_llc_tb.g_l2[0].u_l2.snoop_log[i])
      if (slice_of(isl_llc_tb.g_l2[0].u_l2.snoop_log[i].line) == slice)
        at.push_back(isl_llc_tb.g_l2[0].u_l2.snoop_log[i].seen);
      foreach (isl_llc_tb.g_l2[1].u_l2.snoop_log[i])
      if (slice_of(isl_llc_tb.g_l2[1].u_l2.snoop_log[i].line) == slice)
        at.push_back(isl_llc_tb.g_l2[1].u_l2.snoop_log[i].seen);
      foreach (isl_llc_tb.g_l2[2].u_l2.snoop_log[i])
      if (slice_of(isl_llc_tb.g_l2[2].u_l2.snoop_log[i].line) == slice)
        at.push_back(isl_llc_tb.g_l2[2].u_l2.snoop_log[i].seen);
      foreach (isl_llc_tb.g_l2[3].u_l2.snoop_log[i])
      if (slice_of(isl_llc_tb.g_l2[3].u_l2.snoop_log[i].line) == slice)
        at.push_back(isl_llc_tb.g_l2[3].u_l2.snoop_log[i].seen);
    end
    at = at.find(t) with (t >= pf_mnt_start && t <= pf_mnt_done);
    at.sort();
  endfunction

  // Set or clear the slowing: late B on every memory write, or late snoop answers
  function automatic void pf_mnt_slow(bit snoops, bit on);
    if (!snoops) mem_b_lat = on ? PF_MNT_B_LAT : 10;
    else begin
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = on ? PF_MNT_SNOOP_HOLD : 0;
      isl_llc_tb.g_l2[1].u_l2.snoop_hold = on ? PF_MNT_SNOOP_HOLD : 0;
      isl_llc_tb.g_l2[2].u_l2.snoop_hold = on ? PF_MNT_SNOOP_HOLD : 0;
      isl_llc_tb.g_l2[3].u_l2.snoop_hold = on ? PF_MNT_SNOOP_HOLD : 0;
    end
  endfunction

  // One range operation over the readers' and work pages while the readers stream, slowed by
  // late B answers (snoops clear) or late snoop answers (snoops set)
  task automatic pf_mnt_case(int op, bit snoops, bit [31:0] base, int slice, string what);
    bit err;
    int unsigned took;
    int reads;
    int fetched;
    int in_slice[MAX_SLICES];
    longint unsigned readers_end;
    longint unsigned t0;
    pf_count_t c0;
    pf_count_t c1;
    pf_count_t c2;
    pf_mnt_base = base;
    pf_mnt_work_pages = snoops ? PF_MNT_HELD_PAGES : PF_MNT_DIRTY_PAGES;
    pf_mnt_slice = slice;
    $display("[%0d] %s: work lines of slice %0d %s", cycle, what, slice,
             snoops ? "held shared by cores 0 to 3" : "LLC dirty with no holder");
    pf_mnt_work(snoops);

    $display("[%0d] %s: region over pages %h to %h, DISTANCE %0d, %0d readers trained", cycle,
             what, pf_mnt_page(0), pf_mnt_last_page(), PF_MNT_DIST, PF_MNT_READERS);
    pf_settings(2'b01, PF_MNT_DIST, pf_mnt_page(0), pf_mnt_last_page());
    pf_mnt_readers(0, PF_MNT_TRAIN, 0);

    // Start with no prefetch in flight, so that every prefetch read after START comes from a
    // prefetch that entered a tag pipeline during the operation
    pf_balance($sformatf("%s: streams trained", what), c0);
    tick(200);

    // Let only DONE raise irq
    pf_mnt_slow(snoops, 1);
    bw_reg_write(REG_ERR_ENABLE, 32'h100);
    pf_mnt_read.delete();
    pf_mnt_watch_done();
    pf_mnt_start = cycle;
    mnt_start(op, 1, 0, 0, 0, pf_mnt_page(0), pf_mnt_last_page(), err);
    check(!err, $sformatf("%s refused", what));
    $display("[%0d] %s started", cycle, what);

    // Keep reading ahead of the streams while the walkers wait
    tick(20);
    pf_mnt_readers(PF_MNT_TRAIN, PF_MNT_READS, 1);
    readers_end = cycle;
    reads = PF_MNT_READERS * PF_MNT_READS;
    tick(100);
    check(pf_mnt_done == 0, $sformatf(
          "%s: DONE %0d cycles after START, before the readers stopped at %0d", what,
          pf_mnt_done - pf_mnt_start, readers_end - pf_mnt_start));
    pf_balance($sformatf("%s: readers stopped", what), c1);
    check(c1.issued - c0.issued >= reads / 2, $sformatf(
          "%s: %0d prefetches offered to the slices for %0d reads during the operation", what,
          c1.issued - c0.issued, reads));
    check(c1.dropped - c0.dropped == c1.issued - c0.issued && c1.reads == c0.reads, $sformatf(
          "%s: while it ran %0d prefetches were issued, %0d dropped and %0d read memory", what,
          c1.issued - c0.issued, c1.dropped - c0.dropped, c1.reads - c0.reads));

    // Wait for DONE and look at what reached memory meanwhile
    mnt_wait(400000, took);
    t0 = cycle;
    while (pf_mnt_done == 0 && cycle - t0 < 10) tick();
    check(pf_mnt_done != 0, "no irq after DONE with ERR_ENABLE.MNT_DONE set");
    pf_mnt_watching = 0;
    $display("[%0d] %s: DONE %0d cycles after START", cycle, what, pf_mnt_done - pf_mnt_start);
    fetched = 0;
    in_slice = '{default: 0};
    foreach (pf_read_log[i])
    if (pf_read_log[i].at >= pf_mnt_start && pf_read_log[i].at <= pf_mnt_done) begin
      if (fetched < 8)
        $display("[%0d] %s: prefetch read of line %h in slice %0d, %0d cycles after START",
                 cycle, what, pf_read_log[i].line, pf_read_log[i].slice,
                 pf_read_log[i].at - pf_mnt_start);
      fetched++;
      in_slice[pf_read_log[i].slice]++;
    end
    for (int sl = 0; sl < P_SLICES; sl++)
      check(in_slice[sl] == 0, $sformatf(
            "%s: %0d prefetch reads in %s slice %0d between START and DONE", what, in_slice[sl],
            sl == slice ? "the slowed" : "the unslowed", sl));

    // Check that the walker of the slowed slice was held up
    begin
      longint unsigned at[$];
      longint unsigned gap;
      pf_mnt_effects(snoops, slice, at);
      gap = 0;
      for (int k = 1; k < at.size(); k++) if (at[k] - at[k-1] > gap) gap = at[k] - at[k-1];
      $display("[%0d] %s: slice %0d, %0d %s during the operation, largest gap %0d cycles",
               cycle, what, slice, at.size(), snoops ? "snoops" : "memory writes", gap);
      check(gap >= PF_MNT_GAP_FLOOR, $sformatf(
            "%s: slice %0d, largest gap between the operation's %s %0d cycles, below %0d",
            what, slice, snoops ? "snoops" : "memory writes", gap, PF_MNT_GAP_FLOOR));
    end
    apb_write(REG_MNT_STATUS, 32'h6, err);
    bw_reg_write(REG_ERR_ENABLE, 32'h3F);
    pf_mnt_slow(snoops, 0);

    // The streams are full, so nothing is issued once the readers have stopped
    pf_balance($sformatf("%s: after DONE", what), c2);
    check(c2 == c1, $sformatf(
          "%s: prefetch counters moved after the readers stopped: issued %0d, dropped %0d, reads %0d",
          what, c2.issued - c1.issued, c2.dropped - c1.dropped, c2.reads - c1.reads));
    pf_off();
    if (op == MNT_INVALIDATE) pf_mnt_probe(what);
    flush_all();
  endtask

  // Read every line of the readers' pages that no core read since START, with the regions
  // disabled, and expect each read to miss
  task automatic pf_mnt_probe(string what);
    longint unsigned t0;
    int probes;
    int present;
    t0 = cycle;
    probes = 0;
    for (int r = 0; r < PF_MNT_READERS; r++)
      for (int i = 0; i < 64 * PF_MNT_READER_PAGES; i++) begin
        addr_t x;
        x = pf_mnt_reader_line(r, i);
        if (pf_mnt_read.exists(x)) continue;
        l2_req(pf_mnt_reader_core(probes % PF_MNT_READERS), REQ_READ_SHARED, x, 0);
        l2_req(pf_mnt_reader_core(probes % PF_MNT_READERS), REQ_EVICT, x, 0);
        probes++;
      end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    present = 0;
    for (int r = 0; r < PF_MNT_READERS; r++)
      for (int i = 0; i < 64 * PF_MNT_READER_PAGES; i++) begin
        addr_t x;
        x = pf_mnt_reader_line(r, i);
        if (pf_mnt_read.exists(x) || pf_reads_of(x, t0) != 0) continue;
        if (present < 8) $display("[%0d] %s: line %h present after DONE", cycle, what, x);
        present++;
      end
    $display("[%0d] %s: %0d lines of the readers' pages probed, %0d present", cycle, what,
             probes, present);
    check(probes != 0 && present == 0, $sformatf(
          "%s: %0d of %0d lines that no core read since START present after DONE", what,
          present, probes));
  endtask

  // Range INVALIDATE slowed by late B answers, then range RECALL slowed by late snoop answers
  task automatic test_pf_mnt_slow();
    pf_begin();
    mem_lat_min = 40;
    mem_lat_max = 40;
    mem_ready_pct = 100;
    pf_mnt_case(MNT_INVALIDATE, 0, PF_PAGE + 32'h100, P_SLICES - 1,
                "range INVALIDATE with B late");
    pf_mnt_case(MNT_RECALL, 1, PF_PAGE + 32'h200, 1 % P_SLICES,
                "range RECALL with snoop answers late");
    pf_end();
  endtask

  `ISL_TEST("pf_merge_stash", test_pf_merge_stash())
  `ISL_TEST("pf_stash_over", test_pf_stash_over())
  `ISL_TEST("pf_first_beat", test_pf_first_beat())
  `ISL_TEST("pf_mshr_full", test_pf_mshr_full())
  `ISL_TEST("pf_drops", test_pf_drops())
  `ISL_TEST("pf_fill_errors", test_pf_fill_errors())
  `ISL_TEST("pf_window", test_pf_window())
  `ISL_TEST("pf_commit", test_pf_commit())
  `ISL_TEST("pf_reset", test_pf_reset())
  `ISL_TEST("pf_mnt_slow", test_pf_mnt_slow())

  // Every prefetch issued is dropped or reads memory once the block is idle
  task automatic pf_end_check();
    pf_count_t v;
    pf_balance("at the end of the test", v);
  endtask

  // Random traffic with prefetching: the cores also walk a ring of whole pages, and commits
  // move the regions and DISTANCE over the ring, the stash lines and the core lines
  localparam bit [31:0] PF_RING_PAGE = 32'h1800;

  bit pf_churn;
  bit [31:0] pf_churn_pages[$];
  int unsigned pf_churn_commits;
  int unsigned pf_churn_refused;
  int unsigned pf_churn_settled;

  task automatic pf_traffic_start(int pages, int unsigned pct, bit [31:0] extra_pages[$]);
    seq_pool.delete();
    for (int i = 0; i < 64 * pages; i++) seq_pool.push_back(pf_line(PF_RING_PAGE, i));
    foreach (seq_pool[i]) all_lines.push_back(seq_pool[i]);
    l2_seq_pct = pct;
    pf_churn_pages.delete();
    for (int k = 0; k < pages; k++) pf_churn_pages.push_back(PF_RING_PAGE + k);
    foreach (extra_pages[k]) pf_churn_pages.push_back(extra_pages[k]);
    pf_churn = 1;
    $display("[%0d] cores walk a ring of %0d lines in %0d%% of their actions, regions over %0d pages",
             cycle, seq_pool.size(), pct, pf_churn_pages.size());
  endtask

  task automatic pf_traffic_stop(string what);
    l2_seq_pct = 0;
    pf_churn = 0;
    $display("[%0d] %s: %0d prefetch setting changes, %0d illegal ones refused, %0d settled",
             cycle, what, pf_churn_commits, pf_churn_refused, pf_churn_settled);
  endtask

  // Change one prefetch setting in the shadow registers: a region moved over the churn pages
  // and enabled, a region disabled, or DISTANCE. Only the registers that change are written.
  task automatic pf_random_shadow();
    bit [31:0] v[PF_SETTINGS];
    int r;
    v = pf_shadow;
    r = rnd(2);
    case (rnd(4))
      0, 1: begin
        int first;
        first = rnd(pf_churn_pages.size());
        v[2*r] = pf_churn_pages[first];
        v[2*r+1] = v[2*r];
        for (int k = first + 1; k < pf_churn_pages.size() && rnd(2); k++)
          if (pf_churn_pages[k] == v[2*r+1] + 1) v[2*r+1]++;
        v[PF_CTRL_INDEX][PF_CTRL_EN_LSB+r] = 1;
      end
      2: v[PF_CTRL_INDEX][PF_CTRL_EN_LSB+r] = 0;
      default: v[PF_CTRL_INDEX][PF_CTRL_DIST_LSB+:PF_DIST_W] = PF_DIST_W'(1 + rnd(32));
    endcase
    pf_write_changed(v);
    pf_churn_commits++;
  endtask

  // Write an illegal prefetch setting over the shadow registers, keeping the legal ones
  task automatic pf_illegal_shadow(output bit [31:0] keep[PF_SETTINGS]);
    keep = pf_shadow;
    if (rnd(2)) pf_write_shadow(2'b01, 1 + rnd(32), pf_churn_pages[0] + 1, pf_churn_pages[0], 0, 0);
    else pf_write_shadow(2'b10 | 2'(rnd(2)), rnd(2) ? 0 : 33 + rnd(31), pf_churn_pages[0],
                         pf_churn_pages[0], pf_churn_pages[0], pf_churn_pages[0]);
  endtask

  // Write the shadow prefetch registers that differ from what the block holds
  task automatic pf_write_changed(bit [31:0] want[PF_SETTINGS]);
    for (int k = 0; k < PF_SETTINGS; k++)
      if (want[k] != pf_shadow[k]) bw_reg_write(REG_SHADOW_PF0_BASE + 12'(4 * k), want[k]);
  endtask

  // A commit with an illegal prefetch setting must be refused, whatever else it carries
  task automatic pf_random_refusal();
    bit [31:0] keep[PF_SETTINGS];
    bit err;
    pf_illegal_shadow(keep);
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, "commit with an illegal prefetch setting accepted under traffic");
    if (err) pf_churn_refused++;
    pf_write_changed(keep);
  endtask

  // Forget the regions of earlier commits when the counters show nothing in flight
  task automatic pf_try_settle();
    pf_count_t a;
    pf_count_t b;
    pf_counters(a);
    tick(20);
    pf_counters(b);
    if (a == b && a.issued == a.dropped + a.reads) begin
      pf_settled();
      pf_churn_settled++;
    end
  endtask
