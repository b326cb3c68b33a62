// Bandwidth limit measurements and random limits

  // Random limits of the random tests, enabled from limit_churn_begin to limit_churn_end
  bit limit_churn_on;
  longint unsigned limit_churn_begin;
  longint unsigned limit_churn_end;
  bit [31:0] limit_committed[8];
  int unsigned limit_commits;
  int unsigned limit_sets;
  int unsigned limit_ends[4];
  int unsigned limit_low_rates;
  int unsigned limit_refusals;
  int unsigned limit_held_samples;
  int unsigned limit_held_seen;

  // Legal limit with the end values weighted up. A disabled limit carries any fields, which
  // must not be checked. Rates below floor are raised to it.
  function automatic bit [31:0] random_limit(int unsigned enable_pct, int unsigned floor = 1);
    int unsigned rate;
    int unsigned burst;
    int unsigned r;
    if (rnd(100) >= enable_pct) return bw_value(0, rnd(1 << BW_RATE_W), rnd(1 << BW_BURST_W));
    r = rnd(100);
    if (r < 8) rate = 1;
    else if (r < 15) rate = 2;
    else if (r < 30) rate = BW_RATE_MAX;
    else rate = 1 + rnd(BW_RATE_MAX);
    if (rate < floor) rate = floor;
    r = rnd(100);
    if (r < 20) burst = BW_BURST_MIN;
    else if (r < 40) burst = 255;
    else burst = BW_BURST_MIN + rnd(256 - BW_BURST_MIN);
    return bw_value(1, rate, burst);
  endfunction

  // Enabled limit that a COMMIT must refuse: RATE 0, RATE above 2,048 or BURST below 4
  function automatic bit [31:0] illegal_limit();
    int unsigned kind;
    kind = rnd(3);
    case (kind)
      0: return bw_value(1, 0, BW_BURST_MIN + rnd(252));
      1: return bw_value(1, BW_RATE_MAX + 1 + rnd((1 << BW_RATE_W) - BW_RATE_MAX - 1), rnd(256));
      default: return bw_value(1, 1 + rnd(BW_RATE_MAX), rnd(BW_BURST_MIN));
    endcase
  endfunction

  function automatic string limit_text(bit [31:0] v);
    if (!v[BW_EN_BIT]) return "off";
    return $sformatf("RATE %0d BURST %0d", v[BW_RATE_LSB+:BW_RATE_W], v[BW_BURST_LSB+:BW_BURST_W]);
  endfunction

`ifndef ISL_TB_SELFTEST

  // A read held by a limit can outlast the hang bound of the property 7 twins. Stop them before
  // limits are committed, dropping the attempts in flight, and start them again once the limits
  // are off.
  bit reply_bound_stopped;

  task automatic reply_bound_stop();
`ifndef ISL_GATE_LEVEL
    if (!reply_bound_stopped) $assertkill(0, isl_llc_tb.u_dut.u_llc_formal_sva.g_core);
`endif
    reply_bound_stopped = 1;
  endtask

  task automatic reply_bound_start();
`ifndef ISL_GATE_LEVEL
    if (reply_bound_stopped) $asserton(0, isl_llc_tb.u_dut.u_llc_formal_sva.g_core);
