// L2 stash measurements

  localparam int WATCH_LINE_W = P_PA - 6;
  localparam int WATCH_SLICE_W = (P_SLICES > 1) ? $clog2(P_SLICES) : 1;
  localparam int WATCH_HOME_W = WATCH_SLICE_W + HOME_KIND_W + 6;
  localparam int WATCH_TXNS = 1 << TXID_W;

  // One offer as seen at the core ports, from its SNP_STASH to the last message of its pull
  typedef struct {
    int core;
    addr_t line;
    bit [WATCH_HOME_W-1:0] home;
    longint t_offer;
    longint t_answer;
    longint t_first;
    longint t_last;
    int answer;
    int txid;
    int gnt;
    int rsp;
    bit [1:0] got;
    line_t data;
    bit met_snoop;
    bit met_stash;
  } watch_offer_t;

  watch_offer_t watch_log[$];
  int watch_waiting[MAX_CORES][$];
  int watch_pull[MAX_CORES][WATCH_TXNS];
  int watch_open[$];
  int watch_done[$];

  // Counts at the ports
  int unsigned watch_offers;
  int unsigned watch_accepts;
  int unsigned watch_declines;
  int unsigned watch_strays;
  int unsigned watch_delivered;
  int unsigned watch_pull_ro;
  int unsigned watch_pull_errors;
  int unsigned watch_met_snoop;
  int unsigned watch_met_stash;
  int unsigned watch_id_reused;

  // Line snoops waiting for their answer, and the longest wait since it was last cleared
  longint watch_snoop_seen[MAX_CORES][int];
  int unsigned watch_snoop_answer_max;

  // One-cycle events for the cover points
  bit watch_ev_delivered;
  bit watch_ev_declined;
  bit watch_ev_skipped;
  bit watch_ev_stray;
  bit watch_ev_met_snoop;
  bit watch_ev_met_stash;
  bit watch_ev_pull_ro;

  // Hinted stashes of the random tests, and the first offer logged after they began
  isl_rng hint_rng;
  int unsigned hint_pct;
  isl_stash_txn hint_txns[$];
  int hint_first_offer;

  // One hinted line write of a random test, and whether an offer was matched to it
  typedef struct {
    longint t_in;
    bit sure;
    bit used;
  } hint_write_t;

  function automatic void watch_forget();
    watch_log.delete();
    watch_open.delete();
    watch_done.delete();
    for (int c = 0; c < MAX_CORES; c++) begin
      watch_waiting[c].delete();
      watch_snoop_seen[c].delete();
      for (int t = 0; t < WATCH_TXNS; t++) watch_pull[c][t] = -1;
    end
  endfunction

  // Close an entry that needs nothing more from the ports
  function automatic void watch_close(int e);
    foreach (watch_open[i])
    if (watch_open[i] == e) begin
      watch_open.delete(i);
      break;
    end
  endfunction

  function automatic void watch_mark(addr_t lo, addr_t hi, bit by_stash);
    foreach (watch_open[i]) begin
      int e;
      e = watch_open[i];
      if (watch_log[e].line < lo || watch_log[e].line > hi) continue;
      if (by_stash && !watch_log[e].met_stash) begin
        watch_log[e].met_stash = 1;
        watch_met_stash++;
      end
      if (!by_stash && !watch_log[e].met_snoop) begin
        watch_log[e].met_snoop = 1;
        watch_met_snoop++;
      end
    end
  endfunction

  // Lines that one AW can write, from its first line to its last
  function automatic void watch_aw_lines(output addr_t lo, output addr_t hi);
    bit [63:0] first;
    bit [63:0] bytes;
    first = 64'(isl_llc_tb.s_awaddr);
    bytes = 64'(isl_llc_tb.s_awlen + 1) << (isl_llc_tb.s_awsize > 6 ? 6 : isl_llc_tb.s_awsize);
    lo = first >> 6;
    hi = lo;
    if (isl_llc_tb.s_awburst == AXI_BURST_INCR || isl_llc_tb.s_awburst == 2'd3)
      hi = (first + bytes - 1) >> 6;
  endfunction

  // Follow every offer, answer and pull at the core ports
  always @(posedge clk or negedge rst_n) begin : offer_watch
    int unsigned count_was[6];
    if (!rst_n) begin
      watch_forget();
      watch_ev_delivered <= 1'b0;
      watch_ev_declined  <= 1'b0;
      watch_ev_skipped   <= 1'b0;
      watch_ev_stray     <= 1'b0;
      watch_ev_met_snoop <= 1'b0;
      watch_ev_met_stash <= 1'b0;
      watch_ev_pull_ro   <= 1'b0;
    end else begin
      count_was = '{
          watch_delivered,
          watch_declines,
          watch_strays,
          watch_met_snoop,
          watch_met_stash,
          watch_pull_ro
      };
      watch_ev_skipped <= psel && penable && pready && !pwrite && paddr == REG_L2S_SKIPPED
          && prdata != 0;

      // Mark open offers and pulls that a stash or a line snoop meets
      if (isl_llc_tb.s_awvalid && isl_llc_tb.s_awready) begin
        addr_t lo;
        addr_t hi;
        watch_aw_lines(lo, hi);
        watch_mark(lo, hi, 1);
      end
      for (int c = 0; c < C; c++) begin
        if (isl_llc_tb.snp_valid[c]) begin
          int op;
          addr_t line;
          op   = int'(isl_llc_tb.snp_op[c*SNP_OP_W+:SNP_OP_W]);
          line = addr_t'(isl_llc_tb.snp_addr[c*WATCH_LINE_W+:WATCH_LINE_W]);
          if (op == SNP_SHARED || op == SNP_INV) begin
            watch_mark(line, line, 0);
            watch_snoop_seen[c][int'(isl_llc_tb.snp_home[c*WATCH_HOME_W+:WATCH_HOME_W])] = cycle;
          end
        end
      end

      // Time the answers to line snoops
      for (int c = 0; c < C; c++) begin
        int op;
        int home;
        op   = int'(isl_llc_tb.srsp_op[c*SRSP_OP_W+:SRSP_OP_W]);
        home = int'(isl_llc_tb.srsp_home[c*WATCH_HOME_W+:WATCH_HOME_W]);
        if (isl_llc_tb.srsp_valid[c] && (op == SRSP_ACK || op == SRSP_ACK_DATA)
            && watch_snoop_seen[c].exists(home)) begin
          if (cycle - watch_snoop_seen[c][home] > watch_snoop_answer_max)
            watch_snoop_answer_max = int'(cycle - watch_snoop_seen[c][home]);
          watch_snoop_seen[c].delete(home);
        end
      end

      // Take new offers
      for (int c = 0; c < C; c++) begin
        if (isl_llc_tb.snp_valid[c] && isl_llc_tb.snp_op[c*SNP_OP_W+:SNP_OP_W] == SNP_STASH) begin
          watch_offer_t o;
          o = '{default: 0};
          o.core = c;
          o.line = addr_t'(isl_llc_tb.snp_addr[c*WATCH_LINE_W+:WATCH_LINE_W]);
          o.home = isl_llc_tb.snp_home[c*WATCH_HOME_W+:WATCH_HOME_W];
          o.t_offer = cycle;
          o.answer = -1;
          o.txid = -1;
          o.rsp = -1;
          check(
              isl_llc_tb.snp_limit[c*WATCH_LINE_W+:WATCH_LINE_W] == 0 && o.home[6+:HOME_KIND_W]
                == HOME_SNOOP,
              $sformatf(
              "core %0d: SNP_STASH of line %h with limit %h and home %h",
              c,
              o.line,
              isl_llc_tb.snp_limit[c*WATCH_LINE_W+:WATCH_LINE_W],
              o.home
              ));
          watch_mark(o.line, o.line, 1);
          watch_log.push_back(o);
          watch_waiting[c].push_back(watch_log.size() - 1);
          watch_open.push_back(watch_log.size() - 1);
          watch_offers++;
        end
      end

      // Match answers to the offers waiting at their core
      for (int c = 0; c < C; c++) begin
        int op;
        op = int'(isl_llc_tb.srsp_op[c*SRSP_OP_W+:SRSP_OP_W]);
        if (isl_llc_tb.srsp_valid[c] && op >= SRSP_STASH_ACCEPT) begin
          bit [WATCH_HOME_W-1:0] home;
          int k;
          home = isl_llc_tb.srsp_home[c*WATCH_HOME_W+:WATCH_HOME_W];
          k = -1;
          if (op <= SRSP_STASH_DECLINE)
            for (int i = 0; i < watch_waiting[c].size(); i++)
            if (watch_log[watch_waiting[c][i]].home == home) begin
              k = i;
              break;
            end
          if (k < 0) begin
            watch_strays++;
          end else begin
            int e;
            e = watch_waiting[c][k];
            watch_waiting[c].delete(k);
            watch_log[e].answer   = op;
            watch_log[e].t_answer = cycle;
            if (op == SRSP_STASH_DECLINE) begin
              watch_declines++;
              watch_close(e);
            end else begin
              int t;
              t = int'(isl_llc_tb.srsp_txid[c*TXID_W+:TXID_W]);
              watch_log[e].txid = t;
              watch_accepts++;
              if (watch_pull[c][t] >= 0) watch_id_reused++;
              watch_pull[c][t] = e;
            end
          end
        end
      end

      // Follow the responses of the pulls
      for (int c = 0; c < C; c++) begin
        if (isl_llc_tb.rdat_valid[c] && watch_pull[c][isl_llc_tb.rdat_txid[c*TXID_W+:TXID_W]] >= 0)
        begin
          int t;
          int e;
          int op;
          bit beat;
          t = int'(isl_llc_tb.rdat_txid[c*TXID_W+:TXID_W]);
          e = watch_pull[c][t];
          op = int'(isl_llc_tb.rdat_op[c*RSP_OP_W+:RSP_OP_W]);
          beat = isl_llc_tb.rdat_beat[c];
          if (watch_log[e].t_first == 0 && (op == RSP_DATA || op == RSP_ERROR)) begin
            watch_log[e].t_first = cycle;
            watch_log[e].gnt = int'(isl_llc_tb.rdat_grant[c*GNT_W+:GNT_W]);
          end
          if (op == RSP_DATA) begin
            watch_log[e].got[beat] = 1'b1;
            watch_log[e].data[beat*BEAT_BITS+:BEAT_BITS] = isl_llc_tb.rdat_data[c*BEAT_BITS+:BEAT_BITS];
          end

          // Leave any other response to the L2 model, which checks the pull as a read. It can
          // only belong to a request of the core that shares the pull's ID, which the L2 rules
          // forbid and the protocol test does on purpose.
          if (isl_llc_tb.rdat_last[c] && (op == RSP_DATA || op == RSP_ERROR)) begin
            watch_log[e].t_last = cycle;
            watch_log[e].rsp = op;
            watch_pull[c][t] = -1;
            watch_close(e);
            watch_done.push_back(e);
            if (op == RSP_DATA) begin
              watch_delivered++;
              if (watch_log[e].gnt == GNT_RO) begin
                watch_pull_ro++;
              end
            end else begin
              watch_pull_errors++;
            end
          end
        end
      end

      // Raise one event a cycle for each kind that happened
      watch_ev_delivered <= watch_delivered != count_was[0];
      watch_ev_declined  <= watch_declines != count_was[1];
      watch_ev_stray     <= watch_strays != 0;
      watch_ev_met_snoop <= watch_met_snoop != count_was[3];
      watch_ev_met_stash <= watch_met_stash != count_was[4];
      watch_ev_pull_ro   <= watch_pull_ro != count_was[5];
    end
  end

  // Offer outcomes
  // Stray answers are sent only while the port checks are off, and Verilator turns every
  // cover off with them, so their flag stays set until the covers are back on.
  c_l2s_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_delivered);
  c_l2s_declined :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_declined);
  c_l2s_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_skipped);
  c_l2s_stray_answer :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_stray);
  c_l2s_pull_met_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_met_snoop);
  c_l2s_pull_met_stash :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_met_stash);
  c_l2s_pull_ro :
  cover property (@(posedge clk) disable iff (!rst_n) watch_ev_pull_ro);

  final
    if (watch_offers != 0 || watch_strays != 0)
      $display(
          "l2 stash: %0d offers, %0d accepted, %0d declined, %0d stray answers, %0d pulls delivered (%0d RO), %0d refused, %0d met a snoop, %0d met a stash",
          watch_offers,
          watch_accepts,
          watch_declines,
          watch_strays,
          watch_delivered,
          watch_pull_ro,
          watch_pull_errors,
          watch_met_snoop,
          watch_met_stash
      );

  // Name core c for every line of a stash
  function automatic void name_core(isl_stash_txn t, int core);
    t.user[AWUSER_L2] = 1'b1;
    t.user[AWUSER_CORE_LSB+:STASH_CORE_W] = STASH_CORE_W'(core);
  endfunction

  // Hint a share of the random stashes, naming any of the eight core numbers, so that a build
  // with fewer cores also names cores that must be ignored
  function automatic void hint_random(isl_stash_txn t);
    if (hint_pct == 0) return;
    if (hint_rng == null) hint_rng = new(rng_seed(430));
    if (hint_rng.below(100) >= hint_pct) return;
    name_core(t, int'(hint_rng.below(1 << STASH_CORE_W)));
    hint_txns.push_back(t);
  endfunction

  task automatic offer_counters_read(output int unsigned offered, output int unsigned accepted,
                                     output int unsigned skipped);
    bit [31:0] v;
    bit err;
    apb_read(REG_L2S_OFFERED, v, err);
    check(!err, "read of L2S_OFFERED refused");
    offered = v;
    apb_read(REG_L2S_ACCEPTED, v, err);
    check(!err, "read of L2S_ACCEPTED refused");
    accepted = v;
    apb_read(REG_L2S_SKIPPED, v, err);
    check(!err, "read of L2S_SKIPPED refused");
    skipped = v;
  endtask

  task automatic offer_counters_clear();
    bit err;
    apb_write(REG_L2S_OFFERED, 32'h0, err);
    check(!err, "clear of L2S_OFFERED refused");
    apb_write(REG_L2S_ACCEPTED, 32'h0, err);
    check(!err, "clear of L2S_ACCEPTED refused");
    apb_write(REG_L2S_SKIPPED, 32'h0, err);
    check(!err, "clear of L2S_SKIPPED refused");
  endtask

`ifndef ISL_TB_SELFTEST

  // Enable the hint in a random test, from an empty offer log and counters
  task automatic hint_start(int unsigned pct);
    hint_pct = pct;
    hint_txns.delete();
    hint_first_offer = watch_log.size();
    offer_counters_clear();
    watch_offers   = 0;
    watch_accepts  = 0;
    watch_declines = 0;
    watch_strays   = 0;
  endtask

  // Check the counters against the hinted lines once the traffic has drained. Each line that a
  // stash naming a real core wrote without an error is offered or skipped. A stash answered
  // SLVERR may have written some of its lines before a window refused the rest.
  task automatic hint_check(string what);
    int unsigned offered;
    int unsigned accepted;
    int unsigned skipped;
    int unsigned sure;
    int unsigned maybe;
    int unsigned ignored;
    wait_quiet();
    tick(50);
    sure = 0;
    maybe = 0;
    ignored = 0;
    foreach (hint_txns[i]) begin
      isl_stash_txn t;
      t = hint_txns[i];
      if (!t.done) continue;
      if (t.user[AWUSER_CORE_LSB+:STASH_CORE_W] >= C) ignored += t.lines.size();
      else if (t.resp == AXI_RESP_OKAY) sure += t.lines.size();
      else maybe += t.lines.size();
    end
    offer_counters_read(offered, accepted, skipped);
    $display(
        "[%0d] %s: %0d hinted stashes, %0d lines written, %0d refused, %0d naming a missing core; %0d offered, %0d accepted, %0d skipped",
        cycle, what, hint_txns.size(), sure, maybe, ignored, offered, accepted, skipped);
    $display("[%0d] %s: at the ports %0d offers, %0d accepted, %0d declined, %0d pulls delivered",
             cycle, what, watch_offers, watch_accepts, watch_declines, watch_delivered);
    check(offered + skipped >= sure && offered + skipped <= sure + maybe, $sformatf(
          "%s: %0d offered and %0d skipped for %0d hinted lines written (%0d more refused)",
          what,
          offered,
          skipped,
          sure,
          maybe
          ));
    check(offered == watch_offers, $sformatf(
          "%s: L2S_OFFERED reads %0d, %0d SNP_STASH at the ports", what, offered, watch_offers));
    check(accepted == watch_accepts && watch_accepts + watch_declines == watch_offers, $sformatf(
          "%s: L2S_ACCEPTED reads %0d, %0d accepts and %0d declines of %0d offers at the ports",
          what,
          accepted,
          watch_accepts,
          watch_declines,
          watch_offers
          ));
    check(watch_strays == 0, $sformatf("%s: %0d answers matched no offer", what, watch_strays));
    check(watch_open.size() == 0, $sformatf(
          "%s: %0d offers or pulls still open", what, watch_open.size()));
    hint_match(what, skipped);
    hint_pct = 0;
  endtask

  // Match every SNP_STASH at the ports to its own hinted write of that line and core. The
  // acknowledgment that an offer follows shows at no port, so any write whose last beat came
  // earlier can stand for it. Writes answered OKAY are taken first, because only their lines
  // must each make an offer or a skip.
  function automatic void hint_match(string what, int unsigned skipped);
    hint_write_t writes[addr_t][$];
    int unsigned lone;
    int unsigned sure_left;
    int unsigned maybe_left;

    // List the hinted line writes by core and line
    foreach (hint_txns[i]) begin
      isl_stash_txn t;
      int core;
      t = hint_txns[i];
      core = int'(t.user[AWUSER_CORE_LSB+:STASH_CORE_W]);
      if (!t.done || core >= C) continue;
      foreach (t.lines[k]) begin
        hint_write_t w;
        w.t_in = t.beat_at[t.line_last_beat[t.lines[k]]];
        w.sure = (t.resp == AXI_RESP_OKAY);
        w.used = 0;
        writes[l2s_key(core, t.lines[k])].push_back(w);
      end
    end

    // Take the offers in the order they were seen
    lone = 0;
    for (int e = hint_first_offer; e < watch_log.size(); e++) begin
      addr_t key;
      int pick;
      key  = l2s_key(watch_log[e].core, watch_log[e].line);
      pick = -1;
      if (writes.exists(key))
        for (int j = 0; j < writes[key].size(); j++) begin
          if (writes[key][j].used || writes[key][j].t_in >= watch_log[e].t_offer) continue;
          if (writes[key][j].sure) begin
            pick = j;
            break;
          end
          if (pick < 0) pick = j;
        end
      if (pick < 0) begin
        lone++;
        if (lone <= 10)
          $display("[%0d] %s: SNP_STASH of line %h to core %0d at %0d has no hinted write left",
                   cycle, what, watch_log[e].line, watch_log[e].core, watch_log[e].t_offer);
      end else writes[key][pick].used = 1;
    end

    // Count the writes left without an offer, which must be the skipped ones
    sure_left  = 0;
    maybe_left = 0;
    foreach (writes[key]) begin
      for (int j = 0; j < writes[key].size(); j++) begin
        if (writes[key][j].used) continue;
        if (writes[key][j].sure) sure_left++;
        else maybe_left++;
      end
    end
    $display(
        "[%0d] %s: %0d offers matched line by line, %0d without a write, %0d hinted lines left without an offer (%0d refused)",
        cycle, what, watch_log.size() - hint_first_offer - lone, lone, sure_left + maybe_left,
        maybe_left);
    check(lone == 0, $sformatf(
          "%s: %0d offers match no hinted line write of their line and core", what, lone));
    check(skipped >= sure_left && skipped <= sure_left + maybe_left, $sformatf(
          "%s: %0d hinted lines written without an offer (%0d more refused), %0d skipped",
          what,
          sure_left,
          maybe_left,
          skipped
          ));
  endfunction

`else

  // The behavioural home makes no offers, so the self-tests send no hint
  task automatic hint_start(int unsigned pct);
  endtask

  task automatic hint_check(string what);
  endtask

`endif

  // Wait for the pull of a line by a core, and return its entry
  task automatic watch_wait_pull(int c, addr_t line, output int e, input int limit = 2000);
    longint unsigned t0;
    t0 = cycle;
    e  = -1;
    while (e < 0) begin
      foreach (watch_done[i])
      if (watch_log[watch_done[i]].core == c && watch_log[watch_done[i]].line == line) begin
        e = watch_done[i];
        watch_done.delete(i);
        break;
      end
      if (e >= 0) break;
      if (cycle - t0 > limit) begin
        fail($sformatf("core %0d never pulled line %h", c, line));
        return;
      end
      tick();
    end
  endtask

  // Unloaded delivery of a one-line hinted stash to the named L2, which answers at once
  task automatic test_l2s_delivery();
    int unsigned lat[$];
    int unsigned b_lat[$];
    int unsigned offered;
    int unsigned accepted;
    int unsigned skipped;
    isl_stash_txn t;
    int e;
    l2s_answer_delay = 0;
    offer_counters_clear();
    for (int i = 0; i < 16; i++) begin
      addr_t x;
      int c;
      x = addr_t'(64'hC0000 + i * 64);
      c = i % C;
      t = full_stash(x, 1, i, 0);
      name_core(t, c);
      stash_q.push_back(t);
      wait_stash(t);
      watch_wait_pull(c, x, e);
      if (e < 0) continue;
      $display(
          "[%0d] line %h to core %0d: last W %0d, B %0d, SNP_STASH %0d, accept %0d, beats %0d and %0d",
          cycle, x, c, t.t_last_w, t.t_b, watch_log[e].t_offer, watch_log[e].t_answer,
          watch_log[e].t_first, watch_log[e].t_last);
      check(watch_log[e].rsp == RSP_DATA && watch_log[e].gnt == GNT_E, $sformatf(
            "pull of line %h answered %0d with grant %0d, expected data granted E",
            x,
            watch_log[e].rsp,
            watch_log[e].gnt
            ));
      check(watch_log[e].data == t.data[0], $sformatf(
            "pull of line %h returned other data than the stash wrote", x));
      lat.push_back(int'(watch_log[e].t_last - t.t_last_w));
      b_lat.push_back(int'(t.t_b - t.t_last_w));
      tick(40);
    end
    $display("[%0d] B after the last W: at most %0d cycles", cycle, maximum(b_lat));
    measure("L2 stash delivery, last W to the last beat of the pull", maximum(lat), 40, lat.size());
    offer_counters_read(offered, accepted, skipped);
    check(offered == 16 && accepted == 16 && skipped == 0, $sformatf(
          "offer counters read %0d offered, %0d accepted, %0d skipped after 16 pulled stashes",
          offered,
          accepted,
          skipped
          ));
  endtask

  // A packet ring stashed at the full rate in transactions of one to four lines, naming the
  // cores in turn. Every offer is accepted, and the pull is the only read of the line. The
  // ring either fits the two pinned ways, so every stash rewrites a line that an L2 holds, or
  // is twice as large, so every stash evicts a pinned line that an L2 holds. The first lap
  // only warms up.
  task automatic test_l2s_ring(bit fits);
    int answered[$];
    int named[RING_LAPS][$];
    int txn_of[RING_LAPS][$];
    int unsigned pulled[RING_LAPS][$];
    int unsigned done_txns;
    int unsigned pulls;
    int unsigned missing;
    int unsigned pull_lat[$];
    int unsigned answer_lat[$];
    int unsigned offer_lat[$];
    int unsigned issue_lat[$];
    longint unsigned after_b;
    int unsigned offered;
    int unsigned accepted;
    int unsigned skipped;
    longint unsigned t0;
    string name;

    name = fits ? "hinted ring that fits the pinned ways" : "hinted ring twice the pinned ways";
    configure(16'hFFFF, 16'hC000);
    offer_counters_clear();
    ring_cut(fits, 1);

    // Note the core and transaction of every line of every lap
    for (int lap = 0; lap < RING_LAPS; lap++) begin
      for (int unsigned pos = 0; pos < ring_len; pos++) begin
        named[lap].push_back(-1);
        txn_of[lap].push_back(-1);
        pulled[lap].push_back(0);
      end
    end
    foreach (ring_txns[i]) begin
      foreach (ring_txns[i].lines[k]) begin
        int unsigned pos;
        pos = int'(ring_txns[i].lines[k] - ring_base);
        named[ring_lap_of[i]][pos]  = i % C;
        txn_of[ring_lap_of[i]][pos] = i;
      end
    end
    $display("[%0d] %s: %0d laps of %0d lines in %0d transactions, %0d pinned lines", cycle, name,
             RING_LAPS, ring_len, ring_txns.size(), ring_capacity);

    // Stream every lap back to back, the L2s answering each snoop and offer within 4 cycles
    // and returning its SNP credit with the answer
    l2_prompt_snoops = 1;
    watch_done.delete();
    ring_send();
    done_txns = 0;
    pulls = 0;
    after_b = 0;
    t0 = cycle;
    while (after_b < 300) begin
      tick();
      if (done_txns == ring_txns.size()) after_b++;

      // Measure from the first W beat of the second lap
      if (ring_second_lap()) watch_snoop_answer_max = 0;

      // Note the B of every transaction
      ring_take_b(answered);
      done_txns += answered.size();

      // Check every pull against the latest stash of its line before the offer: the named
      // core, once, a hit granted S on the pinned line
      while (watch_done.size() != 0) begin
        int e;
        int lap;
        int unsigned pos;
        addr_t x;
        isl_stash_txn t;
        e = watch_done.pop_front();
        x = watch_log[e].line;
        pulls++;
        if (x < ring_base || x >= ring_base + ring_len) begin
          fail($sformatf("%s: pull of line %h outside the ring", name, x));
          continue;
        end
        pos = int'(x - ring_base);
        lap = -1;
        for (int l = 0; l < RING_LAPS; l++) begin
          t = ring_txns[txn_of[l][pos]];
          if (t.t_aw != 0 && t.t_aw <= watch_log[e].t_offer) lap = l;
        end
        if (lap < 0) begin
          fail($sformatf("%s: line %h offered before it was stashed", name, x));
          continue;
        end
        t = ring_txns[txn_of[lap][pos]];
        pulled[lap][pos]++;
        check(pulled[lap][pos] == 1, $sformatf(
              "%s: line %h of lap %0d pulled %0d times", name, x, lap + 1, pulled[lap][pos]));
        check(watch_log[e].core == named[lap][pos], $sformatf(
              "%s: line %h of lap %0d pulled by core %0d, named core %0d",
              name,
              x,
              lap + 1,
              watch_log[e].core,
              named[lap][pos]
              ));
        check(watch_log[e].rsp == RSP_DATA && watch_log[e].gnt == GNT_S, $sformatf(
              "%s: pull of line %h answered %0d with grant %0d",
              name,
              x,
              watch_log[e].rsp,
              watch_log[e].gnt
              ));

        // An offer of an early line can come before the last W of its transaction
        if (lap != 0) begin
          pull_lat.push_back(int'(watch_log[e].t_last - t.t_last_w));
          answer_lat.push_back(int'(watch_log[e].t_answer - watch_log[e].t_offer));
          offer_lat.push_back(
              watch_log[e].t_offer > t.t_last_w ? int'(watch_log[e].t_offer - t.t_last_w) : 0);
          issue_lat.push_back(int'(watch_log[e].t_first - watch_log[e].t_answer));
        end
      end
      if (cycle - t0 > 100 * RING_LAPS * ring_len) begin
        fail($sformatf("%s: %0d of %0d transactions answered", name, done_txns, ring_txns.size()));
        break;
      end
    end
    wait_quiet();
    tick(300);
    missing = 0;
    for (int l = 0; l < RING_LAPS; l++)
      for (int unsigned pos = 0; pos < ring_len; pos++)
        if (pulled[l][pos] == 0) begin
          missing++;
          if (missing <= 10)
            $display(
                "[%0d] %s: line %h of lap %0d was never pulled", cycle, name, ring_base + pos, l + 1
            );
        end

    // Measure throughput, B and the steps of an offer over the last laps
    ring_report(name);
    $display("MEASURE %s, last W to the last beat of the pull, laps 2 to %0d: %s (%0d pulls)", name,
             RING_LAPS, max_and_mean(pull_lat), pull_lat.size());
    $display("MEASURE %s: last W to SNP_STASH %0d to %0d cycles, median %0d, 99th percentile %0d",
             name, minimum(offer_lat), maximum(offer_lat), percentile(offer_lat, 50),
             percentile(offer_lat, 99));
    $display(
        "MEASURE %s: SNP_STASH to its answer at most %0d cycles, answer to the first beat of the pull at most %0d",
        name, maximum(answer_lat), maximum(issue_lat));
    $display("MEASURE %s: line snoop to its answer at most %0d cycles, laps 2 to %0d", name,
             watch_snoop_answer_max, RING_LAPS);
    measure($sformatf("full-line stash B, %s", name), maximum(ring_b_lat), fits ? 30 : 20,
            ring_b_lat.size());

    // Check that every hinted line was offered once and accepted, with none skipped
    offer_counters_read(offered, accepted, skipped);
    $display("MEASURE %s: %0d hinted lines, L2S_OFFERED %0d, L2S_ACCEPTED %0d, L2S_SKIPPED %0d",
             name, RING_LAPS * ring_len, offered, accepted, skipped);
    check(skipped == 0, $sformatf("%s: %0d offers skipped", name, skipped));
    check(offered == RING_LAPS * ring_len && accepted == offered, $sformatf(
          "%s: %0d offered and %0d accepted for %0d hinted lines",
          name,
          offered,
          accepted,
          RING_LAPS * ring_len
          ));
    check(watch_declines == 0 && watch_strays == 0, $sformatf(
          "%s: %0d offers declined and %0d stray answers", name, watch_declines, watch_strays));
    check(missing == 0 && pulls == RING_LAPS * ring_len, $sformatf(
          "%s: %0d pulls for %0d hinted lines, %0d lines never pulled",
          name,
          pulls,
          RING_LAPS * ring_len,
          missing
          ));

    l2_prompt_snoops = 0;
    ring_final_checks(name, fits, named[RING_LAPS-1], "all stashes full lines and pulls hits");
  endtask
