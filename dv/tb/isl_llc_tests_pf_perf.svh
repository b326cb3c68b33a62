// Stream prefetcher measurements

`ifndef ISL_TB_SELFTEST

  localparam int PF_MSHR_CAP = 8;
  localparam int PF_HIT_CYCLES = 14;

  // Ring of top_pf_ring
  localparam int PF_RING_LINES = 4096;
  localparam int PF_RING_PERIOD = 16;
  localparam int PF_RING_DISTANCE = 16;
  localparam int PF_RING_WARM = 8;

  // Ring readers of top_pf_load
  localparam int PF_LOAD_PERIOD = 8;
  localparam int PF_LOAD_DISTANCE = 32;
  localparam int PF_LOAD_RUN = 256;
  localparam int PF_LOAD_JUMP = 1024;

  // Regions as committed, in lines
  bit pf_region_on[2];
  addr_t pf_region_first[2];
  addr_t pf_region_last[2];

  // Ring readers: switch, running, reads open, latency of each read by its number and in the
  // order of completion
  bit pf_reader_on[MAX_CORES];
  bit pf_reader_busy[MAX_CORES];
  int unsigned pf_reader_open[MAX_CORES];
  int unsigned pf_reader_lat[MAX_CORES][int unsigned];
  int unsigned pf_reader_done_lat[MAX_CORES][$];
  int unsigned pf_reader_number[MAX_CORES][addr_t];

  // Region lines that a ring reader has asked for and not yet received
  int unsigned pf_asked[addr_t];

  // Prefetch reads seen at the memory ports, open per slice and the most ever open
  bit pf_watch_on;
  longint unsigned pf_watch_at[MAX_SLICES][addr_t];
  int unsigned pf_watch_max[MAX_SLICES];
  longint unsigned pf_watch_reads[MAX_SLICES];
  longint unsigned pf_watch_other;

  function automatic bit pf_in_region(addr_t line);
    for (int r = 0; r < 2; r++)
      if (pf_region_on[r] && line >= pf_region_first[r] && line <= pf_region_last[r]) return 1;
    return 0;
  endfunction

  // Commit both regions, each as whole 4 KiB pages, and DISTANCE
  task automatic pf_set(bit on[2], addr_t first[2], int unsigned lines[2], int unsigned distance,
                        string what);
    bit [31:0] ctrl;
    bit err;
    ctrl = 32'(distance) << PF_CTRL_DIST_LSB;
    for (int r = 0; r < 2; r++) begin
      bit [31:0] base_page;
      bit [31:0] limit_page;
      base_page = 32'(first[r] >> 6);
      limit_page = 32'((first[r] + lines[r] - 1) >> 6);
      apb_write(REG_SHADOW_PF0_BASE + 12'(8 * r), base_page, err);
      check(!err, $sformatf("%s: write of SHADOW_PF%0d_BASE refused", what, r));
      apb_write(REG_SHADOW_PF0_LIMIT + 12'(8 * r), limit_page, err);
      check(!err, $sformatf("%s: write of SHADOW_PF%0d_LIMIT refused", what, r));
      if (on[r]) ctrl[PF_CTRL_EN_LSB+r] = 1'b1;
      pf_region_on[r] = on[r];
      pf_region_first[r] = addr_t'(base_page) << 6;
      pf_region_last[r] = ((addr_t'(limit_page) + 1) << 6) - 1;
    end
    apb_write(REG_SHADOW_PF_CTRL, ctrl, err);
    check(!err, $sformatf("%s: write of SHADOW_PF_CTRL refused", what));
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, $sformatf("%s: commit refused", what));
    rc_wait_adopted(what);
    $display("[%0d] %s: region 0 %s, region 1 %s, DISTANCE %0d", cycle, what,
             on[0] ? $sformatf("lines %h to %h", pf_region_first[0], pf_region_last[0]) : "off",
             on[1] ? $sformatf("lines %h to %h", pf_region_first[1], pf_region_last[1]) : "off",
             distance);
  endtask

  // Enable one region over a range of lines
  task automatic pf_set_one(addr_t first, int unsigned lines, int unsigned distance, string what);
    bit on[2] = '{1, 0};
    addr_t firsts[2] = '{first, 0};
    int unsigned sizes[2] = '{lines, 64};
    pf_set(on, firsts, sizes, distance, what);
  endtask

  task automatic pf_counters_read(output longint unsigned v[4]);
    bit [11:0] regs[4] = '{REG_PF_ISSUED, REG_PF_DROPPED, REG_PF_READS, REG_PF_LATE};
    bit [31:0] d;
    bit err;
    foreach (regs[i]) begin
      apb_read(regs[i], d, err);
      check(!err, $sformatf("read of prefetch counter %h refused", regs[i]));
      v[i] = d;
    end
  endtask

  task automatic pf_counters_clear();
    bit [11:0] regs[4] = '{REG_PF_ISSUED, REG_PF_DROPPED, REG_PF_READS, REG_PF_LATE};
    bit err;
    foreach (regs[i]) begin
      apb_write(regs[i], 32'h0, err);
      check(!err, $sformatf("clear of prefetch counter %h refused", regs[i]));
    end
  endtask

  task automatic pf_counters_report(string name, output longint unsigned v[4]);
    pf_counters_read(v);
    $display("[%0d] %s: prefetches issued %0d, dropped %0d, memory reads %0d, late %0d", cycle,
             name, v[0], v[1], v[2], v[3]);
  endtask

  // Count prefetch reads at the memory ports. An AR of a region line that no ring reader has
  // open is taken as a prefetch, open until both of its R beats are accepted. An MSHR opens
  // before its AR and closes after its last R beat, so the count never exceeds the prefetch
  // MSHRs open in the slice.
  task automatic pf_watch();
    mem_addr_log.delete();
    mem_addr_log_on = 1;
    pf_watch_other = 0;
    for (int s = 0; s < P_SLICES; s++) begin
      pf_watch_at[s].delete();
      pf_watch_max[s] = 0;
      pf_watch_reads[s] = 0;
    end
    while (pf_watch_on) begin
      tick();

      // Open the new prefetch reads
      while (mem_addr_log.size() != 0) begin
        mem_addr_t a;
        a = mem_addr_log.pop_front();
        if (a.write) continue;
        if (!pf_in_region(a.line)) begin
          pf_watch_other++;
          continue;
        end
        if (pf_asked.exists(a.line)) continue;
        pf_watch_at[a.slice][a.line] = a.at;
        pf_watch_reads[a.slice]++;
      end

      // Close the ones with both beats back, and note the most open
      for (int s = 0; s < P_SLICES; s++) begin
        longint unsigned open[addr_t];
        addr_t done[$];
        open = pf_watch_at[s];
        foreach (open[l]) begin
          if (r_beat_cycle.exists(l * 2) && r_beat_cycle.exists(l * 2 + 1) &&
              r_beat_cycle[l*2] >= open[l] && r_beat_cycle[l*2+1] >= open[l])
            done.push_back(l);
        end
        if (pf_watch_at[s].num() > pf_watch_max[s]) pf_watch_max[s] = pf_watch_at[s].num();
        foreach (done[i]) pf_watch_at[s].delete(done[i]);
      end
    end
    mem_addr_log_on = 0;
    mem_addr_log.delete();
  endtask

  function automatic longint unsigned pf_watch_total();
    longint unsigned n;
    n = 0;
    for (int s = 0; s < P_SLICES; s++) n += pf_watch_reads[s];
    return n;
  endfunction

  task automatic pf_watch_start();
    pf_watch_on = 1;
    fork
      pf_watch();
    join_none
  endtask

  task automatic pf_watch_stop();
    pf_watch_on = 0;
    tick(2);
  endtask

  // Core c reads count lines of a ring from line start, one every period cycles while it has
  // fewer than 15 open, and drops each line once read. After every run lines it skips jump
  // lines ahead, so that its stream starts again.
  task automatic ring_reader(int c, addr_t first, int unsigned lines, int unsigned start,
                             int unsigned count, int unsigned period, int unsigned run,
                             int unsigned jump);
    l2_done_t d;
    int unsigned n;
    int unsigned pos;
    longint unsigned due;
    n = 0;
    pos = start;
    due = cycle;
    pf_reader_lat[c].delete();
    pf_reader_done_lat[c].delete();
    pf_reader_number[c].delete();
    while ((pf_reader_on[c] && n < count) || pf_reader_open[c] != 0) begin
      while (l2_done_q[c].size() != 0) begin
        d = l2_done_q[c].pop_front();
        if (d.op != REQ_READ_SHARED) continue;
        check(d.rsp == RSP_DATA, $sformatf(
              "core %0d: read of ring line %h answered %0d", c, d.line, d.rsp));
        pf_reader_lat[c][pf_reader_number[c][d.line]] = int'(d.first - d.issued - 1);
        pf_reader_done_lat[c].push_back(int'(d.first - d.issued - 1));
        pf_reader_number[c].delete(d.line);
        if (pf_asked[d.line] == 1) pf_asked.delete(d.line);
        else pf_asked[d.line]--;
        pf_reader_open[c]--;
        l2_req(c, REQ_EVICT, d.line);
      end
      if (pf_reader_on[c] && n < count && cycle >= due && pf_reader_open[c] < REQ_CREDITS - 1 &&
          !pf_reader_number[c].exists(first + pos)) begin
        addr_t x;
        x = first + pos;
        pf_reader_number[c][x] = n;
        pf_asked[x] = pf_asked.exists(x) ? pf_asked[x] + 1 : 1;
        l2_req(c, REQ_READ_SHARED, x);
        pf_reader_open[c]++;
        n++;
        pos = (pos + 1) % lines;
        if (run != 0 && n % run == 0) pos = (pos + jump) % lines;
        due = cycle + period;
      end
      tick();
    end
    pf_reader_busy[c] = 0;
  endtask

  task automatic ring_reader_start(int c, addr_t first, int unsigned lines, int unsigned start,
                                   int unsigned count, int unsigned period, int unsigned run,
                                   int unsigned jump);
    pf_reader_on[c] = 1;
    pf_reader_busy[c] = 1;
    fork
      ring_reader(c, first, lines, start, count, period, run, jump);
    join_none
    tick();
  endtask

  // Reads of a ring reader answered so far, counting those still in its done queue. Take it in
  // the step that clears or copies lat_read, so that both count the same completions.
  function automatic int unsigned ring_reader_answered(int c);
    int unsigned n;
    n = pf_reader_done_lat[c].size();
    for (int i = 0; i < l2_done_q[c].size(); i++) if (l2_done_q[c][i].op == REQ_READ_SHARED) n++;
    return n;
  endfunction

  task automatic ring_reader_wait(int c, int unsigned limit);
    longint unsigned t0;
    t0 = cycle;
    while (pf_reader_busy[c]) begin
      tick(16);
      if (cycle - t0 > limit) begin
        fail($sformatf("core %0d: ring reads not done after %0d cycles", c, limit));
        break;
      end
    end
  endtask

  // One reader of a ring in memory, with the prefetcher or without it
  task automatic test_pf_ring(bit prefetch);
    string name;
    addr_t first;
    int unsigned all_lat[$];
    int unsigned late_lat[$];
    int unsigned hits;
    int unsigned p99;
    longint unsigned reads0;
    longint unsigned reads_t0;
    longint unsigned counters[4];
    int unsigned most;
    bit ok;

    name = prefetch ? "ring read with the prefetcher" : "ring read without the prefetcher";
    first = addr_t'(64'h2000000);
    l2_req_gap = 0;
    if (prefetch) begin
      pf_counters_clear();
      pf_set_one(first, PF_RING_LINES, PF_RING_DISTANCE, "ring region");
    end

    // Read from the middle of the ring, one line every 16 cycles
    $display("[%0d] %s: %0d lines from line %0d of %0d, one every %0d cycles", cycle, name,
             PF_RING_LINES, PF_RING_LINES / 2, PF_RING_LINES, PF_RING_PERIOD);
    reads0 = sum_slices(mem_reads);
    reads_t0 = cycle;
    pf_watch_start();
    ring_reader_start(0, first, PF_RING_LINES, PF_RING_LINES / 2, PF_RING_LINES, PF_RING_PERIOD,
                      0, 0);
    while (pf_reader_busy[0] && cycle - reads_t0 < 100 * PF_RING_LINES) begin
      tick(4096);
      $display("[%0d] %0d reads done", cycle, pf_reader_lat[0].num());
    end
    pf_reader_on[0] = 0;
    ring_reader_wait(0, 20000);
    pf_watch_stop();
    wait_quiet();

    // Put the latencies in read order
    hits = 0;
    for (int unsigned n = 0; n < PF_RING_LINES; n++) begin
      if (!pf_reader_lat[0].exists(n)) continue;
      all_lat.push_back(pf_reader_lat[0][n]);
      if (n < PF_RING_WARM) continue;
      late_lat.push_back(pf_reader_lat[0][n]);
      if (pf_reader_lat[0][n] <= PF_HIT_CYCLES) hits++;
    end
    check(all_lat.size() == PF_RING_LINES, $sformatf(
          "%s: %0d of %0d reads answered", name, all_lat.size(), PF_RING_LINES));
    p99 = percentile(all_lat, 99);
    $display("[%0d] %s: first beat p50 %0d, p90 %0d, p99 %0d, max %0d; %0d memory reads", cycle,
             name, percentile(all_lat, 50), percentile(all_lat, 90), p99, maximum(all_lat),
             sum_slices(mem_reads) - reads0);
    most = 0;
    for (int s = 0; s < P_SLICES; s++) if (pf_watch_max[s] > most) most = pf_watch_max[s];
    $display("[%0d] %s: %0d prefetch reads at the memory ports, at most %0d open in a slice",
             cycle, name, pf_watch_total(), most);
    if (prefetch) pf_counters_report(name, counters);

    // Hold the prefetcher to its targets, and report the run without it
    if (prefetch) begin
      ok = late_lat.size() != 0 && hits * 100 >= late_lat.size() * 95;
      $display(
          "MEASURE %s, reads after the first %0d within %0d cycles: %0d of %0d (%0d.%0d%%)  target >= 95%%  %s",
          name, PF_RING_WARM, PF_HIT_CYCLES, hits, late_lat.size(),
          late_lat.size() ? hits * 100 / late_lat.size() : 0,
          late_lat.size() ? hits * 1000 / late_lat.size() % 10 : 0, ok ? "met" : "MISSED");
      check(ok, $sformatf("%s: %0d of %0d reads after the first %0d hit", name, hits,
                          late_lat.size(), PF_RING_WARM));
      measure($sformatf("%s, first beat p99", name), p99, 20, all_lat.size());
    end else begin
      $display(
          "MEASURE %s (reported beside): reads after the first %0d within %0d cycles: %0d of %0d, first beat p99 %0d cycles",
          name, PF_RING_WARM, PF_HIT_CYCLES, hits, late_lat.size(), p99);
    end
    l2_req_gap = 2;
  endtask

  // Six cores at the loaded hit rate of top_perf_load, and cores 0 and 1 reading rings with the
  // prefetcher. DISTANCE 32 and the skips make every new stream ask for more prefetches
  // than a slice may have open. With fit set, the six cores' tables and both rings are sized
  // from the build so that they fit the cache together, and no read of a table may miss.
  task automatic test_pf_load(bit fit);
    bit on[2] = '{1, 1};
    addr_t firsts[2];
    int unsigned sizes[2];
    int unsigned lines;
    int unsigned ring_lines;
    int unsigned run;
    int unsigned jump;
    int unsigned six_lat[$];
    int unsigned reader_from[2];
    int unsigned reader_to[2];
    int unsigned most;
    longint unsigned counters[4];
    firsts[0] = addr_t'(64'h2000000);
    firsts[1] = addr_t'(64'h2100000);
    core_pool.delete();
    ro_pool.delete();

    if (!fit) begin
      // Give every core a table of its own, one first touch for every read
      lines = (run_cycles + 1000) * 3 / 20 * C;
      lines = (lines + 15) / 16 * 16;
      for (int unsigned i = 0; i < lines; i++) ro_pool.push_back(addr_t'(64'h1000000 + i));
      ring_lines = PF_RING_LINES;
      run = PF_LOAD_RUN;
      jump = PF_LOAD_JUMP;
    end else begin
      int unsigned way_lines;
      int unsigned core_lines;
      int unsigned table_ways;
      int unsigned ring_ways;
      int unsigned load[int unsigned];
      int unsigned fullest;

      // Pack the tables of cores 2 to 7 into consecutive lines. The entries of cores 0 and 1,
      // which read rings, repeat core 2's lines and are never read.
      way_lines = P_SETS * P_SLICES;
      core_lines = (run_cycles + 1000) * 3 / 20;
      lines = (core_lines * (C - 2) + 15) / 16 * 16;
      for (int unsigned k = 0; k < core_lines; k++) begin
        for (int c = 0; c < MAX_CORES; c++) begin
          int unsigned offset;
          offset = (c >= 2 && c < C) ? c - 2 : 0;
          ro_pool.push_back(addr_t'(64'h1000000 + k * (C - 2) + offset));
        end
      end

      // Give each ring half of the ways the tables leave, less one way for other lines such
      // as the warm-up reads, and scale the skips with the ring
      table_ways = (lines + way_lines - 1) / way_lines;
      ring_ways  = (P_WAYS > table_ways + 1) ? (P_WAYS - table_ways - 1) / 2 : 0;
      ring_lines = ring_ways * way_lines;
      if (ring_lines > PF_RING_LINES) ring_lines = PF_RING_LINES;
      ring_lines = ring_lines / 64 * 64;
      if (ring_lines < 64) begin
        fail($sformatf("tables of %0d lines leave no room for two rings in %0d ways", lines,
                       P_WAYS));
        return;
      end
      run  = ring_lines * PF_LOAD_RUN / PF_RING_LINES;
      jump = ring_lines * PF_LOAD_JUMP / PF_RING_LINES;

      // Count the lines of every set by the home slice and set index of each line
      for (int unsigned i = 0; i < lines; i++) begin
        addr_t x;
        x = addr_t'(64'h1000000 + i);
        load[pf_set_key(x)]++;
      end
      for (int r = 0; r < 2; r++) begin
        for (int unsigned i = 0; i < ring_lines; i++) begin
          addr_t x;
          x = firsts[r] + i;
          load[pf_set_key(x)]++;
        end
      end
      fullest = 0;
      foreach (load[k]) if (load[k] > fullest) fullest = load[k];
      $display(
          "[%0d] working set: tables %0d lines, two rings of %0d lines, at most %0d lines in a set of %0d ways",
          cycle, lines, ring_lines, fullest, P_WAYS);
      check(fullest < P_WAYS, $sformatf(
            "working set takes %0d lines of a set, more than the %0d ways less one", fullest,
            P_WAYS));
    end

    // Place the lines of the six cores by stash
    $display("[%0d] placing %0d lines by stash", cycle, lines);
    for (int unsigned i = 0; i < lines / 16; i++)
      stash_q.push_back(full_stash(addr_t'(64'h1000000 + i * 16), 16, i % 16, 0));
    wait_quiet(400000);
    stash_busy.delete();
    sizes[0] = ring_lines;
    sizes[1] = ring_lines;
    pf_set(on, firsts, sizes, PF_LOAD_DISTANCE, "two ring regions");
    pf_counters_clear();
    pf_watch_start();

    // Run cores 2 to 7 as top_perf_load does
    l2_ro_pct = 100;
    l2_read_evict = 1;
    l2_no_evict = 1;
    l2_private = 1;
    l2_req_gap = 0;
    l2_cap = 1 << 20;
    l2_rate = 20;
    for (int c = 2; c < C; c++) l2_rand_on[c] = 1;

    // Start the ring readers
    for (int c = 0; c < 2; c++)
      ring_reader_start(c, firsts[c], ring_lines, 0, '1, PF_LOAD_PERIOD, run, jump);
    tick(500);

    // Sample every read latency, then take the ring readers' own out
    lat_read.delete();
    for (int c = 0; c < 2; c++) reader_from[c] = ring_reader_answered(c);
    sample_cores(run_cycles);
    six_lat = lat_read;
    for (int c = 0; c < 2; c++) reader_to[c] = ring_reader_answered(c);
    for (int c = 2; c < C; c++) l2_rand_on[c] = 0;
    for (int c = 0; c < 2; c++) pf_reader_on[c] = 0;
    for (int c = 0; c < 2; c++) ring_reader_wait(c, 20000);
    pf_watch_stop();
    wait_quiet();
    begin
      int unsigned left[int unsigned];
      int unsigned kept[$];
      for (int c = 0; c < 2; c++)
        for (int unsigned i = reader_from[c]; i < reader_to[c]; i++)
          left[pf_reader_done_lat[c][i]]++;
      foreach (six_lat[i]) begin
        if (left.exists(six_lat[i]) && left[six_lat[i]] != 0) left[six_lat[i]]--;
        else kept.push_back(six_lat[i]);
      end
      six_lat = kept;
    end
    $display("[%0d] six cores: %0d reads in %0d cycles, %0d per core per 100 cycles", cycle,
             six_lat.size(), run_cycles, six_lat.size() * 100 / (6 * run_cycles));
    $display("[%0d] six cores: %0d memory reads outside the rings", cycle, pf_watch_other);
    if (fit)
      check(pf_watch_other == 0, $sformatf(
            "%0d reads of the six cores' tables missed, though the working set fits",
            pf_watch_other));
    for (int c = 0; c < 2; c++) begin
      int unsigned ring_lat[$];
      ring_lat = pf_reader_done_lat[c];
      $display("[%0d] ring reader %0d: %0d reads, first beat p50 %0d, p99 %0d", cycle, c,
               ring_lat.size(), percentile(ring_lat, 50), percentile(ring_lat, 99));
    end
    pf_counters_report("two ring readers", counters);

    // Hold the six cores' hits and the prefetch MSHRs of every slice to their targets
    $display("[%0d] six cores: read hit latency p50 %0d, p90 %0d, p99 %0d, max %0d", cycle,
             percentile(six_lat, 50), percentile(six_lat, 90), percentile(six_lat, 99),
             maximum(six_lat));
    measure("read hit first beat p99, six cores beside two prefetched rings",
            percentile(six_lat, 99), 32, six_lat.size());
    most = 0;
    for (int s = 0; s < P_SLICES; s++) begin
      $display("[%0d] slice %0d: %0d prefetch reads at the memory port, at most %0d open", cycle, s,
               pf_watch_reads[s], pf_watch_max[s]);
      if (pf_watch_max[s] > most) most = pf_watch_max[s];
    end
    $display(
        "MEASURE prefetch reads open in a slice at the memory ports, most: %0d  target <= %0d  (%0d prefetch reads)  %s",
        most, PF_MSHR_CAP, pf_watch_total(),
        (pf_watch_total() != 0 && most <= PF_MSHR_CAP) ? "met" : "MISSED");
    check(pf_watch_total() != 0, "no prefetch read seen at the memory ports, so the cap was not tested");
    check(most <= PF_MSHR_CAP, $sformatf(
          "%0d prefetch reads open at once in a slice, above %0d", most, PF_MSHR_CAP));

    l2_read_evict = 0;
    l2_no_evict = 0;
    l2_private = 0;
    l2_rate = 20;
    l2_ro_pct = 20;
    l2_req_gap = 2;
    l2_cap = 48;
  endtask

  // The ring of top_stash_ring_large with the prefetcher over it. Each transaction is read
  // after its B by the next core in turn, which keeps its copy, so every reader is just
  // behind the packet engine and its streams fetch lines that the engine has yet to write.
  task automatic test_pf_ring_stash();
    int answered[$];
    int unsigned reads_left;
    int unsigned read_lat[$];
    addr_t ring_lines[$];
    longint unsigned counters[4];
    longint unsigned t0;
    l2_done_t d;
    string name;

    name = "ring twice the pinned ways, prefetcher on";
    configure(16'hFFFF, 16'hC000);
    ring_cut(0, 0);
    pf_set_one(ring_base, ring_len, PF_RING_DISTANCE, "ring region");
    pf_counters_clear();
    $display("[%0d] %s: %0d laps of %0d lines in %0d transactions, %0d pinned lines", cycle, name,
             RING_LAPS, ring_len, ring_txns.size(), ring_capacity);

    // Stream every lap back to back and read each transaction after its B
    pf_watch_start();
    ring_send();
    reads_left = RING_LAPS * ring_len;
    t0 = cycle;
    while (reads_left != 0) begin
      tick();
      void'(ring_second_lap());

      ring_take_b(answered);
      foreach (answered[j]) begin
        isl_stash_txn t;
        t = ring_txns[answered[j]];
        foreach (t.lines[k]) l2_req(answered[j] % C, REQ_READ_SHARED, t.lines[k], rnd(2));
      end

      for (int c = 0; c < C; c++) begin
        while (l2_done_q[c].size() != 0) begin
          d = l2_done_q[c].pop_front();
          expect_rsp(d, RSP_DATA, -1, $sformatf("core %0d read of ring line %h", c, d.line));
          if (d.first > d.issued) read_lat.push_back(int'(d.first - d.issued - 1));
          reads_left--;
        end
      end
      if (cycle - t0 > 100 * RING_LAPS * ring_len) begin
        fail($sformatf("%s: %0d reads still open", name, reads_left));
        break;
      end
    end
    wait_quiet();
    tick(300);
    pf_watch_stop();

    // Measure throughput and B over the last laps
    ring_report(name);
    $display("MEASURE %s, core read to first beat: %s (%0d reads)", name, max_and_mean(read_lat),
             read_lat.size());
    measure($sformatf("full-line stash B, %s", name), maximum(ring_b_lat), 20, ring_b_lat.size());
    $display("[%0d] %s: %0d prefetch reads at the memory ports", cycle, name, pf_watch_total());
    pf_counters_report(name, counters);
    check(counters[0] != 0, $sformatf("%s: no prefetch was issued", name));

    // Check memory and read the ring back
    for (int unsigned i = 0; i < ring_len; i++) ring_lines.push_back(ring_base + i);
    read_back(ring_lines);
    configure(16'hFFFF, 16'h0000);
  endtask

  `ISL_TEST("pf_ring", test_pf_ring(1))
  `ISL_TEST("pf_ring_off", test_pf_ring(0))
  `ISL_TEST("pf_load", test_pf_load(0))
  `ISL_TEST("pf_load_small", test_pf_load(1))
  `ISL_TEST("pf_rate_256_dirty", test_bw_accuracy(256, 1, 1))
  `ISL_TEST("pf_ring_stash", test_pf_ring_stash())

`endif