`endif
    reply_bound_stopped = 0;
  endtask

  // Write one SHADOW_BW register
  task automatic limit_write_shadow(int p, bit [31:0] v);
    bit err;
    apb_write(REG_SHADOW_BW0 + 12'(4 * p), v, err);
    check(!err, $sformatf("write of SHADOW_BW%0d refused", p));
  endtask

  // Compare BW[p] with the committed model
  task automatic limit_check_committed(string what);
    bit [31:0] v;
    bit err;
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_BW0 + 12'(4 * p), v, err);
      check(!err && v == limit_committed[p], $sformatf(
            "%s: BW%0d reads %h, expected %h", what, p, v, limit_committed[p]));
    end
  endtask

  // Commit an illegal limit of partition p beside whatever else the shadow set holds, check
  // that nothing changed, then put the limit back
  task automatic limit_refused_commit(int p, bit [31:0] keep[8]);
    bit [31:0] old_commit;
    bit [31:0] new_commit;
    bit [31:0] bad;
    bit err;
    bad = illegal_limit();
    apb_read(REG_COMMIT, old_commit, err);
    limit_write_shadow(p, bad);
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, $sformatf(
          "commit of partition %0d limit %h (%s) not refused", p, bad, limit_text(bad)));
    apb_read(REG_COMMIT, new_commit, err);
    check(new_commit[7:0] == old_commit[7:0], $sformatf(
          "refused commit moved GEN from %0d to %0d", old_commit[7:0], new_commit[7:0]));
    limit_check_committed("after a refused commit");
    limit_write_shadow(p, keep[p]);
    limit_refusals++;
  endtask

  // Note whether any partition is held, as the crossbar sees it
  task automatic limit_sample_held();
    bit [31:0] v;
    bit err;
    apb_read(REG_BW_HELD, v, err);
    check(!err, "read of BW_HELD refused");
    limit_held_samples++;
    if (v != 0) limit_held_seen++;
  endtask

  // Limits are enabled between two cycles, from limit_churn_begin to limit_churn_end
  task automatic limit_churn_start(int unsigned begin_after, int unsigned end_after);
    limit_churn_on = 1;
    limit_churn_begin = cycle + begin_after;
    limit_churn_end = cycle + end_after;
    limit_commits = 0;
    limit_sets = 0;
    limit_ends = '{default: 0};
    limit_low_rates = 0;
    limit_refusals = 0;
    limit_held_samples = 0;
    limit_held_seen = 0;
  endtask

  function automatic bit limit_churn_active();
    return limit_churn_on;
  endfunction

  function automatic bit limit_churn_window();
    return cycle >= limit_churn_begin && cycle < limit_churn_end;
  endfunction

  // Write random limits for the next commit of the random tests, once in a while with a
  // refused commit before it. The first set holds every partition but one at RATE 1 and
  // BURST 4, that one at RATE 2,048 and BURST 255, and comes after a refused commit, so that
  // every run has them all and holds reads even where few of them miss. Outside the window
  // every limit is disabled.
  task automatic limit_random_shadow(output bit [31:0] next[8]);
    bit live;
    live = limit_churn_window();
    for (int p = 0; p < PARTS; p++)
      next[p] = live ? random_limit(30) : bw_value(0, rnd(1 << BW_RATE_W), rnd(1 << BW_BURST_W));
    if (live && limit_sets == 0) begin
      foreach (next[p]) next[p] = bw_value(1, 1, BW_BURST_MIN);
      next[rnd(PARTS)] = bw_value(1, BW_RATE_MAX, 255);
    end
    for (int p = 0; p < PARTS; p++)
      if (next[p][BW_EN_BIT] && next[p][BW_RATE_LSB+:BW_RATE_W] < 16) limit_low_rates++;
    if (live) reply_bound_stop();
    for (int k = 0; k < PARTS; k++) limit_write_shadow(k, next[k]);
    if (live && (limit_sets == 0 || rnd(6) == 0)) limit_refused_commit(rnd(PARTS), next);
  endtask

  // Account for an accepted commit of the random tests
  task automatic limit_random_accepted(bit [31:0] next[8]);
    limit_committed = next;
    limit_commits++;
    if (limit_churn_window()) begin
      limit_sets++;
      foreach (next[p]) begin
        if (!next[p][BW_EN_BIT]) continue;
        if (next[p][BW_RATE_LSB+:BW_RATE_W] == 1) limit_ends[0]++;
        if (next[p][BW_RATE_LSB+:BW_RATE_W] == BW_RATE_MAX) limit_ends[1]++;
        if (next[p][BW_BURST_LSB+:BW_BURST_W] == BW_BURST_MIN) limit_ends[2]++;
        if (next[p][BW_BURST_LSB+:BW_BURST_W] == 255) limit_ends[3]++;
      end
    end
    rc_wait_adopted("random limits");
    limit_check_committed("random limits");

    // A disabled limit holds nothing once adopted, and the reply bound holds again
    if (!limit_churn_window() && reply_bound_stopped) begin
      bit [31:0] v;
      bit err;
      tick(4);
      apb_read(REG_BW_HELD, v, err);
      check(!err && v == 0, $sformatf("BW_HELD reads %h with every limit disabled", v));
      reply_bound_start();
    end
  endtask

  // Wait for the next churn commit, cut short at the end of the limits. While limits are
  // enabled BW_HELD is sampled every 200 cycles, because holds of a partition that rarely
  // misses are short.
  task automatic limit_churn_wait(int unsigned planned);
    if (limit_churn_on && cycle < limit_churn_end && cycle + planned > limit_churn_end)
      planned = int'(limit_churn_end - cycle);
    while (planned > 200 && reply_bound_stopped) begin
      tick(200);
      planned -= 200;
      limit_sample_held();
    end
    tick(planned);
  endtask

  task automatic limit_churn_report(string what);
    $display(
        "[%0d] %s: %0d commits, %0d of them with limits, %0d limits below RATE 16, %0d commits refused, held at %0d of %0d samples",
        cycle, what, limit_commits, limit_sets, limit_low_rates, limit_refusals, limit_held_seen,
        limit_held_samples);
    $display(
        "[%0d] %s: limits committed with RATE 1 %0d, RATE 2048 %0d, BURST 4 %0d, BURST 255 %0d",
        cycle, what, limit_ends[0], limit_ends[1], limit_ends[2], limit_ends[3]);
    check(limit_sets != 0 && limit_refusals != 0, $sformatf(
          "%s: %0d limit sets committed and %0d refused", what, limit_sets, limit_refusals));
    check(limit_held_seen != 0, $sformatf("%s: no limit was ever seen holding reads", what));
    check(!reply_bound_stopped, $sformatf("%s: limits still enabled at the end", what));
    limit_churn_on = 0;
  endtask

`else

  // The behavioural home has no bandwidth limits
  task automatic limit_random_shadow(output bit [31:0] next[8]);
    foreach (next[p]) next[p] = 0;
  endtask

  task automatic limit_random_accepted(bit [31:0] next[8]);
  endtask

  task automatic limit_sample_held();
  endtask

  task automatic limit_churn_wait(int unsigned planned);
    tick(planned);
  endtask

  task automatic limit_churn_start(int unsigned begin_after, int unsigned end_after);
  endtask

  function automatic bit limit_churn_active();
    return 0;
  endfunction

  task automatic limit_churn_report(string what);
  endtask

