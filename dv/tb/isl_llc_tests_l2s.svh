  // L2 stash tests

  bit l2s_used[addr_t];

  // A fresh line of a set and slice, with a tag above those of the other tests
  function automatic addr_t l2s_line(int unsigned set, int unsigned slice);
    addr_t line;
    for (addr_t tag = 8192; tag < 64'd1 << 20; tag++) begin
      line = (tag << tb_set_w) | addr_t'(set % (1 << tb_set_w));
      if (slice_of(line) == slice && !l2s_used.exists(line)) begin
        l2s_used[line] = 1;
        return line;
      end
    end
    return 0;
  endfunction

  task automatic l2s_reg_read(bit [11:0] a, output bit [31:0] d);
    bit err;
    apb_read(a, d, err);
    check(!err, $sformatf("APB read of %h refused", a));
  endtask

  task automatic l2s_reg_write(bit [11:0] a, bit [31:0] d);
    bit err;
    apb_write(a, d, err);
    check(!err, $sformatf("APB write of %h to %h refused", d, a));
  endtask

  // Full-line stash with the L2 hint for one core
  function automatic isl_stash_txn l2s_stash(addr_t line, int lines, int id, int core, bit pin = 0,
                                             int part = 0);
    isl_stash_txn t;
    t = full_stash(line, lines, id, pin);
    t.user = stash_user(pin, part, 1, core);
    return t;
  endfunction

  // Start a test with accepting L2s, empty logs and cleared counters
  task automatic l2s_begin();
    wait_quiet();
    tick(20);
    for (int c = 0; c < MAX_CORES; c++) begin
      l2s_policy[c] = L2S_ACCEPT;
      l2s_answer_hold[c] = 0;
      l2_snp_credit_hold[c] = 0;
      l2s_answer_wait[c] = 0;
      l2s_log[c].delete();
    end
    l2s_decline_pct = 0;
    l2s_answer_delay = 0;
    l2s_log_on = 1;
    l2s_reg_write(REG_L2S_OFFERED, 32'h0);
    l2s_reg_write(REG_L2S_ACCEPTED, 32'h0);
    l2s_reg_write(REG_L2S_SKIPPED, 32'h0);
  endtask

  task automatic l2s_counters(output bit [31:0] offered, output bit [31:0] accepted,
                              output bit [31:0] skipped);
    l2s_reg_read(REG_L2S_OFFERED, offered);
    l2s_reg_read(REG_L2S_ACCEPTED, accepted);
    l2s_reg_read(REG_L2S_SKIPPED, skipped);
  endtask

  task automatic l2s_expect_counters(int offered, int accepted, int skipped, string what);
    bit [31:0] o;
    bit [31:0] a;
    bit [31:0] s;
    l2s_counters(o, a, s);
    $display("[%0d] %s: L2S_OFFERED %0d, L2S_ACCEPTED %0d, L2S_SKIPPED %0d", cycle, what, o, a, s);
    check(
        o == 32'(offered) && a == 32'(accepted) && s == 32'(skipped), $sformatf(
        "%s: counters %0d %0d %0d, expected %0d %0d %0d", what, o, a, s, offered, accepted, skipped
        ));
  endtask

  // Wait until a core has seen n offers in all
  task automatic wait_offers(int c, int n, int limit = 3000);
    longint unsigned t0;
    t0 = cycle;
    while (l2s_log[c].size() < n) begin
      if (cycle - t0 > limit) begin
        fail($sformatf("core %0d saw %0d offers, expected %0d", c, l2s_log[c].size(), n));
        return;
      end
      tick();
    end
  endtask

  // Newest offer of a line to a core, or -1
  function automatic int l2s_find(int c, addr_t x);
    for (int k = l2s_log[c].size() - 1; k >= 0; k--) if (l2s_log[c][k].line == x) return k;
    return -1;
  endfunction

  // Wait for the offer of a line and its pull, then check the grant and data
  task automatic l2s_expect_pull(int c, addr_t x, line_t want, int gnt, string what,
                                 int limit = 3000);
    longint unsigned t0;
    int k;
    t0 = cycle;
    k  = l2s_find(c, x);
    while ((k < 0 || l2s_log[c][k].done == 0) && cycle - t0 < limit) begin
      tick();
      k = l2s_find(c, x);
    end
    if (k < 0 || l2s_log[c][k].done == 0) begin
      fail($sformatf("%s: core %0d has no completed pull of line %h", what, c, x));
      return;
    end
    $display("[%0d] %s: core %0d offered line %h at %0d, accepted with ID %0d, pulled at %0d",
             cycle, what, c, x, l2s_log[c][k].seen, l2s_log[c][k].txid, l2s_log[c][k].done);
    check(l2s_log[c][k].answer == SRSP_STASH_ACCEPT && l2s_log[c][k].rsp == RSP_DATA, $sformatf(
          "%s: answer %0d response %0d", what, l2s_log[c][k].answer, l2s_log[c][k].rsp));
    check(gnt < 0 || l2s_log[c][k].gnt == gnt, $sformatf(
          "%s: pull granted %0d, expected %0d", what, l2s_log[c][k].gnt, gnt));
    check(l2s_log[c][k].data == want, $sformatf(
          "%s: core %0d pulled line %h without the expected data", what, c, x));
  endtask

  // Wait for an offer and check that it was declined for the given reason and never pulled
  task automatic l2s_expect_decline(int c, addr_t x, int why, string what, int limit = 3000);
    longint unsigned t0;
    int k;
    t0 = cycle;
    k  = l2s_find(c, x);
    while (k < 0 && cycle - t0 < limit) begin
      tick();
      k = l2s_find(c, x);
    end
    if (k < 0) begin
      fail($sformatf("%s: core %0d got no offer of line %h", what, c, x));
      return;
    end
    tick(60);
    $display("[%0d] %s: core %0d declined line %h, reason %0d", cycle, what, c, x,
             l2s_log[c][k].why);
    check(l2s_log[c][k].answer == SRSP_STASH_DECLINE && l2s_log[c][k].why == why, $sformatf(
          "%s: answer %0d reason %0d, expected a decline for reason %0d",
          what,
          l2s_log[c][k].answer,
          l2s_log[c][k].why,
          why
          ));
    check(l2s_log[c][k].done == 0, $sformatf("%s: declined line %h was pulled", what, x));
  endtask

  task automatic l2s_evict(int c, addr_t x);
    l2_done_t d;
    if (ref_model.state_of(c, x) != ST_I) begin
      l2_op(c, REQ_EVICT, x, d);
      expect_rsp(d, RSP_EVICT_ACK, -1, "Evict of a pulled line");
    end
  endtask

  // Spend all but the last SNP credit of one core with offers it declines, and keep them.
  // The block keeps the last credit for line and range snoops, so it sends no further offer.
  task automatic l2s_spend_credits(int c, int set);
    isl_stash_txn t;
    int n;
    n = l2s_log[c].size();
    l2_snp_credit_hold[c] = 1;
    l2s_policy[c] = L2S_DECLINE;
    for (int i = 0; i < SNP_CREDITS - 1; i++) begin
      t = l2s_stash(l2s_line(set + i, i % P_SLICES), 1, i, c);
      stash_q.push_back(t);
      wait_stash(t);
    end
    wait_offers(c, n + SNP_CREDITS - 1);
    l2s_policy[c] = L2S_ACCEPT;
    $display("[%0d] core %0d holds back its SNP credits, the block has one left", cycle, c);
  endtask

  // An offer at each of the three points, a line per slice, then several lines and a pinned way
  task automatic test_l2s_accept();
    isl_stash_txn t;
    l2_done_t d;
    int offers;
    int unsigned reads;
    l2s_begin();
    offers = 0;
    for (int sl = 0; sl < P_SLICES; sl++) begin
      addr_t x;
      int c;
      int h;
      c = (3 * sl + 1) % C;
      h = (c + 1) % C;

      x = l2s_line(100 + sl, sl);
      $display("[%0d] full-line stash miss of %h for core %0d", cycle, x, c);
      reads = mem_reads[sl];
      t = l2s_stash(x, 1, sl, c);
      stash_q.push_back(t);
      wait_stash(t);
      l2s_expect_pull(c, x, t.line_bytes[x], GNT_E, "full-line miss");
`ifndef ISL_TB_SELFTEST
      check(mem_reads[sl] == reads, $sformatf("pull of the stashed line %h missed", x));
`endif
      check(ref_model.state_of(c, x) == ST_E, $sformatf("core %0d does not hold line %h in E", c, x
            ));
      l2s_evict(c, x);
      offers++;

      x = l2s_line(120 + sl, sl);
      $display("[%0d] partial stash miss of %h for core %0d", cycle, x, c);
      t = partial_stash(x, sl);
      t.user = stash_user(0, 0, 1, c);
      stash_q.push_back(t);
      wait_stash(t);
      l2s_expect_pull(c, x, ref_model.cur(x), GNT_E, "partial miss");
      l2s_evict(c, x);
      offers++;

      x = l2s_line(140 + sl, sl);
      $display("[%0d] full-line stash of %h over core %0d, for core %0d", cycle, x, h, c);
      l2_op(h, REQ_READ_UNIQUE, x, d);
      l2_op(h, CMD_STORE, x, d);
      t = l2s_stash(x, 1, sl, c);
      stash_q.push_back(t);
      wait_stash(t);
      check(ref_model.state_of(h, x) == ST_I, $sformatf("core %0d kept line %h", h, x));
      l2s_expect_pull(c, x, t.line_bytes[x], GNT_E, "full line over a holder");
      l2s_evict(c, x);
      offers++;
    end

    $display("[%0d] four-line stash for core 2", cycle);
    t = l2s_stash(l2s_line(160, 0), 4, 7, 2);
    stash_q.push_back(t);
    wait_stash(t);
    foreach (t.lines[i]) begin
      l2s_expect_pull(2, t.lines[i], t.line_bytes[t.lines[i]], GNT_E, "four-line stash");
      l2s_evict(2, t.lines[i]);
      offers++;
    end

`ifndef ISL_TB_SELFTEST
    $display("[%0d] pinned stash for core 5, pulled shared", cycle);
    configure(16'hFFFF, 16'h000F);
    t = l2s_stash(l2s_line(170, P_SLICES - 1), 1, 3, 5, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(5, t.lines[0], t.line_bytes[t.lines[0]], GNT_S, "pinned line");
    l2s_evict(5, t.lines[0]);
    offers++;
    configure(16'hFFFF, 16'h0000);
`endif

    wait_quiet();
    l2s_expect_counters(offers, offers, 0, "after every offer was pulled");
    flush_all();
  endtask

  // Each reason for a decline, each one on its own line
  task automatic test_l2s_decline();
    isl_stash_txn t;
    l2_done_t d;
    addr_t x;
    int offers;
    int accepts;
    l2s_begin();
    offers  = 0;
    accepts = 0;

    $display("[%0d] core 1 declines every offer", cycle);
    l2s_policy[1] = L2S_DECLINE;
    x = l2s_line(200, 0);
    t = l2s_stash(x, 1, 1, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_decline(1, x, L2S_WHY_POLICY, "policy");
    check(ref_model.state_of(1, x) == ST_I, "declined line held");
    l2s_policy[1] = L2S_ACCEPT;
    offers++;

    $display("[%0d] core 1 holds the line when the offer arrives", cycle);
    l2s_spend_credits(1, 210);
    offers += SNP_CREDITS - 1;
    x = l2s_line(220, 1);
    t = l2s_stash(x, 1, 2, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2_op(1, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "read of the offered line");
    tick(30);
    l2_snp_credit_hold[1] = 0;
    l2s_expect_decline(1, x, L2S_WHY_COPY, "copy held");
    l2s_evict(1, x);
    offers++;

    $display("[%0d] core 1 owes the CompAck of the line when the offer arrives", cycle);
    l2s_spend_credits(1, 230);
    offers += SNP_CREDITS - 1;
    x = l2s_line(240, 2 % P_SLICES);
    t = l2s_stash(x, 1, 3, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2_srsp_min = 400;
    l2_op(1, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "read of the offered line");
    l2_snp_credit_hold[1] = 0;
    l2s_expect_decline(1, x, L2S_WHY_COMPACK, "CompAck owed");
    l2_srsp_min = 0;
    wait_quiet();
    l2s_evict(1, x);
    offers++;

    $display("[%0d] core 1 has a read of the line outstanding when the offer arrives", cycle);
    l2s_spend_credits(1, 250);
    offers += SNP_CREDITS - 1;
    x = l2s_line(260, 3 % P_SLICES);
    t = l2s_stash(x, 1, 4, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2_op(2, REQ_READ_UNIQUE, x, d);
    l2_op(2, CMD_STORE, x, d);
    isl_llc_tb.g_l2[2].u_l2.snoop_hold = 300;
    l2_req(1, REQ_READ_SHARED, x);
    tick(40);
    l2_snp_credit_hold[1] = 0;
    l2s_expect_decline(1, x, L2S_WHY_BUSY, "request outstanding");
    l2_wait(1, d);
    expect_rsp(d, RSP_DATA, GNT_S, "read behind the held snoop");
    isl_llc_tb.g_l2[2].u_l2.snoop_hold = 0;
    l2s_evict(1, x);
    offers++;

    // The behavioural home reads memory for every stash, so it cannot hold fills here
`ifndef ISL_TB_SELFTEST
    $display("[%0d] core 1 has all 16 IDs open when the offer arrives", cycle);
    mem_hold = 1;
    for (int i = 0; i < 16; i++) l2_req(1, REQ_READ_SHARED, l2s_line(270 + i, i % P_SLICES));
    while (l2_open[1] != 16) tick();
    x = l2s_line(290, 0);
    t = l2s_stash(x, 1, 5, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_decline(1, x, L2S_WHY_IDS, "no free ID");
    mem_hold = 0;
    for (int i = 0; i < 16; i++) begin
      l2_wait(1, d);
      expect_rsp(d, RSP_DATA, -1, "held read");
    end
    offers++;

`endif

    $display("[%0d] the next offer is accepted", cycle);
    x = l2s_line(295, 1);
    t = l2s_stash(x, 1, 6, 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(1, x, t.line_bytes[x], GNT_E, "after the declines");
    offers++;
    accepts++;
    wait_quiet();
    l2s_expect_counters(offers, accepts, 0, "after the declines");
    flush_all();
  endtask

  // A full offer table skips offers without holding back B
  task automatic test_l2s_table_full();
    isl_stash_txn t;
    isl_stash_txn all[$];
    int extra;
    extra = 3;
    l2s_begin();
    l2s_answer_hold[3] = 1;
    $display("[%0d] %0d hinted stashes to slice 0 for core 3, which holds its answers", cycle,
             P_OFFERS + extra);
    for (int i = 0; i < P_OFFERS + extra; i++) begin
      t = l2s_stash(l2s_line(300 + i, 0), 1, i % 16, 3);
      stash_q.push_back(t);
      wait_stash(t);
      all.push_back(t);
`ifndef ISL_TB_SELFTEST
      check(t.t_b - t.t_last_w <= 20, $sformatf(
            "stash %0d: B %0d cycles after its last W beat", i, t.t_b - t.t_last_w));
`endif
    end
    tick(4);
    l2s_expect_counters(P_OFFERS, 0, extra, "with the table full");
    wait_offers(3, P_OFFERS);
    tick(100);
    check(l2s_log[3].size() == P_OFFERS, $sformatf(
          "core 3 saw %0d offers with %0d entries", l2s_log[3].size(), P_OFFERS));
    l2s_answer_hold[3] = 0;
    foreach (all[i])
      if (l2s_find(3, all[i].lines[0]) >= 0)
        l2s_expect_pull(3, all[i].lines[0], all[i].line_bytes[all[i].lines[0]], GNT_E,
                        "pull after the table filled");
    wait_quiet();
    l2s_expect_counters(P_OFFERS, P_OFFERS, extra, "after the pulls");

    $display("[%0d] the freed entries take new offers", cycle);
    t = l2s_stash(l2s_line(330, 0), 1, 1, 3);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(3, t.lines[0], t.line_bytes[t.lines[0]], GNT_E, "offer after the skips");
    wait_quiet();
    l2s_expect_counters(P_OFFERS + 1, P_OFFERS + 1, extra, "after a further offer");
    flush_all();
  endtask

  // A pull meets a second stash of its line
  task automatic test_l2s_second_stash();
    isl_stash_txn t;
    isl_stash_txn t2;
    l2_done_t d;
    addr_t x;
    int k;
    l2s_begin();

    $display("[%0d] a second stash rewrites the line before the pull is served", cycle);
    x = l2s_line(340, 1);
    l2s_answer_hold[4] = 1;
    t = l2s_stash(x, 1, 1, 4);
    stash_q.push_back(t);
    wait_stash(t);
    wait_offers(4, 1);
    t2 = full_stash(x, 1, 2, 0);
    stash_q.push_back(t2);
    wait_stash(t2);
    l2s_answer_hold[4] = 0;
    l2s_expect_pull(4, x, t2.line_bytes[x], GNT_E, "pull after a second stash");
    l2s_evict(4, x);

    $display("[%0d] a hinted second stash is declined while the first is accepted", cycle);
    x = l2s_line(345, 2 % P_SLICES);
    l2s_answer_hold[4] = 1;
    t = l2s_stash(x, 1, 3, 4);
    stash_q.push_back(t);
    wait_stash(t);
    wait_offers(4, 2);
    t2 = l2s_stash(x, 1, 4, 4);
    stash_q.push_back(t2);
    wait_stash(t2);
    wait_offers(4, 3);
    k = l2s_find(4, x);
    check(k == 2 && l2s_log[4][k].answer == SRSP_STASH_DECLINE && l2s_log[4][k].why == L2S_WHY_BUSY,
          "second offer of the line not declined as outstanding");
    l2s_answer_hold[4] = 0;
    tick(100);
    check(l2s_log[4][1].done != 0 && l2s_log[4][1].data == t2.line_bytes[x], $sformatf(
          "pull of line %h did not return the second stash's data", x));
    l2s_evict(4, x);

    $display("[%0d] a second stash after the pull recalls the pulled copy", cycle);
    x = l2s_line(350, 3 % P_SLICES);
    t = l2s_stash(x, 1, 5, 4);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(4, x, t.line_bytes[x], GNT_E, "pull before a second stash");
    t2 = full_stash(x, 1, 6, 0);
    stash_q.push_back(t2);
    wait_stash(t2);
    check(ref_model.state_of(4, x) == ST_I, "pulled copy kept through a second stash");
    l2_op(6, REQ_READ_SHARED, x, d);
    check(d.data == t2.line_bytes[x], "read after the second stash without its data");
    l2s_evict(6, x);
    wait_quiet();
    l2s_expect_counters(4, 3, 0, "after the second stashes");
    flush_all();
  endtask

  task automatic l2s_commit_masks(bit [15:0] masks[8]);
    for (int p = 0; p < PARTS; p++) l2s_reg_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, masks[p]});
    l2s_reg_write(REG_SHADOW_PINNED, 32'h0);
    l2s_reg_write(REG_COMMIT, 32'h1);
    tick(20);
  endtask

  // Another core takes the line for writing before the pull is served
  task automatic test_l2s_other_core();
    isl_stash_txn t;
    l2_done_t d;
    addr_t x;
    l2s_begin();
    x = l2s_line(560, 2 % P_SLICES);
    l2s_answer_hold[1] = 1;
    t = l2s_stash(x, 1, 1, 1);
    stash_q.push_back(t);
    wait_stash(t);
    wait_offers(1, 1);
    $display("[%0d] core 2 writes line %h while core 1 holds its accept back", cycle, x);
    l2_op(2, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique before the pull");
    l2_op(2, CMD_STORE, x, d);
    l2s_answer_hold[1] = 0;
    l2s_expect_pull(1, x, ref_model.cur(x), GNT_S, "pull after another core's store");
    check(ref_model.state_of(2, x) == ST_S, "the writer was not snooped down to S by the pull");
    wait_quiet();
    l2s_expect_counters(1, 1, 0, "after the pull");
    flush_all();
  endtask

  // Occupancy of every partition
  task automatic l2s_occupancy(output int unsigned occ[8]);
    bit [31:0] v;
    for (int p = 0; p < PARTS; p++) begin
      l2s_reg_read(REG_OCC0 + 12'(4 * p), v);
      occ[p] = v;
    end
  endtask

  // A pull that misses after its line was evicted fills into the stash's partition
  task automatic test_l2s_evicted();
    bit [15:0] masks[8];
    int unsigned occ0[8];
    int unsigned occ1[8];
    isl_stash_txn t;
    l2_done_t d;
    addr_t x;
    addr_t y;
    int unsigned reads;
    int sl;
    l2s_begin();
    foreach (masks[p]) masks[p] = 16'hFFFE;
    masks[5] = 16'h0001;
    l2s_commit_masks(masks);
    sl = 1 % P_SLICES;
    x  = l2s_line(360, sl);
    y  = l2s_line(360, sl);

    $display("[%0d] stash of %h in partition 5, which owns way 0 alone, for core 5", cycle, x);
    l2s_answer_hold[5] = 1;
    t = l2s_stash(x, 1, 1, 5, 0, 5);
    stash_q.push_back(t);
    wait_stash(t);
    wait_offers(5, 1);
    $display("[%0d] core 6 reads %h in partition 5, evicting the stashed line", cycle, y);
    l2_op(6, REQ_READ_SHARED, y, d, 0, 5);
    expect_rsp(d, RSP_DATA, GNT_E, "read evicting the stashed line");
    l2s_evict(6, y);
    tick(50);
    l2s_occupancy(occ0);
    reads = mem_reads[sl];
    l2s_answer_hold[5] = 0;
    l2s_expect_pull(5, x, t.line_bytes[x], GNT_E, "pull of an evicted line");
    check(mem_reads[sl] == reads + 1, $sformatf(
          "pull of the evicted line made %0d memory reads", mem_reads[sl] - reads));
    wait_quiet();
    l2s_occupancy(occ1);
    for (int p = 0; p < PARTS; p++)
      check(occ1[p] == occ0[p], $sformatf(
            "OCC[%0d] %0d after the pull, %0d before", p, occ1[p], occ0[p]));
    reads = mem_reads[sl];
    l2_op(6, REQ_READ_SHARED, y, d, 0, 5);
    check(mem_reads[sl] == reads + 1, "the pull did not take way 0 from the other line");
    l2s_evict(6, y);
    l2s_evict(5, x);
    foreach (masks[p]) masks[p] = 16'hFFFF;
    l2s_commit_masks(masks);
    flush_all();
  endtask

  // State of window 0 in one slice
  task automatic l2s_win_state(int sl, output int st);
    bit [31:0] v;
    l2s_reg_read(REG_WIN_STATE, v);
    st = int'(v[sl*4+:2]);
  endtask

  // Pulls served in OPENING and in OPEN, and stashes refused by the window
  task automatic test_l2s_window();
    isl_stash_txn tx;
    isl_stash_txn ty;
    isl_stash_txn t;
    bit err;
    int st;
    int k;
    int unsigned took;
    addr_t page;
    addr_t x;
    addr_t y;
    addr_t z;
    l2s_begin();
    page = addr_t'(64'h3_0000) >> 6;
    x = page << 6;
    y = x + 5;

    $display("[%0d] stashes of %h for core 1 and %h for core 2, both answers held", cycle, x, y);
    l2s_answer_hold[1] = 1;
    l2s_answer_hold[2] = 1;
    tx = l2s_stash(x, 1, 1, 1);
    ty = l2s_stash(y, 1, 2, 2);
    stash_q.push_back(tx);
    stash_q.push_back(ty);
    wait_stash(tx);
    wait_stash(ty);
    wait_offers(1, 1);
    wait_offers(2, 1);

    $display("[%0d] window 0 opens over page %h", cycle, page);
    set_window(0, 32'(page), 32'(page), 1, err);
    check(!err, "window commit refused");
    do begin
      tick(4);
      l2s_win_state(slice_of(x), st);
    end while (st == WIN_CLOSED);
    check(st == WIN_OPENING, $sformatf("slice %0d went to state %0d", slice_of(x), st));
    l2s_answer_hold[1] = 0;
    l2s_expect_pull(1, x, tx.line_bytes[x], GNT_RO, "pull in OPENING");
    l2s_win_state(slice_of(x), st);
    check(st == WIN_OPENING, $sformatf("pull in OPENING served after state %0d", st));
    wait_window(0, WIN_OPEN, 40000, took);
    l2s_answer_hold[2] = 0;
    l2s_expect_pull(2, y, ty.line_bytes[y], GNT_RO, "pull in OPEN");

    $display("[%0d] hinted stashes into the OPEN window make no offer", cycle);
    z = x + 9;
    t = l2s_stash(z, 1, 3, 3);
    t.exp_resp = AXI_RESP_SLVERR;
    stash_q.push_back(t);
    wait_stash(t);

    z = x + 60;
    t = l2s_stash(z, 4, 4, 3);
    t.exp_resp = AXI_RESP_SLVERR;
    stash_q.push_back(t);
    wait_stash(t);
    tick(50);
    check(l2s_log[3].size() == 0, $sformatf(
          "%0d offers of lines refused by the window", l2s_log[3].size()));
    l2s_expect_counters(2, 2, 0, "with the window open");

    $display("[%0d] window 0 closes", cycle);
    set_window(0, 32'(page), 32'(page), 0, err);
    wait_window(0, WIN_CLOSED, 40000, took);
    check(ref_model.state_of(1, x) == ST_I && ref_model.state_of(2, y) == ST_I,
          "RO copy kept after the window closed");
    flush_all();
  endtask

  // The offer waits for an SNP credit and is then delivered
  task automatic test_l2s_snp_credits();
    isl_stash_txn t;
    addr_t x;
    l2s_begin();
    l2s_spend_credits(6, 400);
    x = l2s_line(410, 0);
    t = l2s_stash(x, 1, 9, 6);
    stash_q.push_back(t);
    wait_stash(t);
    tick(300);
    check(l2s_log[6].size() == SNP_CREDITS - 1, $sformatf(
          "core 6 saw %0d offers with one SNP credit left", l2s_log[6].size() - SNP_CREDITS + 1));
    l2s_expect_counters(SNP_CREDITS, 0, 0, "with the offer waiting for a second credit");
    l2_snp_credit_hold[6] = 0;
    $display("[%0d] core 6 returns its SNP credits", cycle);
    l2s_expect_pull(6, x, t.line_bytes[x], GNT_E, "offer after the credits came back");
    wait_quiet();
    l2s_expect_counters(SNP_CREDITS, 1, 0, "after the pull");
    flush_all();
  endtask

`ifndef ISL_TB_SELFTEST
  // Drive one SRSP message in place of an idle L2
  localparam int L2S_HOME_W = ((P_SLICES > 1) ? $clog2(P_SLICES) : 1) + 8;
  logic [C-1:0] l2s_inj_valid;
  logic [C*SRSP_OP_W-1:0] l2s_inj_op;
  logic [C*L2S_HOME_W-1:0] l2s_inj_home;
  logic [C*TXID_W-1:0] l2s_inj_txid;

  task automatic l2s_send_answer(int c, int op, bit [15:0] home, int txid);
    l2s_inj_valid = C'(1) << c;
    l2s_inj_op = (C * SRSP_OP_W)'(op) << (c * SRSP_OP_W);
    l2s_inj_home = (C * L2S_HOME_W)'(home) << (c * L2S_HOME_W);
    l2s_inj_txid = (C * TXID_W)'(txid) << (c * TXID_W);
    force isl_llc_tb.srsp_valid = l2s_inj_valid;
    force isl_llc_tb.srsp_op = l2s_inj_op;
    force isl_llc_tb.srsp_home = l2s_inj_home;
    force isl_llc_tb.srsp_txid = l2s_inj_txid;
    tick();
    release isl_llc_tb.srsp_valid;
    release isl_llc_tb.srsp_op;
    release isl_llc_tb.srsp_home;
    release isl_llc_tb.srsp_txid;
  endtask

  // Answer not owed: dropped, logged as KIND 5 with the core and opcode, and nothing changes
  task automatic l2s_proto_case(int c, int op, bit [15:0] home, string what);
    bit [15:0] info;
    $display("[%0d] core %0d sends %s", cycle, c, what);
    l2s_send_answer(c, op, home, 5);
    tick(10);
    check(irq === 1'b1, $sformatf("no interrupt after %s", what));
    expect_status(6'h20, what);
    info = {3'(c), 3'(op), 1'b0, 1'b1, home[7:0]};
    proto_log_check(what, 5, int'(home[15:8]), info, 0);
    clear_errors();
  endtask

  // Offer answers that no offer waits for, and an accept with an ID the core has open
  task automatic test_l2s_proto();
    isl_stash_txn t;
    l2_done_t d;
    addr_t x;
    addr_t y;
    int k;
    int txid;
    l2s_begin();
    clear_errors();

    // The port checks see these answers break the L2 rules on purpose
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[1].a_offer_answer);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[2].a_offer_answer);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[3].a_offer_answer);

    for (int sl = 0; sl < P_SLICES; sl++) begin
      l2s_proto_case(2, SRSP_STASH_ACCEPT, home_tag(sl, HOME_SNOOP, 1), $sformatf(
                     "an accept naming no offer of slice %0d", sl));
      l2s_proto_case(3, SRSP_STASH_DECLINE, home_tag(sl, HOME_SNOOP, P_OFFERS - 1), $sformatf(
                     "a decline naming no offer of slice %0d", sl));
    end
    l2s_proto_case(1, 6, home_tag(0, HOME_SNOOP, 0), "SRSP opcode 6");
    l2s_proto_case(2, 7, home_tag(P_SLICES - 1, HOME_GRANT, 2), "SRSP opcode 7");

    $display("[%0d] core 1 answers an offer made to core 0", cycle);
    x = l2s_line(420, 1 % P_SLICES);
    l2s_answer_hold[0] = 1;
    t = l2s_stash(x, 1, 1, 0);
    stash_q.push_back(t);
    wait_stash(t);
    wait_offers(0, 1);
    l2s_proto_case(1, SRSP_STASH_ACCEPT, 16'(l2s_log[0][0].home),
                   "an accept of another core's offer");
    l2s_answer_hold[0] = 0;
    l2s_expect_pull(0, x, t.line_bytes[x], GNT_E, "offer answered after a wrong core's accept");
    check(ref_model.state_of(1, x) == ST_I, "wrong core's accept gave it the line");
    l2s_evict(0, x);
    keeps_working("offer answers not owed");
    $asserton(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[1].a_offer_answer);
    $asserton(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[2].a_offer_answer);
    $asserton(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[3].a_offer_answer);
    tick(2);

    // Core 3 accepts with the ID of its own read that memory holds back. The port checks of
    // core 3 stay off to the end, because their count of open requests stays off by one.
    $display("[%0d] core 3 accepts an offer with the ID of a read it has open", cycle);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[3].a_one_per_line);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[3].a_rdat_room);
    y = l2s_line(430, 0);
    x = l2s_line(431, 1 % P_SLICES);
    mem_hold = 1;
    l2_req(3, REQ_READ_SHARED, y);
    while (l2_open[3] == 0) tick();
    txid = -1;
    for (int i = 0; i < 16; i++)
      if (isl_llc_tb.g_l2[3].u_l2.tx[i].busy && isl_llc_tb.g_l2[3].u_l2.tx[i].line == y) txid = i;
    isl_llc_tb.g_l2[3].u_l2.dup_txid = txid;
    t = l2s_stash(x, 1, 2, 3);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(3, x, t.line_bytes[x], GNT_E, "pull with an ID already open");
    k = l2s_find(3, x);
    check(k >= 0 && l2s_log[3][k].txid == txid, $sformatf(
          "core 3 accepted with ID %0d, not the open ID %0d", k >= 0 ? l2s_log[3][k].txid : -1, txid
          ));
    isl_llc_tb.g_l2[3].u_l2.dup_txid = -1;
    mem_hold = 0;
    l2_wait(3, d);
    expect_rsp(d, RSP_DATA, GNT_E, "read sharing its ID with the pull");
    check(ref_model.state_of(3, x) == ST_E && ref_model.state_of(3, y) == ST_E,
          "core 3 does not hold both lines");
    l2_op(0, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique of the pulled line by core 0");
    check(ref_model.state_of(3, x) == ST_I, "the pulled copy was not snooped away");
    l2s_evict(0, x);
    wait_quiet();
    expect_status(6'h00, "after the accept with an open ID");
    flush_all();
  endtask

`endif

  // A hint naming a core at or above the core count makes no offer
  task automatic test_l2s_hint_cores();
    isl_stash_txn t;
    int seen;
    l2s_begin();
    for (int core = C; core < 8; core++) begin
      $display("[%0d] stash hinted for core %0d of %0d", cycle, core, C);
      t = l2s_stash(l2s_line(440 + core, core % P_SLICES), 1, core, core);
      stash_q.push_back(t);
      wait_stash(t);
      tick(100);
    end
    seen = 0;
    for (int c = 0; c < C; c++) seen += l2s_log[c].size();
    check(C < 8, "every core number names a core at this size");
    check(seen == 0, $sformatf("%0d offers for hints naming no core", seen));
    l2s_expect_counters(0, 0, 0, "after hints naming no core");
    t = l2s_stash(l2s_line(450, 0), 1, 1, C - 1);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(C - 1, t.lines[0], t.line_bytes[t.lines[0]], GNT_E, "hint for the last core");
    wait_quiet();
    l2s_expect_counters(1, 1, 0, "after a hint for the last core");
    flush_all();
  endtask

`ifndef ISL_TB_SELFTEST
  // A pull of a line whose array data has a double-bit error is poisoned on that beat
  task automatic test_l2s_poison();
    isl_stash_txn t;
    data_loc_t loc;
    bit ok;
    addr_t x;
    int word;
    int k;
    l2s_begin();
    clear_errors();
    for (int i = 0; i < 2; i++) begin
      x = l2s_line(460 + i, i % P_SLICES);
      word = 3 + i;
      l2s_answer_hold[2] = 1;
      t = l2s_stash(x, 1, i, 2);
      stash_q.push_back(t);
      wait_stash(t);
      wait_offers(2, i + 1);
      inject_data(x, word, 5, 40, loc, ok);
      if (ok) ref_model.poison_beat(x, word / 4);
      $display("[%0d] double-bit error in word %0d of line %h before its pull", cycle, word, x);
      l2s_answer_hold[2] = 0;
      if (!ok) continue;
      tick(200);
      k = l2s_find(2, x);
      check(k >= 0 && l2s_log[2][k].done != 0 && l2s_log[2][k].rsp == RSP_DATA, "no pull");
      if (k >= 0)
        check(l2s_log[2][k].psn == 2'(1 << (word / 4)), $sformatf(
              "pull poison %b, expected beat %0d", l2s_log[2][k].psn, word / 4));
      l2s_evict(2, x);
      clear_errors();
    end
    flush_all();
  endtask

`endif

  // Reset with offers and pulls outstanding, then a hinted stash in the first cycle after it
  task automatic test_l2s_reset();
    isl_stash_txn t;
    l2_done_t d;
    bit [31:0] id;
    bit err;
    l2s_begin();
    l2s_answer_hold[1] = 1;
    for (int i = 0; i < 8; i++) begin
      t = l2s_stash(l2s_line(480 + i, i % P_SLICES), 1, i, i % 2 ? 1 : 3);
      stash_q.push_back(t);
    end

    // Wait for an offer held by core 1 and a pull of core 3 that has not been served
    begin
      bit pull_open;
      longint unsigned t0;
      t0 = cycle;
      do begin
        tick();
        pull_open = 0;
        for (int k = 0; k < l2s_log[3].size(); k++)
        if (l2s_log[3][k].answered != 0 && l2s_log[3][k].done == 0) pull_open = 1;
      end while (!(pull_open && l2s_log[1].size() != 0) && cycle - t0 < 4000);
      check(pull_open && l2s_log[1].size() != 0, "no pull and held offer at once before reset");
    end
    $display("[%0d] reset with %0d offers held by core 1 and a pull of core 3 open", cycle,
             l2s_log[1].size());

    #3;
    rst_n = 1'b0;
    for (int c = 0; c < C; c++) begin
      l2_cmd_q[c].delete();
      l2_done_q[c].delete();
      l2s_log[c].delete();
      l2s_answer_hold[c] = 0;
    end
    stash_q.delete();
    stash_busy.delete();
    tick(8);
    ref_model.reset_from_memory();

    t = l2s_stash(l2s_line(500, 0), 1, 7, 4);
    stash_q.push_back(t);
    l2_req(0, REQ_READ_SHARED, l2s_line(501, 1 % P_SLICES));
    rst_n = 1'b1;
    $display("[%0d] reset released, hinted stash and a read in the first cycle", cycle);
    apb_read(REG_ID, id, err);
    check(!err && id == TB_ID_VALUE, $sformatf("ID reads %h after reset", id));
    wait_stash(t, 10000);
    l2_wait(0, d);
    expect_rsp(d, RSP_DATA, -1, "first read after reset");
    l2s_expect_pull(4, t.lines[0], t.line_bytes[t.lines[0]], GNT_E, "first stash after reset",
                    10000);
    wait_quiet();
    l2s_expect_counters(1, 1, 0, "after reset and one offer");
    flush_all();
  endtask

  // Counter values, their timing after B, and clear by write
  task automatic test_l2s_counters();
    isl_stash_txn t;
    bit [31:0] v;
    int offers;
    int accepts;
    wait_quiet();
    foreach (l2s_log[c]) l2s_log[c].delete();
    for (int a = REG_L2S_OFFERED; a <= REG_L2S_SKIPPED; a += 4) begin
      l2s_reg_read(12'(a), v);
      check(v == 0, $sformatf("register %h reads %h after reset", a, v));
    end
    l2s_begin();
    offers  = 0;
    accepts = 0;

    $display("[%0d] OFFERED counts by the fourth cycle after B", cycle);
    for (int i = 0; i < 6; i++) begin
      int c;
      c = (i * 5) % C;
      l2s_policy[c] = (i % 3 == 2) ? L2S_DECLINE : L2S_ACCEPT;
      t = l2s_stash(l2s_line(510 + i, i % P_SLICES), 1, i, c);
      stash_q.push_back(t);
      while (!t.done) tick();
      while (cycle < t.t_b + 3) tick();
      l2s_reg_read(REG_L2S_OFFERED, v);
      offers++;
      check(v == 32'(offers), $sformatf("OFFERED %0d four cycles after B, expected %0d", v, offers
            ));
      if (i % 3 != 2) begin
        accepts++;
        l2s_expect_pull(c, t.lines[0], t.line_bytes[t.lines[0]], GNT_E, "counted offer");
      end else begin
        l2s_expect_decline(c, t.lines[0], L2S_WHY_POLICY, "counted decline");
      end
      l2s_reg_read(REG_L2S_ACCEPTED, v);
      check(v == 32'(accepts), $sformatf("ACCEPTED %0d, expected %0d", v, accepts));
      l2s_policy[c] = L2S_ACCEPT;
    end

    $display("[%0d] SKIPPED counts by the fourth cycle after B", cycle);
    l2s_answer_hold[7] = 1;
    for (int i = 0; i < P_OFFERS + 1; i++) begin
      t = l2s_stash(l2s_line(530 + i, 0), 1, i % 16, 7);
      stash_q.push_back(t);
      while (!t.done) tick();
      while (cycle < t.t_b + 3) tick();
    end
    l2s_reg_read(REG_L2S_SKIPPED, v);
    check(v == 1, $sformatf("SKIPPED %0d four cycles after B, expected 1", v));
    l2s_answer_hold[7] = 0;
    wait_quiet();
    offers += P_OFFERS;
    accepts += P_OFFERS;
    l2s_expect_counters(offers, accepts, 1, "before the clears");

    $display("[%0d] a write of any value clears one counter", cycle);
    l2s_reg_write(REG_L2S_ACCEPTED, 32'hDEAD_BEEF);
    l2s_expect_counters(offers, 0, 1, "after clearing ACCEPTED");
    l2s_reg_write(REG_L2S_SKIPPED, 32'h1);
    l2s_expect_counters(offers, 0, 0, "after clearing SKIPPED");
    l2s_reg_write(REG_L2S_OFFERED, 32'hFFFF_FFFF);
    l2s_expect_counters(0, 0, 0, "after clearing OFFERED");
    t = l2s_stash(l2s_line(550, 1 % P_SLICES), 1, 3, 0);
    stash_q.push_back(t);
    wait_stash(t);
    l2s_expect_pull(0, t.lines[0], t.line_bytes[t.lines[0]], GNT_E, "offer after the clears");
    l2s_expect_counters(1, 1, 0, "after one more offer");
    flush_all();
  endtask

  // The block's SNP credits for one core, followed at its port
  localparam int SLOW_CREDIT_GAP = 200;
  localparam int KEPT_CREDIT_B_LIMIT = 100;
  bit credit_watch_on;
  int credit_held;
  int credit_offers;
  int credit_short_offers;
  int credit_min_at_offer;
  addr_t credit_inv_line;
  longint unsigned credit_inv_cycle;
  int credit_at_inv;
  int credit_offers_at_inv;

  task automatic snp_credit_watch(int c);
    credit_held = SNP_CREDITS;
    credit_offers = 0;
    credit_short_offers = 0;
    credit_min_at_offer = SNP_CREDITS;
    credit_inv_cycle = 0;
    while (credit_watch_on) begin
      tick();
      if (isl_llc_tb.snp_valid[c] === 1'b1) begin
        int op;
        addr_t line;
        op   = int'(isl_llc_tb.snp_op[c*SNP_OP_W+:SNP_OP_W]);
        line = addr_t'(isl_llc_tb.snp_addr[c*(P_PA-6)+:(P_PA-6)]);
        if (op == SNP_STASH) begin
          credit_offers++;
          if (credit_held < credit_min_at_offer) credit_min_at_offer = credit_held;
          if (credit_held < 2) begin
            credit_short_offers++;
            fail($sformatf("core %0d: SNP_STASH of line %h sent with %0d SNP credits held", c, line,
                           credit_held));
          end
        end else if (op == SNP_INV && line == credit_inv_line && credit_inv_cycle == 0) begin
          credit_inv_cycle = cycle;
          credit_at_inv = credit_held;
          credit_offers_at_inv = credit_offers;
        end
      end
      credit_held += int'(isl_llc_tb.snp_credit[c] === 1'b1) - int'(isl_llc_tb.snp_valid[c] === 1'b1);
    end
  endtask

  // Offers to a core that returns its SNP credits slowly leave it one credit for a recall
  task automatic test_l2s_snp_credit();
    localparam int SLOW = 2;
    localparam int OTHER = 5;
    localparam int HINTED_HOME = 12;
    localparam int HINTED_AWAY = 2;
    isl_stash_txn hinted[$];
    isl_stash_txn over;
    l2_done_t d;
    bit [31:0] skipped;
    addr_t x;
    int sx;
    int offered;
    longint unsigned t0;
    l2s_begin();
    sx = 1 % P_SLICES;
    x  = l2s_line(600, sx);

    $display("[%0d] cores %0d and %0d hold line %h shared", cycle, OTHER, SLOW, x);
    l2_op(OTHER, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "first read of the line");
    l2_op(SLOW, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_S, "second read of the line");
    wait_quiet();
    tick(20);
    check(isl_llc_tb.g_l2[SLOW].u_l2.credit_q.size() == 0, "core 2 still owes SNP credits");

    // Slow the credits down and queue more offers than they cover
    credit_inv_line = x;
    credit_watch_on = 1;
    fork
      snp_credit_watch(SLOW);
    join_none
    isl_llc_tb.g_l2[SLOW].u_l2.snp_credit_gap = SLOW_CREDIT_GAP;
    $display("[%0d] core %0d returns one SNP credit per %0d cycles; %0d hinted stashes for it",
             cycle, SLOW, SLOW_CREDIT_GAP, HINTED_HOME + HINTED_AWAY);
    for (int i = 0; i < HINTED_HOME + HINTED_AWAY; i++) begin
      isl_stash_txn t;
      t = l2s_stash(l2s_line(610 + i, i < HINTED_HOME ? sx : (sx + 1) % P_SLICES), 1, i, SLOW);
      stash_q.push_back(t);
      hinted.push_back(t);
    end
    foreach (hinted[i]) wait_stash(hinted[i]);
    tick(4);
    l2s_reg_read(REG_L2S_SKIPPED, skipped);

    // Wait until the block is down to its last credit for the core
    t0 = cycle;
    while (credit_held > 1 && cycle - t0 < 2000) tick();
    $display("[%0d] %0d offers sent, the block holds %0d SNP credits for core %0d, %0d skipped",
             cycle, credit_offers, credit_held, SLOW, skipped);

    // Stash a full line over the shared line
    over = full_stash(x, 1, 15, 0);
    stash_q.push_back(over);
    wait_stash(over, 5000);
    $display("[%0d] stash over line %h: SNP_INV to core %0d at %0d with %0d credits held, B %0d cycles after the last W",
             cycle, x, SLOW, credit_inv_cycle, credit_at_inv, over.t_b - over.t_last_w);
    check(over.done && over.t_b - over.t_last_w <= KEPT_CREDIT_B_LIMIT, $sformatf(
          "B of the stash over a held line %0d cycles after its last W beat, limit %0d",
          over.t_b - over.t_last_w, KEPT_CREDIT_B_LIMIT));
    check(credit_inv_cycle != 0, $sformatf("core %0d got no SNP_INV for line %h", SLOW, x));
    check(ref_model.state_of(SLOW, x) == ST_I && ref_model.state_of(OTHER, x) == ST_I,
          "a holder kept the line through the full-line stash");

    // Wait for every hinted line to be offered or skipped
    t0 = cycle;
    while (l2s_log[SLOW].size() + int'(skipped) < hinted.size() && cycle - t0 < 8000) tick();
    offered = l2s_log[SLOW].size();
    $display("[%0d] core %0d saw %0d offers, %0d after the SNP_INV; %0d skipped", cycle, SLOW,
             offered, offered - credit_offers_at_inv, skipped);
    check(offered + int'(skipped) == hinted.size(), $sformatf(
          "%0d offers and %0d skips for %0d hinted lines", offered, skipped, hinted.size()));
    check(credit_offers_at_inv < offered, "no offer was waiting for a credit when the SNP_INV left");
    check(credit_short_offers == 0, $sformatf(
          "%0d offers sent with fewer than two SNP credits held (fewest %0d)",
          credit_short_offers, credit_min_at_offer));
    foreach (hinted[i]) begin
      addr_t y;
      y = hinted[i].lines[0];
      if (l2s_find(SLOW, y) >= 0)
        l2s_expect_pull(SLOW, y, hinted[i].line_bytes[y], GNT_E, "slow-credit offer");
    end
    isl_llc_tb.g_l2[SLOW].u_l2.snp_credit_gap = 0;
    wait_quiet();
    credit_watch_on = 0;
    l2s_expect_counters(offered, offered, int'(skipped), "after the slow credits");

    // Read the lines again
    l2_op(OTHER, REQ_READ_SHARED, x, d);
    check(d.rsp == RSP_DATA && d.data == over.line_bytes[x], $sformatf(
          "read of line %h after the stash without its data", x));
    foreach (hinted[i]) begin
      addr_t y;
      y = hinted[i].lines[0];
      if (l2s_find(SLOW, y) < 0) begin
        l2_op(OTHER, REQ_READ_SHARED, y, d);
        check(d.rsp == RSP_DATA && d.data == hinted[i].line_bytes[y], $sformatf(
              "read of skipped line %h without the stash data", y));
      end
    end
    flush_all();
  endtask

  `ISL_TEST("l2s_accept", test_l2s_accept())
  `ISL_TEST("l2s_decline", test_l2s_decline())
  `ISL_TEST("l2s_table_full", test_l2s_table_full())
  `ISL_TEST("l2s_second_stash", test_l2s_second_stash())
  `ISL_TEST("l2s_other_core", test_l2s_other_core())
  `ISL_TEST("l2s_evicted", test_l2s_evicted())
  `ISL_TEST("l2s_window", test_l2s_window())
  `ISL_TEST("l2s_snp_credits", test_l2s_snp_credits())
  `ISL_TEST("l2s_snp_credit", test_l2s_snp_credit())
  `ISL_TEST("l2s_hint_cores", test_l2s_hint_cores())
`ifndef ISL_TB_SELFTEST
  `ISL_TEST("l2s_proto", test_l2s_proto())
  `ISL_TEST("l2s_poison", test_l2s_poison())
`endif
  `ISL_TEST("l2s_reset", test_l2s_reset())
  `ISL_TEST("l2s_counters", test_l2s_counters())