`endif

`ifndef ISL_TB_SELFTEST

  // Measurement windows of the accuracy figure
  localparam int unsigned ACCURACY_SETTLE = 10000;
  localparam int unsigned ACCURACY_WINDOW = 100000;
  localparam int ACCURACY_PART = 5;
  localparam int ACCURACY_BURST = 32;

  // Streams of reads to lines never touched before, one per core
  bit stream_on[MAX_CORES];
  int unsigned stream_open[MAX_CORES];
  longint unsigned stream_done[MAX_CORES];
  longint unsigned stream_next[MAX_CORES];

  // Keep up to open_max reads of partition part open on core c. A clean stream reads with
  // ReadShared and keeps each line in E, so that a later miss evicts a clean line whose owner
  // answers the back-invalidation without data. A dirty stream reads with ReadUnique, stores
  // and writes the line back, so that the LLC copy is dirty when a later miss evicts it.
  task automatic miss_stream(int c, int part, bit dirty, addr_t base, int unsigned open_max);
    l2_done_t d;
    while (stream_on[c] || stream_open[c] != 0) begin
      while (l2_done_q[c].size() != 0) begin
        d = l2_done_q[c].pop_front();
        if (d.op == REQ_READ_SHARED || d.op == REQ_READ_UNIQUE) begin
          check(d.rsp == RSP_DATA && d.gnt == GNT_E, $sformatf(
                "core %0d: read of new line %h answered %0d grant %0d", c, d.line, d.rsp, d.gnt));
          stream_open[c]--;
          stream_done[c]++;
          if (dirty) begin
            l2_req(c, CMD_STORE, d.line);
            l2_req(c, REQ_WRITE_BACK, d.line);
          end
        end else if (d.op == REQ_WRITE_BACK) begin
          check(d.rsp == RSP_WRITE_GO, $sformatf(
                "core %0d: WriteBack of line %h answered %0d", c, d.line, d.rsp));
        end else if (d.op == CMD_STORE) begin
          check(d.rsp == 0, $sformatf("core %0d: store to line %h refused", c, d.line));
        end
      end
      while (stream_on[c] && stream_open[c] < open_max && l2_cmd_q[c].size() < 4) begin
        l2_req(c, dirty ? REQ_READ_UNIQUE : REQ_READ_SHARED,
               base + (addr_t'(c) << 24) + stream_next[c], int'(stream_next[c] % 2), part);
        stream_next[c]++;
        stream_open[c]++;
      end
      tick();
    end
  endtask

  task automatic start_streams(int first, int last, int part, bit dirty, addr_t base);
    for (int c = first; c <= last; c++) begin
      automatic int core = c;
      stream_on[c] = 1;
      fork
        miss_stream(core, part, dirty, base, REQ_CREDITS - 1);
      join_none
    end
  endtask

  task automatic stop_streams(int first, int last);
    for (int c = first; c <= last; c++) stream_on[c] = 0;
    for (int c = first; c <= last; c++) while (stream_open[c] != 0) tick();
  endtask

  function automatic longint unsigned stream_reads_done(int first, int last);
    longint unsigned n;
    n = 0;
    for (int c = first; c <= last; c++) n += stream_done[c];
    return n;
  endfunction

  // Enable or disable the limit of one partition and wait until every slice uses it
  task automatic set_limit(int p, bit [31:0] v, string what);
    bit err;
    limit_write_shadow(p, v);
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, $sformatf("%s: commit refused", what));
    rc_wait_adopted(what);
  endtask

  // Beats per 1,024 cycles in hundredths
  function automatic longint unsigned per_1024(longint unsigned beats, longint unsigned cycles);
    return cycles ? beats * 1024 * 100 / cycles : 0;
  endfunction

  function automatic string hundredths(longint unsigned v);
    return $sformatf("%0d.%02d", v / 100, v % 100);
  endfunction

  // Four cores of one partition miss on every read, limited to rate (0 for no limit). The
  // cache is first filled with lines of the same kind by all cores, unlimited, so that every
  // miss of the measurement evicts a valid line with the stated victim. With prefetch set, a
  // prefetch region covers the four cores' streams after the fill.
  task automatic test_bw_accuracy(int unsigned rate, bit dirty, bit prefetch = 0);
    string kind;
    longint unsigned slack;
    longint unsigned counters[4];
    longint unsigned counters0[4];
    longint unsigned ar0[MAX_SLICES];
    longint unsigned aw0[MAX_SLICES];
    longint unsigned reads0;
    longint unsigned ars;
    longint unsigned invs;
    longint unsigned invs0;
    longint unsigned reads;
    longint unsigned capacity;
    longint unsigned t0;
    longint unsigned window;
    addr_t base;
    kind = dirty ? "dirty victims" : "clean victims";
    if (prefetch) kind = {kind, ", rings prefetched"};
    slack = 4 * REQ_CREDITS + (prefetch ? 4 * PF_RING_DISTANCE : 0);
    base = addr_t'(64'h1000000);
    capacity = longint'(P_SLICES) * P_SETS * P_WAYS;
    l2_req_gap = 0;

    // Answer reads in 20 to 40 cycles. Four cores of 15 reads each move 1.25 x 384 beats per
    // 1,024 cycles with clean victims only while a read is open for less than about 64 cycles,
    // and a 20-to-80-cycle memory leaves them near 450.
    mem_ready_pct = 100;
    mem_lat_min = 20;
    mem_lat_max = 40;

    $display("[%0d] filling the cache: %0d lines, %s, eight cores", cycle, capacity * 5 / 4, kind);
    start_streams(0, C - 1, ACCURACY_PART, dirty, base);
    while (stream_reads_done(0, C - 1) < capacity * 5 / 4) tick(100);
    stop_streams(4, C - 1);
    $display("[%0d] cache filled, %0d reads, four cores of partition %0d go on", cycle,
             stream_reads_done(0, C - 1), ACCURACY_PART);

    // Clear the prefetch counters before the region is enabled
    // No prefetch can be in flight yet, so the counters balance at the end of the test. A clear
    // under traffic loses the issue of a prefetch that is dropped or read after the clear.
    if (prefetch) begin
      pf_counters_clear();
      pf_set_one(base, 4 << 24, PF_RING_DISTANCE, "region over the four streams");
    end

    if (rate != 0)
      set_limit(ACCURACY_PART, bw_value(1, rate, ACCURACY_BURST), $sformatf(
                "limit of partition %0d to RATE %0d", ACCURACY_PART, rate));
    tick(ACCURACY_SETTLE);

    // Measure at the memory ports
    for (int s = 0; s < P_SLICES; s++) begin
      ar0[s] = mem_port_ars[s];
      aw0[s] = mem_port_aws[s];
    end
    if (prefetch) pf_counters_read(counters0);
    reads0 = stream_reads_done(0, 3);
    invs0 = snp_seen[SNP_INV];
    t0 = cycle;
    for (int unsigned t = 0; t < ACCURACY_WINDOW; t += 10000) begin
      tick(10000);
      $display("[%0d] %0d reads done in the window", cycle, stream_reads_done(0, 3) - reads0);
    end
    window = cycle - t0;
    reads = stream_reads_done(0, 3) - reads0;
    ars = 0;
    for (int s = 0; s < P_SLICES; s++) ars += mem_port_ars[s] - ar0[s];

    // Every read missed, and each took the stated victim. A clean victim is held E by the core
    // that read it, so each miss sends one SNP_INV. A prefetch reads the line in place of the
    // miss and may run up to DISTANCE lines ahead of its stream.
    invs = snp_seen[SNP_INV] - invs0;
    $display("[%0d] %0d reads done, %0d AR handshakes, %0d SNP_INV", cycle, reads, ars, invs);
    check(ars + slack >= reads && ars <= reads + slack, $sformatf(
          "%0d reads done and %0d AR handshakes: not every read missed", reads, ars));
    if (prefetch) begin
      pf_counters_read(counters);
      foreach (counters[i]) counters[i] -= counters0[i];
      $display(
          "[%0d] %s, in the window: prefetches issued %0d, dropped %0d, memory reads %0d, late %0d",
          cycle, kind, counters[0], counters[1], counters[2], counters[3]);
      check(counters[2] != 0, $sformatf(
            "%s: no memory read was started by a prefetch in %0d AR handshakes", kind, ars));
    end
    if (dirty) check(invs == 0, $sformatf("%0d SNP_INV with dirty victims written back", invs));
    else
      check(invs + 4 * REQ_CREDITS >= ars && invs <= ars + 4 * REQ_CREDITS, $sformatf(
            "%0d SNP_INV for %0d misses: not every victim was a valid line held E", invs, ars));
    for (int s = 0; s < P_SLICES; s++) begin
      longint unsigned ar;
      longint unsigned aw;
      longint unsigned beats;
      longint unsigned per;
      ar = mem_port_ars[s] - ar0[s];
      aw = mem_port_aws[s] - aw0[s];
      beats = 2 * (ar + aw);
      per = per_1024(beats, window);
      $display("[%0d] slice %0d: %0d AR and %0d AW handshakes, %0d beats in %0d cycles", cycle, s,
               ar, aw, beats, window);
      if (dirty)
        check(aw * 100 >= ar * 98 && aw <= ar + 2 * REQ_CREDITS, $sformatf(
              "slice %0d: %0d AW for %0d AR, not a dirty victim for every miss", s, aw, ar));
      else check(aw == 0, $sformatf("slice %0d: %0d AW with clean victims", s, aw));
      if (rate != 0) begin
        bit ok;

        // Within 2% of RATE, in hundredths of a beat
        ok = per * 100 >= rate * 100 * 98 && per * 100 <= rate * 100 * 102;
        $display(
            "MEASURE bandwidth limit RATE %0d, %s, slice %0d: %s beats per 1024 cycles  target %0d within 2%% (%s to %s)  %s",
            rate, kind, s, hundredths(per), rate, hundredths(rate * 98), hundredths(rate * 102),
            ok ? "met" : "MISSED");
        check(ok, $sformatf(
              "RATE %0d, %s, slice %0d: %s beats per 1024 cycles", rate, kind, s, hundredths(per)));
      end else begin
        int unsigned rates[3] = '{128, 256, 384};
        foreach (rates[i]) begin
          bit ok;
          ok = per * 4 >= rates[i] * 100 * 5;
          $display(
              "MEASURE no limit, %s, slice %0d: %s beats per 1024 cycles  target >= %s (1.25 x RATE %0d)  %s",
              kind, s, hundredths(per), hundredths(rates[i] * 125), rates[i],
              ok ? "met" : "MISSED");
          check(ok, $sformatf(
                "no limit, %s, slice %0d: %s beats per 1024 cycles, below 1.25 x %0d",
                kind,
                s,
                hundredths(
                    per
                ),
                rates[i]
                ));
        end
      end
    end

    // Let the reads still open finish, then lift the limit
    stop_streams(0, 3);
    if (rate != 0) set_limit(ACCURACY_PART, 32'h0, "lifting the limit");
    wait_quiet();
    mem_ready_pct = 80;
    mem_lat_min = 20;
    mem_lat_max = 80;
    l2_req_gap = 2;
  endtask

  // Isolation of partition A (cores 0 and 1) from partition B (cores 2 to 7)
  localparam int ISOLATION_PART_A = 0;
  localparam int ISOLATION_PART_B = 1;
  localparam int ISOLATION_PART_TABLE = 2;
  localparam int ISOLATION_TABLE_LINES = 256;
  localparam int ISOLATION_A_PERIOD = 6;

  bit reader_on[2];
  int unsigned reader_open[2];
  bit reader_sampling;
  int unsigned isolation_lat_all[$];
  int unsigned isolation_lat_hit[$];
  int unsigned isolation_lat_miss[$];
  bit isolation_new_line[addr_t];
  int unsigned isolation_a_misses[MAX_SLICES];

  // Core c of partition A reads its table lines, every fourth read a line never touched before,
  // one read every ISOLATION_A_PERIOD cycles while it has fewer than 15 open
  task automatic table_reader(int c, addr_t table_lines[$], addr_t fresh_base);
    l2_done_t d;
    longint unsigned n;
    longint unsigned due;
    n   = 0;
    due = cycle;
    while (reader_on[c] || reader_open[c] != 0) begin
      while (l2_done_q[c].size() != 0) begin
        d = l2_done_q[c].pop_front();
        if (d.op != REQ_READ_SHARED) continue;
        check(d.rsp == RSP_DATA, $sformatf(
              "core %0d: read of line %h answered %0d", c, d.line, d.rsp));
        reader_open[c]--;
        if (reader_sampling && d.first > d.issued) begin
          int unsigned lat;
          lat = int'(d.first - d.issued - 1);
          isolation_lat_all.push_back(lat);
          if (isolation_new_line.exists(d.line)) begin
            isolation_lat_miss.push_back(lat);
            isolation_a_misses[slice_of(d.line)]++;
          end else isolation_lat_hit.push_back(lat);
        end
        l2_req(c, REQ_EVICT, d.line, 0, ISOLATION_PART_A);
      end
      if (reader_on[c] && cycle >= due && reader_open[c] < REQ_CREDITS - 1) begin
        addr_t x;
        if (n % 4 == 3) begin
          x = fresh_base + (addr_t'(c) << 24) + n / 4;
          isolation_new_line[x] = 1;
        end else begin
          x = table_lines[(n-n/4)%table_lines.size()];
        end
        l2_req(c, REQ_READ_SHARED, x, int'(n % 2), ISOLATION_PART_A);
        reader_open[c]++;
        n++;
        due = cycle + ISOLATION_A_PERIOD;
      end
      tick();
    end
  endtask

  // One run: A reads its table while B streams misses with the given limit, or is idle
  task automatic isolation_run(string name, bit with_b, bit [31:0] b_limit, addr_t a_fresh,
                               addr_t b_base, addr_t table_lines[2][$], output int unsigned p99,
                               output int unsigned hit_p99, output int unsigned hits);
    longint unsigned ar0[MAX_SLICES];
    longint unsigned b0;
    longint unsigned t0;
    $display("[%0d] isolation run %s", cycle, name);
    set_limit(ISOLATION_PART_B, b_limit, $sformatf("limit of partition B for %s", name));
    if (with_b) start_streams(2, C - 1, ISOLATION_PART_B, 0, b_base);
    for (int c = 0; c < 2; c++) begin
      automatic int core = c;
      reader_on[c] = 1;
      fork
        table_reader(core, table_lines[core], a_fresh);
      join_none
    end
    tick(2000);

    isolation_lat_all.delete();
    isolation_lat_hit.delete();
    isolation_lat_miss.delete();
    for (int s = 0; s < P_SLICES; s++) begin
      ar0[s] = mem_port_ars[s];
      isolation_a_misses[s] = 0;
    end
    b0 = stream_reads_done(2, C - 1);
    t0 = cycle;
    isl_tb_mem_pkg::mem_shared_clear_stats();
    reader_sampling = 1;
    tick(run_cycles);
    reader_sampling = 0;

    p99 = percentile(isolation_lat_all, 99);
    hit_p99 = percentile(isolation_lat_hit, 99);
    hits = isolation_lat_hit.size();
    $display("[%0d] %s: A made %0d reads, %0d hits and %0d misses, B completed %0d reads", cycle,
             name, isolation_lat_all.size(), isolation_lat_hit.size(), isolation_lat_miss.size(),
             stream_reads_done(2, C - 1) - b0);

    // Give B the read beats that A's misses did not take
    for (int s = 0; s < P_SLICES; s++) begin
      longint unsigned ar;
      ar = mem_port_ars[s] - ar0[s];
      $display("[%0d] %s: slice %0d read beats per 1024 cycles: %s in all, %s of B", cycle, name,
               s, hundredths(per_1024(2 * ar, cycle - t0)), hundredths(
               per_1024(2 * (ar > isolation_a_misses[s] ? ar - isolation_a_misses[s] : 0),
                        cycle - t0)));
    end
    if (isl_tb_mem_pkg::mem_shared) begin
      longint unsigned served;
      served = isl_tb_mem_pkg::mem_shared_served;
      $display(
          "[%0d] %s: shared memory served %0d transfers (%0d%% busy), queue wait mean %0d.%0d, max %0d cycles",
          cycle, name, served,
          served * 2 * 1024 * 100 / (longint'(isl_tb_mem_pkg::mem_shared_rate) * (cycle - t0)),
          served ? isl_tb_mem_pkg::mem_shared_wait_sum / served : 0,
          served ? isl_tb_mem_pkg::mem_shared_wait_sum * 10 / served % 10 : 0,
          isl_tb_mem_pkg::mem_shared_wait_max);
    end
    $display(
        "[%0d] %s: A first beat p50 %0d, p99 %0d, max %0d; hits p99 %0d; misses p50 %0d, p99 %0d",
        cycle, name, percentile(isolation_lat_all, 50), p99, maximum(isolation_lat_all), hit_p99,
        percentile(isolation_lat_miss, 50), percentile(isolation_lat_miss, 99));
    check(
        isolation_lat_miss.size() * 5 >= isolation_lat_all.size() && isolation_lat_miss.size() * 3 <= isolation_lat_all.size(),
        $sformatf(
        "%s: %0d of %0d reads of A were misses, not one in four",
        name,
        isolation_lat_miss.size(),
        isolation_lat_all.size()
        ));

    for (int c = 0; c < 2; c++) reader_on[c] = 0;
    if (with_b) stop_streams(2, C - 1);
    for (int c = 0; c < 2; c++) while (reader_open[c] != 0) tick();
    set_limit(ISOLATION_PART_B, 32'h0, $sformatf("lifting the limit after %s", name));
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
  endtask

  // With shared set, the four memory ports share one service rate, so that B's traffic also
  // reaches A through the memory queue
  task automatic test_bw_isolation(bit shared);
    string mode;
    bit [15:0] masks[8];
    addr_t table_lines[2][$];
    int unsigned alone;
    int unsigned alone_hit;
    int unsigned limited;
    int unsigned limited_hit;
    int unsigned limited_hits;
    int unsigned open;
    int unsigned open_hit;
    int unsigned hits;
    l2_req_gap = 0;

    // Share the memory
    mode = "";
    if (shared) begin
      isl_tb_mem_pkg::mem_shared = 1;
      mode = ", shared memory";
      $display("[%0d] memory ports share %0d beats per 1024 cycles, fixed latency %0d cycles",
               cycle, isl_tb_mem_pkg::mem_shared_rate, isl_tb_mem_pkg::mem_shared_fixed);
    end

    // Keep the table of A in ways of its own, so that neither partition's misses evict it
    foreach (masks[p]) masks[p] = 16'hFFFF;
    masks[ISOLATION_PART_TABLE] = 16'h000F;
    masks[ISOLATION_PART_A] = 16'h00F0;
    masks[ISOLATION_PART_B] = 16'hFF00;
    commit_masks(masks, 16'h0000);
    rc_wait_adopted("partition masks");

    // Place each A core's half of the table
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < ISOLATION_TABLE_LINES / 2; i++)
        table_lines[c].push_back(addr_t'(64'h800000) + 2 * i + c);
    $display("[%0d] placing a table of %0d lines", cycle, ISOLATION_TABLE_LINES);
    for (int c = 0; c < 2; c++)
      foreach (table_lines[c][i]) begin
        l2_req(c, REQ_READ_SHARED, table_lines[c][i], 0, ISOLATION_PART_TABLE);
        l2_req(c, REQ_EVICT, table_lines[c][i], 0, ISOLATION_PART_TABLE);
      end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();

    isolation_run("A alone", 0, 32'h0, addr_t'(64'h10000000), 0, table_lines, alone, alone_hit,
                  hits);
    isolation_run("B limited to RATE 128", 1, bw_value(1, 128, ACCURACY_BURST),
                  addr_t'(64'h20000000), addr_t'(64'h40000000), table_lines, limited, limited_hit,
                  limited_hits);
    isolation_run("B unlimited", 1, 32'h0, addr_t'(64'h30000000), addr_t'(64'h50000000),
                  table_lines, open, open_hit, hits);

    figure("isolation_first_beat_p99", $sformatf("%0d", limited), "<=", $sformatf(
           "%0d.%02d", alone * 115 / 100, alone * 115 % 100), limited * 100 <= alone * 115,
           $sformatf("A first beat p99 in cycles%s with B limited to RATE 128, A alone %0d plus 15%%",
                     mode, alone));
    measure($sformatf("isolation%s, A hits p99 with B limited to RATE 128", mode), limited_hit, 32,
            limited_hits);
    $display(
        "MEASURE isolation%s, B unlimited (reported beside): A first beat p99 %0d cycles (%0d%% of A alone), A hits p99 %0d cycles",
        mode, open, alone ? open * 100 / alone : 0, open_hit);
    isl_tb_mem_pkg::mem_shared = 0;
    l2_req_gap = 2;
    foreach (masks[p]) masks[p] = 16'hFFFF;
    commit_masks(masks, 16'h0000);
  endtask

  `ISL_TEST("bw_rate_128_clean", test_bw_accuracy(128, 0))
  `ISL_TEST("bw_rate_256_clean", test_bw_accuracy(256, 0))
  `ISL_TEST("bw_rate_384_clean", test_bw_accuracy(384, 0))
  `ISL_TEST("bw_rate_128_dirty", test_bw_accuracy(128, 1))
  `ISL_TEST("bw_rate_256_dirty", test_bw_accuracy(256, 1))
  `ISL_TEST("bw_rate_384_dirty", test_bw_accuracy(384, 1))
  `ISL_TEST("bw_no_limit_clean", test_bw_accuracy(0, 0))
  `ISL_TEST("bw_no_limit_dirty", test_bw_accuracy(0, 1))
  `ISL_TEST("bw_isolation", test_bw_isolation(0))
  `ISL_TEST("bw_isolation_shared", test_bw_isolation(1))

`endif
