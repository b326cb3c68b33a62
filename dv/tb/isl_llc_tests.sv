// Isotherm LLC top-level tests

module isl_llc_tests
  import isl_tb_pkg::*;
#(
    parameter int P_CORES = 8,
    parameter int P_SLICES = 4,
    parameter int P_SETS = 2048,
    parameter int P_WAYS = 16,
    parameter int P_PA = 40,
    parameter int P_OFFERS = 8,
    parameter string TEST = "req_types",
    parameter int CYCLES = 20000
) (
    input  logic        clk,
    output logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr,
    input  logic        irq
);

  `include "isl_regs.vh"

  localparam int C = P_CORES;
  localparam int RING_LAPS = 4;

  string test_name;
  longint unsigned max_cycles;
  int unsigned run_cycles;
  int unsigned seed;
  isl_rng rng;
  bit stash_gen_on;
  bit churn_on;
  addr_t all_lines[$];

  function automatic int unsigned rnd(int unsigned n);
    if (n == 0) return 0;
    return rng.below(n);
  endfunction

  // Wait on falling edges, where the testbench drives
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(int n);
    rst_n = 1'b0;
    tick(n);
    rst_n = 1'b1;
  endtask

  // APB transfers, sampled just before the rising edge
  task automatic apb_access(bit write, bit [11:0] a, bit [31:0] wd, output bit [31:0] rd,
                            output bit err, input bit [3:0] strb = 4'hF);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = a;
    pwdata = wd;
    pstrb = write ? strb : 4'h0;
    pprot = 3'b000;
    tick();
    penable = 1'b1;
    waits   = 0;
    forever begin
      #4;
      if (pready === 1'b1) break;
      waits++;
      if (waits > 1000) begin
        fail($sformatf("APB access to %h never completed", a));
        break;
      end
      tick();
    end
    rd  = prdata;
    err = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(bit [11:0] a, bit [31:0] d, output bit err);
    bit [31:0] unused;
    apb_access(1'b1, a, d, unused, err);
  endtask

  task automatic apb_read(bit [11:0] a, output bit [31:0] d, output bit err);
    apb_access(1'b0, a, 32'h0, d, err);
  endtask

  // Reset value of each offset in the register table, or -1 for no register
  function automatic longint reset_value(bit [11:0] a);
    if (a == REG_ID) return TB_ID_VALUE;
    if (a >= REG_SHADOW_MASK0 && a < REG_SHADOW_MASK0 + 32) return 32'hFFFF;
    if (a >= REG_MASK0 && a < REG_MASK0 + 32) return 32'hFFFF;
    if (a == REG_ERR_ENABLE) return 32'h3F;
    if (a <= REG_WIN_STATE || a == REG_SHADOW_PINNED || a == REG_PINNED) return 0;
    if (a >= REG_SHADOW_WIN0_BASE && a <= REG_SHADOW_WIN_EN) return 0;
    if (a >= REG_WIN0_BASE && a <= REG_WIN_EN) return 0;
    if (a >= REG_MNT_CTRL && a <= REG_MNT_STATUS) return 0;
    if (a == REG_ERR_STATUS || (a >= REG_ERR_CORR_COUNT && a <= REG_ERR_PROTO_INFO)) return 0;
    if (a == REG_ERR_SCRUB_COUNT || a == REG_ERR_SCRUB_ADDR) return 0;
    return -1;
  endfunction

  // Register access rules, reset values and commit
  task automatic test_registers();
    bit [31:0] d;
    bit err;
    bit [31:0] gen;
    $display("[%0d] every offset below the occupancy counters", cycle);
    for (int a = 0; a < 12'h300; a += 4) begin
      longint want;
      want = reset_value(12'(a));
      apb_read(12'(a), d, err);
      if (want < 0) check(err, $sformatf("read of %h, which has no register, not refused", a));
      else
        check(!err && d == 32'(want), $sformatf(
              "register %h reads %h after reset, expected %h", a, d, 32'(want)));
    end
    $display("[%0d] reset values", cycle);
    apb_read(REG_ID, d, err);
    check(!err && d == TB_ID_VALUE, $sformatf("ID reads %h", d));
    for (int p = 0; p < PARTS; p++) begin
      apb_read(REG_SHADOW_MASK0 + 12'(4 * p), d, err);
      check(!err && d == 32'hFFFF, $sformatf("SHADOW_MASK%0d resets to %h", p, d));
      apb_read(REG_MASK0 + 12'(4 * p), d, err);
      check(!err && d == 32'hFFFF, $sformatf("MASK%0d resets to %h", p, d));
    end
    apb_read(REG_PINNED, d, err);
    check(!err && d == 0, $sformatf("PINNED resets to %h", d));
    apb_read(REG_ERR_ENABLE, d, err);
    check(!err && d == 32'h3F, $sformatf("ERR_ENABLE resets to %h", d));
    apb_read(REG_COMMIT, gen, err);
    check(!err && gen[8] == 0, $sformatf("COMMIT reads %h after reset", gen));

    $display("[%0d] byte strobes and refused accesses", cycle);
    apb_write(REG_SHADOW_MASK0 + 12'd12, 32'h00F0, err);
    apb_access(1'b1, REG_SHADOW_MASK0 + 12'd12, 32'h0000_AB00, d, err, 4'b0010);
    apb_read(REG_SHADOW_MASK0 + 12'd12, d, err);
    check(!err && d == 32'hABF0, $sformatf("SHADOW_MASK3 reads %h after a strobed write", d));
    apb_write(REG_SHADOW_MASK0 + 12'd12, 32'hFFFF, err);
    apb_write(REG_MASK0, 32'h1234, err);
    check(err, "write to a read-only register not refused");
    apb_read(REG_MASK0, d, err);
    check(d == 32'hFFFF, "write to a read-only register changed it");

    // Write the dropped-scrub log, which is read-only
    for (int i = 0; i < 2; i++) begin
      bit [11:0] a;
      a = i == 0 ? REG_ERR_SCRUB_COUNT : REG_ERR_SCRUB_ADDR;
      apb_write(a, 32'hFFFF_FFFF, err);
      check(err, $sformatf("write to read-only register %h not refused", a));
      apb_read(a, d, err);
      check(!err && d == 0, $sformatf("register %h reads %h after a refused write", a, d));
    end
    apb_read(12'h3FC, d, err);
    check(err, "read of an unknown offset not refused");
    apb_read(REG_ID + 12'd2, d, err);
    check(err, "misaligned read not refused");

    $display("[%0d] commit refused when a partition has no unpinned way", cycle);
    apb_write(REG_SHADOW_MASK0 + 12'd8, 32'hF000, err);
    apb_write(REG_SHADOW_PINNED, 32'hF000, err);
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, "commit leaving partition 2 without an unpinned way not refused");
    apb_read(REG_COMMIT, d, err);
    check(d[7:0] == gen[7:0], "refused commit changed the generation");
    apb_read(REG_PINNED, d, err);
    check(d == 0, "refused commit changed the pinned ways");

    $display("[%0d] commit and adoption by every slice", cycle);
    apb_write(REG_SHADOW_MASK0 + 12'd8, 32'hFF00, err);
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, "commit refused");
    tick(50);
    apb_read(REG_COMMIT, d, err);
    check(d[7:0] == gen[7:0] + 8'd1 && !d[8], $sformatf("COMMIT reads %h after one commit", d));
    apb_read(REG_SLICE_GEN, d, err);
    for (int sl = 0; sl < P_SLICES; sl++)
      check(d[sl*8+:8] == gen[7:0] + 8'd1, $sformatf("slice %0d uses generation %0d", sl, d[sl*8+:8]
            ));
    apb_read(REG_PINNED, d, err);
    check(d == 32'hF000, $sformatf("committed PINNED reads %h", d));
    apb_read(REG_MASK0 + 12'd8, d, err);
    check(d == 32'hFF00, $sformatf("committed MASK2 reads %h", d));
    configure(16'hFFFF, 16'h0000);
    pf_registers();
  endtask

  // Commit partition masks and pinned ways
  task automatic configure(bit [15:0] mask, bit [15:0] pinned);
    bit err;
    bit [31:0] d;
    for (int p = 0; p < PARTS; p++) begin
      apb_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, mask}, err);
      check(!err, $sformatf("APB write of partition mask %0d refused", p));
    end
    apb_write(REG_SHADOW_PINNED, {16'h0, pinned}, err);
    check(!err, "APB write of the pinned mask refused");
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, "commit refused");
    tick(20);
    apb_read(REG_PINNED, d, err);
    check(!err && d[15:0] == pinned, $sformatf("committed pinned mask reads %h", d));
  endtask

  // Read every bandwidth monitor, BW_BEATS_NONE last
  task automatic bw_monitors_read(output longint unsigned beats[PARTS+1]);
    bit [31:0] v;
    bit err;
    for (int p = 0; p <= PARTS; p++) begin
      apb_read(p < PARTS ? REG_BW_BEATS0 + 12'(4 * p) : REG_BW_BEATS_NONE, v, err);
      check(!err, $sformatf("APB read of bandwidth monitor %0d refused", p));
      beats[p] = v;
    end
  endtask

  // Clear the monitors while no address is handshaken at the memory ports, so that the beats
  // counted at the ports restart with them. A charge reaches the monitors at most three cycles
  // after its handshake.
  task automatic bw_monitors_clear();
    bit err;
    mem_addr_hold = 1;
    tick(5);
    for (int p = 0; p <= PARTS; p++) begin
      apb_write(p < PARTS ? REG_BW_BEATS0 + 12'(4 * p) : REG_BW_BEATS_NONE, 32'h0, err);
      check(!err, $sformatf("APB write clearing bandwidth monitor %0d refused", p));
    end
    mem_port_beats = 0;
    mem_addr_hold  = 0;
  endtask

  // Check that the monitors add up to the beats seen at the memory ports
  task automatic bw_monitors_check(string when);
    longint unsigned beats[PARTS+1];
    longint unsigned sum;
    bit saturated;
    mem_addr_hold = 1;
    tick(5);
    bw_monitors_read(beats);
    sum = 0;
    saturated = 0;
    foreach (beats[p]) begin
      sum += beats[p];
      if (beats[p] == 32'hFFFF_FFFF) saturated = 1;
    end
    $display("[%0d] bandwidth monitors %s: %0d beats, memory ports %0d beats%s", cycle, when, sum,
             mem_port_beats, saturated ? ", a monitor saturated" : "");
    check(saturated || sum == mem_port_beats, $sformatf(
          "bandwidth monitors %s sum to %0d beats, the memory ports took %0d", when, sum,
          mem_port_beats));
    mem_addr_hold = 0;
  endtask

  // Directed L2 requests
  task automatic l2_req(int c, int op, addr_t line, int beat = 0, int part = 0);
    l2_cmd_t x;
    x.op   = op;
    x.line = line;
    x.beat = beat;
    x.part = part;
    l2_cmd_q[c].push_back(x);
  endtask

  task automatic l2_wait(int c, output l2_done_t d, input int limit = 20000);
    longint unsigned t0;
    t0 = cycle;
    while (l2_done_q[c].size() == 0) begin
      if (cycle - t0 > limit) begin
        fail($sformatf("core %0d: directed request timed out", c));
        d = '{default: 0};
        d.rsp = -2;
        return;
      end
      tick();
    end
    d = l2_done_q[c].pop_front();
  endtask

  task automatic l2_op(int c, int op, addr_t line, output l2_done_t d, input int beat = 0,
                       input int part = 0);
    l2_req(c, op, line, beat, part);
    l2_wait(c, d);
  endtask

  function automatic void expect_rsp(l2_done_t d, int rsp, int gnt, string what);
    check(d.rsp == rsp && (gnt < 0 || d.gnt == gnt), $sformatf(
          "%s: response %0d grant %0d, expected %0d grant %0d", what, d.rsp, d.gnt, rsp, gnt));
  endfunction

  // Wait until every model is idle
  task automatic wait_quiet(int limit = 50000);
    longint unsigned t0;
    bit busy;
    t0 = cycle;
    do begin
      tick();
      busy = (stash_q.size() != 0) || (stash_outstanding != 0);
      for (int c = 0; c < C; c++) busy |= (l2_busy[c] != 0) || (l2_cmd_q[c].size() != 0);
      if (cycle - t0 > limit) begin
        fail("traffic did not drain");
        return;
      end
    end while (busy);
  endtask

  // Write back and drop everything the L2s hold
  task automatic flush_all();
    l2_done_t d;
    for (int c = 0; c < C; c++) begin
      l2_rand_on[c] = 0;
      l2_req(c, CMD_FLUSH, 0);
    end
    for (int c = 0; c < C; c++) begin
      l2_wait(c, d, 50000);
      while (d.op != CMD_FLUSH && d.rsp != -2) l2_wait(c, d, 50000);
    end
    wait_quiet();
  endtask

  // Read every line back through the cores and check it
  task automatic read_back(addr_t lines[$]);
    l2_done_t d;
    int n;
    $display("[%0d] reading back %0d lines", cycle, lines.size());
    n = 0;
    foreach (lines[i]) begin
      l2_req(i % C, REQ_READ_SHARED, lines[i], rnd(2));
      l2_req(i % C, REQ_EVICT, lines[i]);
    end
    for (int c = 0; c < C; c++) begin
      while (l2_cmd_q[c].size() != 0 || l2_done_q[c].size() != 0) begin
        if (l2_done_q[c].size() != 0) begin
          d = l2_done_q[c].pop_front();
          n++;
        end else tick();
      end
    end
    wait_quiet();
    while (l2_done_q[0].size() != 0) void'(l2_done_q[0].pop_front());
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
  endtask

  // Print a measurement beside its target
  function automatic void measure(string name, int unsigned value, int unsigned target,
                                  int unsigned samples);
    $display("MEASURE %s: %0d cycles  target <= %0d  (%0d samples)  %s", name, value, target,
             samples, (samples != 0 && value <= target) ? "met" : "MISSED");
    check(samples != 0 && value <= target, $sformatf(
          "%s: %0d against a target of %0d (%0d samples)", name, value, target, samples));
  endfunction

  // Print a target figure for the test runner, which compares it with dv/known_failures.txt.
  // A missed figure is not a failed check, so that listing it excuses nothing else.
  int unsigned figures_missed;

  function automatic void figure(string id, string value, string relation, string target, bit met,
                                 string what);
    $display("FIGURE %s %s %s %s %s  %s", id, value, relation, target, met ? "MET" : "MISSED",
             what);
    if (!met) figures_missed++;
  endfunction

  // Start a stash throughput window at the next W beat
  function automatic void stash_window_start();
    stash_w_beats  = 0;
    stash_w_stalls = 0;
    stash_first_w  = 0;
  endfunction

  // Check that the port took one W beat in every cycle of the window, which spans the first
  // to the last W handshake. A cycle without a beat is either a stall (W valid, not ready) or
  // a gap (no W, because the port held back AW or had 32 transactions open).
  function automatic void measure_stash_rate(string name);
    longint unsigned window;
    longint unsigned gaps;
    window = (stash_first_w == 0) ? 0 : stash_last_w - stash_first_w + 1;
    gaps   = window - stash_w_beats - stash_w_stalls;
    $display(
        "MEASURE %s: %0d beats in %0d cycles (%0d.%0d GB/s), %0d stalled, %0d without W  target one beat per cycle (36.8 GB/s)  %s",
        name, stash_w_beats, window, window ? stash_w_beats * 368 / window / 10 : 0,
        window ? stash_w_beats * 368 / window % 10 : 0, stash_w_stalls, gaps,
        (window != 0 && stash_w_beats == window) ? "met" : "MISSED");
    check(window != 0 && stash_w_beats == window, $sformatf(
          "%s: %0d beats in %0d cycles, below one beat per cycle", name, stash_w_beats, window));
  endfunction

  // Address pools for random traffic
  task automatic make_pools(int core_lines, int crowded_sets);
    addr_t base;
    core_pool.delete();
    ro_pool.delete();
    for (int s = 0; s < crowded_sets; s++)
      for (int n = 0; n < P_WAYS + 4; n++)
        core_pool.push_back(line_in_set(3 + 7 * s, s % P_SLICES, n));
    for (int i = 0; i < core_lines; i++) core_pool.push_back(addr_t'(64'h40000 + i * 5));
    base = addr_t'(64'h80000);
    for (int i = 0; i < 32; i++) ro_pool.push_back(base + i);
    all_lines = core_pool;
    foreach (ro_pool[i]) all_lines.push_back(ro_pool[i]);
  endtask

  // Keep the packet engine busy on the stash lines
  task automatic stash_generator();
    isl_rng srng;
    srng = new(rng_seed(400));
    while (stash_gen_on) begin
      if (stash_q.size() < 4 && stash_outstanding < 24) begin
        int k;
        k = int'(srng.next() % (ro_pool.size() - 1));
        if (!stash_busy.exists(ro_pool[k]) && !stash_busy.exists(ro_pool[k+1])) begin
          isl_stash_txn t;
          t = random_stash(srng, ro_pool[k], 2, 1);
          hint_random(t);
          foreach (t.lines[i]) stash_busy[t.lines[i]] = 1;
          stash_q.push_back(t);
        end
      end
      tick();
    end
  endtask

  // Queue one stash transaction of full lines
  function automatic isl_stash_txn full_stash(addr_t line, int lines, int id, bit pin);
    isl_stash_txn t;
    t = new();
    t.id = id;
    t.addr = line << 6;
    t.len = lines - 1;
    t.size = 6;
    t.burst = AXI_BURST_INCR;
    t.user = {4'b0, 3'b0, pin};
    for (int i = 0; i < lines; i++) begin
      bit [511:0] d;
      for (int w = 0; w < 8; w++) d[w*64+:64] = rng.next();
      t.data.push_back(d);
      t.strb.push_back('1);
    end
    t.exp_resp = AXI_RESP_OKAY;
    t.build();
    foreach (t.lines[i]) stash_busy[t.lines[i]] = 1;
    return t;
  endfunction

  function automatic isl_stash_txn partial_stash(addr_t line, int id);
    isl_stash_txn t;
    bit [511:0] d;
    t = new();
    t.id = id;
    t.addr = line << 6;
    t.len = 0;
    t.size = 6;
    t.burst = AXI_BURST_INCR;
    t.user = 8'h0;
    for (int w = 0; w < 8; w++) d[w*64+:64] = rng.next();
    t.data.push_back(d);
    t.strb.push_back(rng.next() & 64'h0F0F_3300_00FF_0181);
    t.exp_resp = AXI_RESP_OKAY;
    t.build();
    foreach (t.lines[i]) stash_busy[t.lines[i]] = 1;
    return t;
  endfunction

  task automatic wait_stash(isl_stash_txn t, int limit = 20000);
    longint unsigned t0;
    t0 = cycle;
    while (!t.done) begin
      if (cycle - t0 > limit) begin
        fail($sformatf("stash to %h timed out", t.addr));
        return;
      end
      tick();
    end
  endtask

  // Wait for the reset walk by serving one read on every slice
  task automatic warm_up();
    l2_done_t d;
    for (int sl = 0; sl < P_SLICES; sl++) begin
      addr_t x;
      x = line_in_set(P_SETS - 1, sl, 40);
      l2_op(0, REQ_READ_SHARED, x, d);
      l2_op(0, REQ_EVICT, x, d);
    end
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    $display("[%0d] every slice serves requests", cycle);
  endtask

  // Request every type, hit and miss
  task automatic test_req_types();
    l2_done_t d;
    addr_t x;
    addr_t y;
    addr_t z;
    addr_t w;
    w = line_in_set(11, 3 % P_SLICES, 0);
    x = line_in_set(5, 0, 0);
    y = line_in_set(6, 1 % P_SLICES, 0);
    z = line_in_set(9, 2 % P_SLICES, 0);

    $display("[%0d] ReadShared miss and hit", cycle);
    l2_op(0, REQ_READ_SHARED, x, d, 1);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadShared miss, no holder");
    l2_op(1, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared hit, exclusive owner elsewhere");
    check(ref_model.state_of(0, x) == ST_S, "owner not downgraded by SnpShared");

    $display("[%0d] CleanUnique with another holder", cycle);
    l2_op(0, REQ_CLEAN_UNIQUE, x, d);
    expect_rsp(d, RSP_GRANT, GNT_E, "CleanUnique from a present holder");
    check(ref_model.state_of(1, x) == ST_I, "other holder not invalidated");
    l2_op(0, CMD_STORE, x, d);

    $display("[%0d] ReadShared hit on a modified line", cycle);
    l2_op(2, REQ_READ_SHARED, x, d, 1);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared hit, dirty owner");
    l2_op(0, CMD_LOAD, x, d);
    check(d.rsp == 0, "owner lost its copy on SnpShared");

    $display("[%0d] ReadUnique hit", cycle);
    l2_op(3, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique hit with sharers");
    check(ref_model.state_of(0, x) == ST_I && ref_model.state_of(2, x) == ST_I,
          "sharers not invalidated by ReadUnique");
    l2_op(3, CMD_STORE, x, d);

    $display("[%0d] WriteBack from the owner", cycle);
    l2_op(3, REQ_WRITE_BACK, x, d);
    expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack from the exclusive owner");
    tick(20);
    l2_op(4, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadShared after WriteBack");

    $display("[%0d] Evict hit and miss", cycle);
    l2_op(4, REQ_EVICT, x, d);
    expect_rsp(d, RSP_EVICT_ACK, -1, "Evict hit");
    l2_op(5, REQ_EVICT, y, d);
    expect_rsp(d, RSP_EVICT_ACK, -1, "Evict miss");

    $display("[%0d] ReadUnique miss and CleanUnique after losing the copy", cycle);
    l2_op(5, REQ_READ_UNIQUE, y, d, 1);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique miss");
    l2_op(5, CMD_STORE, y, d);
    l2_op(6, REQ_READ_SHARED, y, d);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared hit on a modified line");
    l2_op(7, REQ_READ_SHARED, y, d);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared hit, shared line");
    l2_req(6, REQ_CLEAN_UNIQUE, y);
    l2_req(7, REQ_READ_UNIQUE, y);
    l2_wait(6, d);
    check(d.rsp == RSP_GRANT || d.rsp == RSP_DATA, "CleanUnique racing ReadUnique not answered");
    check(d.gnt == GNT_E, "CleanUnique racing ReadUnique not granted E");
    l2_wait(7, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique racing CleanUnique");

    $display("[%0d] ReadShared meeting a ReadUnique miss", cycle);
    l2_req(3, REQ_READ_UNIQUE, w);
    tick(3);
    l2_req(4, REQ_READ_SHARED, w);
    l2_wait(3, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique miss met by a ReadShared");
    l2_wait(4, d);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared meeting a ReadUnique miss");
    check(ref_model.state_of(3, w) == ST_S, "new owner not snooped by the waiting ReadShared");

    $display("[%0d] WriteBack racing a ReadUnique", cycle);
    l2_op(1, REQ_READ_UNIQUE, z, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique miss");
    l2_op(1, CMD_STORE, z, d);
    l2_req(1, REQ_WRITE_BACK, z);
    l2_req(2, REQ_READ_UNIQUE, z);
    l2_wait(1, d);
    check(d.rsp == RSP_WRITE_GO || d.rsp == RSP_WRITE_STALE, "racing WriteBack not answered");
    l2_wait(2, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique racing a WriteBack");

    flush_all();
    read_back('{x, y, z, w});
  endtask

  // Two cores upgrading one shared line
  task automatic test_two_upgrades();
    l2_done_t d0;
    l2_done_t d1;
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      int a;
      int b;
      x = line_in_set(20 + i, i % P_SLICES, 0);
      a = i % C;
      b = (i + 3) % C;
      $display("[%0d] two CleanUniques on line %h from cores %0d and %0d", cycle, x, a, b);
      l2_op(a, REQ_READ_SHARED, x, d0);
      l2_op(b, REQ_READ_SHARED, x, d1);
      expect_rsp(d1, RSP_DATA, GNT_S, "second reader");
      tick(rnd(3));
      l2_req(a, REQ_CLEAN_UNIQUE, x);
      tick(i % 3);
      l2_req(b, REQ_CLEAN_UNIQUE, x);
      l2_wait(a, d0);
      l2_wait(b, d1);
      check(d0.gnt == GNT_E && d1.gnt == GNT_E, "an upgrade was not granted E");
      check(
          (d0.rsp == RSP_GRANT) != (d1.rsp == RSP_GRANT) || (d0.rsp == RSP_DATA && d1.rsp == RSP_DATA),
          $sformatf("upgrade answers %0d and %0d", d0.rsp, d1.rsp));
      if (d0.done > d1.done) l2_op(a, CMD_STORE, x, d0);
      else l2_op(b, CMD_STORE, x, d1);
    end
    flush_all();
  endtask

  // Stash hitting a line with a core miss pending, both orders
  task automatic test_stash_vs_miss();
    l2_done_t d;
    line_t old;
    isl_stash_txn t;
    mem_lat_min = 60;
    mem_lat_max = 60;
    for (int i = 0; i < 12; i++) begin
      addr_t x;
      int gap;
      x   = addr_t'(64'h90000 + i * 3);
      gap = 2 + 4 * (i % 4);
      old = ref_model.cur(x);
      if (i < 8) begin
        $display("[%0d] core %s miss then %s stash %0d cycles later on line %h", cycle,
                 i % 4 == 2 ? "ReadUnique" : "ReadShared", i % 2 ? "full" : "partial", gap, x);
        l2_req(0, (i % 4 == 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, i % 2);
        tick(gap);
        t = (i % 2) ? full_stash(x, 1, i, 0) : partial_stash(x, i);
        stash_q.push_back(t);
      end else begin
        $display("[%0d] partial stash then core miss %0d cycles later on line %h", cycle, gap, x);
        t = partial_stash(x, i);
        stash_q.push_back(t);
        tick(gap);
        l2_req(0, REQ_READ_SHARED, x, i % 2);
      end
      l2_wait(0, d);
      check(d.rsp == RSP_DATA, "core miss not answered with data");

      // With ten cycles between them the order at the slice is known
      if (gap >= 10) begin
        line_t merged;
        merged = old;
        for (int b = 0; b < 64; b++)
        if (t.line_mask[x][b]) merged[b*8+:8] = t.line_bytes[x][b*8+:8];
        if (i < 8) check(d.data == old, "core miss issued before a stash did not get memory data");
        else
          check(d.data == merged,
                "core miss issued after a partial stash did not get the merged line");
      end
      wait_stash(t);
      tick(5);
      l2_op(0, CMD_LOAD, x, d);
      l2_op(1, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read after the stash");
    end
    flush_all();
    mem_lat_min = 20;
    mem_lat_max = 80;
  endtask

  // Two stash transactions to one line, the second a full line, must take effect in AW order
  task automatic test_stash_same_line();
    l2_done_t d;
    isl_stash_txn first;
    isl_stash_txn second;
    mem_lat_min = 60;
    mem_lat_max = 60;
    for (int i = 0; i < 16; i++) begin
      addr_t x;
      int kind;
      int c;
      x = addr_t'(64'hB0000 + i * 5);
      kind = i % 4;
      c = i % C;

      // Set up the line: absent, clean with no holder, modified in a core, or a core miss open
      case (kind)
        1: begin
          l2_op(c, REQ_READ_SHARED, x, d);
          l2_op(c, REQ_EVICT, x, d);
        end
        2: begin
          l2_op(c, REQ_READ_UNIQUE, x, d);
          l2_op(c, CMD_STORE, x, d);
        end
        3: l2_req(c, REQ_READ_SHARED, x, i % 2);
        default: ;
      endcase
      $display("[%0d] %s stash then full stash on line %h (%s), IDs %0d and %0d", cycle,
               (i / 4) % 2 ? "full" : "partial", x,
               kind == 0 ? "absent" : kind == 1 ? "clean" : kind == 2 ? "modified" : "miss open",
               i % 16, (i % 2) ? (i + 1) % 16 : i % 16);
      first  = ((i / 4) % 2) ? full_stash(x, 1, i % 16, 0) : partial_stash(x, i % 16);
      second = full_stash(x, 1, (i % 2) ? (i + 1) % 16 : i % 16, 0);
      stash_q.push_back(first);
      stash_q.push_back(second);
      if (kind == 3) begin
        l2_wait(c, d);
        expect_rsp(d, RSP_DATA, -1, "core miss open under two stashes");
      end
      wait_stash(first);
      wait_stash(second);
      tick(5);

      // The second transaction's line is what a reader gets
      l2_op((c + 1) % C, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read after two stashes of one line");
      check(d.data == second.line_bytes[x], $sformatf(
            "line %h does not hold the later of two stashes", x));
      l2_op((c + 1) % C, REQ_EVICT, x, d);
      wait_quiet();
    end
    mem_lat_min = 20;
    mem_lat_max = 80;
  endtask

  // SLVERR and DECERR on each beat of a fill
  task automatic test_fill_errors();
    l2_done_t d;
    bit [31:0] st;
    bit err;
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      mem_inj_t inj;
      int crit;
      bit decerr;
      x = addr_t'(64'hA0000 + i * 7);
      crit = i % 2;
      inj.line = x;
      inj.r_beat = (i / 2) % 2;
      decerr = i >= 4;
      inj.resp = decerr ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      $display("[%0d] %s on R beat %0d of a fill of line %h", cycle, decerr ? "DECERR" : "SLVERR",
               inj.r_beat, x);
      mem_inj_q.push_back(inj);
      l2_op(2, REQ_READ_SHARED, x, d, crit);
      if (decerr && inj.r_beat == 0) begin
        expect_rsp(d, RSP_ERROR, GNT_NONE, "DECERR on the first beat");
      end else begin
        expect_rsp(d, RSP_DATA, -1, "error on a fill beat");
        check(d.psn[crit^inj.r_beat] && !d.psn[crit^inj.r_beat^1], $sformatf(
              "poison bits %b after an error on line beat %0d", d.psn, crit ^ inj.r_beat));
        l2_op(2, REQ_EVICT, x, d);
        l2_op(3, REQ_READ_SHARED, x, d, crit ^ 1);
        expect_rsp(d, RSP_DATA, -1, "read of a poisoned line");
        l2_op(3, REQ_EVICT, x, d);
      end
      tick(10);
      check(irq === 1'b1, "no interrupt after a fill error");
      apb_read(REG_ERR_STATUS, st, err);
      check(!err && st[ERR_MEM_READ], $sformatf("error status %h after a fill error", st));
      apb_write(REG_ERR_STATUS, st, err);
    end
    flush_all();
  endtask

  // Critical beats of two slices on R in the same cycle
  task automatic test_crit_collide();
    l2_done_t d;
    lat_crit.delete();
    for (int i = 0; i < 6; i++) begin
      addr_t a;
      addr_t b;
      int ra;
      int rb;
      a = line_in_set(40 + i, 0, 0);
      b = line_in_set(40 + i, 1 % P_SLICES, 0);
      $display("[%0d] collide critical beats of lines %h and %h for core %0d", cycle, a, b, i % C);
      mem_hold = 1;
      mem_lat_min = 1;
      mem_lat_max = 1;
      ra = mem_reads[slice_of(a)];
      rb = mem_reads[slice_of(b)];
      l2_req(i % C, REQ_READ_SHARED, a, 0);
      l2_req(i % C, REQ_READ_SHARED, b, 1);
      fork
        begin
          int n;
          n = 0;
          while ((mem_reads[slice_of(
              a
          )] == ra || mem_reads[slice_of(
              b
          )] == rb) && n < 5000) begin
            tick();
            n++;
          end
        end
      join
      tick(3);
      mem_hold = 0;
      l2_wait(i % C, d);
      l2_wait(i % C, d);
    end
    mem_lat_min = 20;
    mem_lat_max = 80;
    measure("critical beat after R, two slices colliding", maximum(lat_crit), 3, lat_crit.size());
    flush_all();
  endtask

  // Back-invalidation racing the owner's WriteBack
  task automatic test_bi_race();
    l2_done_t d;
    int stale;
    stale = 0;
    for (int i = 0; i < 6; i++) begin
      addr_t v;
      v = line_in_set(60 + i, i % P_SLICES, 0);
      $display("[%0d] fill the set of line %h while its owner writes it back", cycle, v);
      l2_op(0, REQ_READ_UNIQUE, v, d);
      l2_op(0, CMD_STORE, v, d);
      for (int n = 1; n <= P_WAYS + 2; n++) begin
        l2_req(1 + n % (C - 1), REQ_READ_SHARED, line_in_set(60 + i, i % P_SLICES, n));
        l2_req(1 + n % (C - 1), REQ_EVICT, line_in_set(60 + i, i % P_SLICES, n));
        if (n == 4 + 2 * i) l2_req(0, REQ_WRITE_BACK, v);
      end
      l2_wait(0, d);
      if (d.rsp == RSP_WRITE_STALE) stale++;
      check(d.rsp == RSP_WRITE_GO || d.rsp == RSP_WRITE_STALE,
            "WriteBack in the race not answered");
      wait_quiet();
      for (int c = 0; c < C; c++) l2_done_q[c].delete();
      l2_op(5, REQ_READ_SHARED, v, d);
      expect_rsp(d, RSP_DATA, -1, "read after the race");
      l2_op(5, REQ_EVICT, v, d);
    end
    $display("[%0d] %0d of 6 WriteBacks were answered WriteStale", cycle, stale);
    flush_all();
  endtask

  // Commit new masks and pinned ways every so often
  task automatic commit_churn();
    bit err;
    int unsigned commits;
    commits = 0;
    while (stash_gen_on) begin
      bit [15:0] pinned;
      bit [31:0] limits [8];
      limit_churn_wait(1500 + rnd(1000));
      if (!stash_gen_on) break;
      if (pf_churn && rnd(8) == 0) pf_random_refusal();
      pinned = 16'(rng.next()) & 16'hF000;
      for (int p = 0; p < PARTS; p++) begin
        bit [15:0] mask;
        mask = 16'(rng.next());
        if ((mask & ~pinned) == 0) mask = mask | 16'h0001;
        apb_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, mask}, err);
      end
      apb_write(REG_SHADOW_PINNED, {16'h0, pinned}, err);
      if (limit_churn_active()) limit_random_shadow(limits);
      if (pf_churn) pf_random_shadow();
      apb_write(REG_COMMIT, 32'h1, err);
      check(!err, "commit under traffic refused");
      if (limit_churn_active() && !err) limit_random_accepted(limits);
      commits++;
      if (pf_churn) pf_try_settle();
    end
    $display("[%0d] %0d commits under traffic", cycle, commits);
  endtask

  // Random mixed traffic
  task automatic run_random(int unsigned cycles);
    longint unsigned t0;
    stash_gen_on = 1;
    fork
      stash_generator();
    join_none
    if (churn_on) begin
      fork
        commit_churn();
      join_none
    end
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    t0 = cycle;
    while (cycle - t0 < cycles) begin
      tick(1000);
      $display("[%0d] random traffic: %0d requests done, %0d stashes done, %0d checks passed",
               cycle, l2_completed, stash_done_count, pass_count);
    end
    stash_gen_on = 0;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    tick(2);
    wait_quiet();
  endtask

  task automatic test_random();
    make_pools(64, 4);
    mem_ready_pct   = 70;
    stash_ready_pct = 80;
    stash_w_gap_pct = 20;
    stash_w_early   = 1;
    l2_wdat_delay   = 12;
    l2_credit_delay = 20;
    churn_on        = 1;
    hint_start(25);
    pf_traffic_start(2, 25, '{32'h1000, 32'h1001, 32'h2000});

    // Limits change with the masks from a quarter of the run, and are all disabled 3,000
    // cycles before the drain
    limit_churn_start(run_cycles / 4, run_cycles - 3000);
    run_random(run_cycles);
    churn_on = 0;
    pf_traffic_stop("random traffic");
    limit_churn_report("random traffic");
    hint_check("random traffic");
    flush_all();
    read_back(all_lines);
    final_memory_check();
  endtask

  // Random traffic, then recall and clean all of memory and compare it with the reference
  task automatic test_final_clean();
    make_pools(64, 4);
    run_random(run_cycles);
    final_memory_check();
  endtask

  // Few lines, many cores, slow memory and heavy backpressure
  task automatic test_random_hot();
    make_pools(12, 1);
    l2_rate = 60;
    l2_req_gap = 0;
    l2_cap = 8;
    mem_ready_pct = 30;
    mem_lat_min = 5;
    mem_lat_max = 200;
    stash_ready_pct = 40;
    stash_w_gap_pct = 50;
    stash_w_early = 1;
    churn_on = 1;
    l2_srsp_delay = 10;
    l2_wdat_delay = 30;
    l2_credit_delay = 40;
    hint_start(25);
    pf_traffic_start(1, 15, '{32'h1000, 32'h2000});
    limit_churn_start(run_cycles / 4, run_cycles - 3000);
    run_random(run_cycles);
    pf_traffic_stop("hot random traffic");
    limit_churn_report("hot random traffic");
    hint_check("hot random traffic");
    flush_all();
    read_back(all_lines);
    final_memory_check();
  endtask

  // Reset in mid-traffic and access in the first cycle after it
  // Find the first edge after the release of rst_n that leaves each ready or credit high. The
  // internal reset ends at the second edge, and the ports must open one cycle after it.
  task automatic release_watch();
    bit [4:0] seen;
    int first[5];
    string names[5] = '{"req_credit", "s_awready", "m_rready", "m_bready", "pready"};
    first = '{default: 0};
    for (int edge_count = 1; edge_count <= 8; edge_count++) begin
      @(posedge clk);
      #1;
      seen = {
        pready,
        isl_llc_tb.m_bready[0],
        isl_llc_tb.m_rready[0],
        isl_llc_tb.s_awready,
        isl_llc_tb.req_credit[0]
      };
      for (int k = 0; k < 5; k++) if (seen[k] && first[k] == 0) first[k] = edge_count;
    end
    foreach (first[k])
      $display("[%0d] %s first high after release edge %0d", cycle, names[k], first[k]);
    for (int k = 0; k < 5; k++)
      check(first[k] == 3, $sformatf(
            "%s first high after edge %0d of the release, expected edge 3", names[k], first[k]));
  endtask

  task automatic test_reset();
    bit [31:0] id;
    bit err;
    isl_stash_txn t;
    l2_done_t d;
    make_pools(32, 2);
    run_random(run_cycles / 2);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    stash_gen_on = 1;
    fork
      stash_generator();
    join_none
    tick(500);

    $display("[%0d] reset asserted in mid-traffic", cycle);
    #3;
    rst_n = 1'b0;
    stash_gen_on = 0;
    for (int c = 0; c < C; c++) begin
      l2_rand_on[c] = 0;
      l2_cmd_q[c].delete();
      l2_done_q[c].delete();
    end
    stash_q.delete();
    stash_busy.delete();
    mem_inj_q.delete();
    tick(8);
    ref_model.reset_from_memory();

    // Release reset and access every port at once
    t = full_stash(ro_pool[3], 1, 5, 0);
    stash_q.push_back(t);
    l2_req(0, REQ_READ_SHARED, ro_pool[3]);
    rst_n = 1'b1;
    $display("[%0d] reset released, first-cycle accesses", cycle);
`ifndef ISL_TB_SELFTEST
    fork
      release_watch();
    join_none
`endif
    apb_read(REG_ID, id, err);
    check(!err && id == TB_ID_VALUE, $sformatf("ID register reads %h after reset", id));
    wait_stash(t);
    l2_wait(0, d);
    expect_rsp(d, RSP_DATA, -1, "first request after reset");
    l2_op(0, REQ_EVICT, ro_pool[3], d);
    tick(50);
    for (int c = 0; c < C; c++)
      check(l2_credits[c] == REQ_CREDITS, $sformatf(
            "core %0d holds %0d request credits after reset", c, l2_credits[c]));
    run_random(run_cycles / 2);
    flush_all();
    read_back(all_lines);
    final_memory_check();
  endtask

  // Unloaded read hit latency
  task automatic test_perf_hit();
    l2_done_t d;
    mem_lat_min = 60;
    mem_lat_max = 60;
    lat_read.delete();
    lat_crit.delete();
    for (int i = 0; i < 16; i++) begin
      addr_t x;
      x = line_in_set(100 + i, i % P_SLICES, 0);
      l2_op(i % C, REQ_READ_SHARED, x, d, i % 2);
      l2_op(i % C, REQ_EVICT, x, d);
    end
    tick(50);
    measure("critical beat after R, one miss at a time", maximum(lat_crit), 3, lat_crit.size());
    lat_read.delete();
    for (int i = 0; i < 16; i++) begin
      addr_t x;
      x = line_in_set(100 + i, i % P_SLICES, 0);
      l2_op((i + 1) % C, REQ_READ_SHARED, x, d, i % 2);
      tick(20);
      l2_op((i + 1) % C, REQ_EVICT, x, d);
      tick(20);
    end
    measure("read hit first beat, unloaded", maximum(lat_read), 14, lat_read.size());
  endtask

  // Run every core's random traffic after a warm-up and sample the reads of one window, counting
  // the memory reads of that window as misses
  task automatic run_hit_load(int unsigned warm, int unsigned cycles, output int unsigned reads,
                              output int unsigned misses, output longint unsigned t0);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(warm);
    lat_read.delete();
    misses = 0;
    for (int sl = 0; sl < P_SLICES; sl++) misses -= mem_reads[sl];
    t0 = cycle;
    sample_cores(cycles);
    reads = lat_read.size();
    for (int sl = 0; sl < P_SLICES; sl++) misses += mem_reads[sl];
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    wait_quiet();
    $display("[%0d] read hit latency p50 %0d, p90 %0d, p99 %0d, max %0d", cycle, percentile(
             lat_read, 50), percentile(lat_read, 90), percentile(lat_read, 99), maximum(lat_read));
  endtask

  // Read hit latency with eight cores at 60% of slice bandwidth
  task automatic test_perf_load();
    longint unsigned t0;
    int unsigned reads;
    int unsigned lines;
    int unsigned misses;

    // Place enough lines for every read to be a first touch, by stash so that no memory read is needed
    lines = (run_cycles + 1000) * 3 / 20 * C;
    lines = (lines + 15) / 16 * 16;
    core_pool.delete();
    ro_pool.delete();
    for (int unsigned i = 0; i < lines; i++) ro_pool.push_back(addr_t'(64'h1000000 + i));
    $display("[%0d] placing %0d lines by stash", cycle, lines);
    for (int unsigned i = 0; i < lines / 16; i++)
      stash_q.push_back(full_stash(ro_pool[i*16], 16, i % 16, 0));
    wait_quiet(400000);
    stash_busy.delete();

    // Aim a little above 0.15 reads per core per cycle, 60% of one beat per cycle on every
    // slice, because a core that has all its transactions open skips its turn
    l2_ro_pct = 100;
    l2_read_evict = 1;
    l2_no_evict = 1;
    l2_private = 1;
    l2_req_gap = 0;
    l2_cap = 1 << 20;
    l2_rate = 20;
    run_hit_load(500, run_cycles, reads, misses, t0);
    $display("[%0d] offered %0d reads in %0d cycles, %0d per slice per 100 cycles, %0d missed",
             cycle, reads, cycle - t0, reads * 100 / (P_SLICES * (cycle - t0)), misses);

    // Check that the hits returned at least 0.6 data beats per cycle per slice on average
    check(2 * reads * 10 >= 6 * P_SLICES * run_cycles, $sformatf(
          "load of %0d reads in %0d cycles is below 0.6 beats per cycle per slice", reads,
          run_cycles));
    measure("read hit first beat p99, eight cores at 60%", percentile(lat_read, 99), 32, reads);
    l2_read_evict = 0;
    l2_no_evict = 0;
    l2_private = 0;
    l2_rate = 20;
    l2_ro_pct = 20;
    l2_req_gap = 2;
    l2_cap = 48;
  endtask

  // Read hit latency at 60% of slice bandwidth from L2s of a fixed size, each dropping one
  // copy with Evict for every line it reads
  localparam int unsigned EVICT_LOAD_LINES = 2400;
  localparam int unsigned EVICT_LOAD_WARM = 1000;
  localparam int unsigned EVICT_LOAD_RUN = 11000;

  task automatic test_perf_load_evict();
    longint unsigned t0;
    int unsigned reads;
    int unsigned misses;
    int unsigned p99;
    bit load_met;

    // Give core c the lines 0x2000000 + c * 0x10000 + i, kept in ro_pool by core in turn
    core_pool.delete();
    ro_pool.delete();
    for (int unsigned i = 0; i < EVICT_LOAD_LINES; i++)
      for (int c = 0; c < MAX_CORES; c++) ro_pool.push_back(addr_t'(64'h2000000 + c * 64'h10000 + i));

    // Place every table line by unhinted full-line stash
    $display("[%0d] placing %0d lines by stash", cycle, EVICT_LOAD_LINES * C);
    for (int c = 0; c < C; c++)
      for (int unsigned i = 0; i < EVICT_LOAD_LINES / 16; i++)
        stash_q.push_back(full_stash(addr_t'(64'h2000000 + c * 64'h10000 + i * 16), 16, i % 16, 0));
    wait_quiet(800000);
    stash_busy.delete();

    // Run the cores as L2s of 64 copies with prompt snoop answers and CompAcks
    l2_cap = 64;
    l2_evict_over = 1;
    l2_rate_milli = 185;
    l2_req_gap = 0;
    l2_srsp_delay = 2;
    run_hit_load(EVICT_LOAD_WARM, EVICT_LOAD_RUN, reads, misses, t0);
    p99 = percentile(lat_read, 99);
    $display("[%0d] %0d reads in %0d cycles, %0d beats per slice per 1,000 cycles, %0d missed",
             cycle, reads, EVICT_LOAD_RUN, 2 * reads * 1000 / (P_SLICES * EVICT_LOAD_RUN), misses);

    // Check the load and that every read hit, then report the figure against its target
    load_met = 2 * reads * 10 >= 6 * P_SLICES * EVICT_LOAD_RUN;
    check(load_met, $sformatf("load of %0d reads in %0d cycles is below 0.6 beats per cycle per slice",
                              reads, EVICT_LOAD_RUN));
    check(misses == 0, $sformatf("%0d reads of placed lines went to memory", misses));
    check(reads != 0, "no read completed");
    figure("hit_p99_with_evicts", $sformatf("%0d", p99), "<=", "32", p99 <= 32,
           "read hit first beat p99, eight cores at 60% with an Evict per read");
    l2_evict_over = 0;
    l2_rate_milli = 0;
    l2_req_gap = 2;
    l2_srsp_delay = 4;
    l2_cap = 48;
  endtask

  // Stash B latency, hit after B, and stash throughput
  task automatic test_perf_stash();
    l2_done_t d;
    int unsigned reads;
    isl_stash_txn t;
    lat_stash_b.delete();
    lat_read.delete();
    for (int i = 0; i < 16; i++) begin
      addr_t x;
      x = addr_t'(64'hD0000 + i * 64);
      t = full_stash(x, 1, i, 1);
      stash_q.push_back(t);
      wait_stash(t);
      reads = mem_reads[slice_of(x)];
      l2_op(i % C, REQ_READ_SHARED, x, d);
      check(mem_reads[slice_of(x)] == reads, $sformatf("read after stash B of line %h missed", x));
      l2_op(i % C, REQ_EVICT, x, d);
      tick(30);
    end
    measure("full-line stash, last W to B", maximum(lat_stash_b), 20, lat_stash_b.size());
    measure("read issued after stash B (hit)", maximum(lat_read), 14, lat_read.size());

    $display("[%0d] stash stream of 16-line bursts", cycle);
    stash_window_start();
    for (int i = 0; i < 32; i++)
      stash_q.push_back(full_stash(addr_t'(64'hE0000 + i * 16), 16, i % 16, 1));
    wait_quiet();
    measure_stash_rate("stash throughput");
  endtask

  // Snoop data that arrives long after the acknowledgment
  task automatic test_snoop_data_late();
    l2_done_t d;
    l2_srsp_delay = 0;
    l2_wdat_delay = 60;
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      int a;
      int b;
      x = line_in_set(80 + i, i % P_SLICES, 0);
      a = i % C;
      b = (i + 1) % C;
      $display("[%0d] late snoop data on line %h from core %0d to core %0d", cycle, x, a, b);
      l2_op(a, REQ_READ_UNIQUE, x, d);
      l2_op(a, CMD_STORE, x, d);
      l2_op(b, (i % 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read of a line whose owner answers late");
      if (i % 2 == 0) begin
        l2_op(a, CMD_LOAD, x, d);
        check(d.rsp == 0, "owner lost its copy on SnpShared");
      end
      l2_op((i + 2) % C, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "second reader after late snoop data");
    end
    l2_srsp_delay = 4;
    l2_wdat_delay = 4;
    flush_all();
  endtask

  // Stash over lines that cores hold modified
  task automatic test_stash_recall();
    l2_done_t d;
    isl_stash_txn t;
    for (int i = 0; i < 12; i++) begin
      addr_t x;
      int c;
      int unsigned reads;
      x = addr_t'(64'hB0000 + i * 9);
      c = i % C;
      $display("[%0d] %s stash over line %h held modified by core %0d%s", cycle,
               i % 2 ? "full" : "partial", x, c, i % 3 == 2 ? ", racing its WriteBack" : "");
      l2_op(c, REQ_READ_UNIQUE, x, d);
      l2_op(c, CMD_STORE, x, d);
      t = (i % 2) ? full_stash(x, 1, i % 16, 0) : partial_stash(x, i % 16);
      stash_q.push_back(t);
      if (i % 3 == 2) begin
        tick(i % 4);
        l2_op(c, REQ_WRITE_BACK, x, d);
        check(d.rsp == RSP_WRITE_GO || d.rsp == RSP_WRITE_STALE, "WriteBack racing a stash");
      end
      wait_stash(t);
      stash_busy.delete(x);
      check(ref_model.state_of(c, x) == ST_I, $sformatf("core %0d kept line %h after a stash", c, x
            ));
      reads = mem_reads[slice_of(x)];
      l2_op((c + 1) % C, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read after the stash");
      check(mem_reads[slice_of(x)] == reads, $sformatf("read after the stash of line %h missed", x
            ));
      l2_op((c + 1) % C, REQ_EVICT, x, d);
    end
    flush_all();
  endtask

  // Snoop answer of the recall holder (core 0), as its L2 model logged it
  typedef struct {
    int snoops;
    int op;
    int answer;
    longint seen;
    longint answered;
    longint data_done;
  } holder_answer_t;

  function automatic holder_answer_t holder_answer(addr_t x);
    holder_answer_t a;
    a = '{default: 0};
    a.snoops = isl_llc_tb.g_l2[0].u_l2.snoop_log.size();
    if (a.snoops != 0) begin
      check(isl_llc_tb.g_l2[0].u_l2.snoop_log[0].line == x, $sformatf(
            "core 0 snooped for line %h, expected %h", isl_llc_tb.g_l2[0].u_l2.snoop_log[0].line, x
            ));
      a.op = isl_llc_tb.g_l2[0].u_l2.snoop_log[0].op;
      a.answer = isl_llc_tb.g_l2[0].u_l2.snoop_log[0].answer;
      a.seen = isl_llc_tb.g_l2[0].u_l2.snoop_log[0].seen;
      a.answered = isl_llc_tb.g_l2[0].u_l2.snoop_log[0].answered;
      a.data_done = isl_llc_tb.g_l2[0].u_l2.snoop_log[0].data_done;
    end
    return a;
  endfunction

  // Check one SNP_INV of the recall and a B that follows its answer and data
  function automatic void check_recall(addr_t x, holder_answer_t a, int answer, isl_stash_txn t,
                                       string what);
    $display("[%0d] %s: SNP_INV at cycle %0d, answer %0d at %0d, data at %0d, B at %0d", cycle,
             what, a.seen, a.answer, a.answered, a.data_done, t.t_b);
    check(a.snoops == 1 && a.op == SNP_INV, $sformatf(
          "%s: core 0 got %0d snoops of line %h, first op %0d, expected one SNP_INV",
          what,
          a.snoops,
          x,
          a.op
          ));
    check(a.answer == answer, $sformatf(
          "%s: core 0 answered %0d, expected %0d", what, a.answer, answer));
    check(a.answered != 0 && t.t_b > a.answered, $sformatf(
          "%s: B at cycle %0d, core 0 answered at cycle %0d", what, t.t_b, a.answered));
    if (answer == SRSP_ACK_DATA)
      check(a.data_done != 0 && t.t_b > a.data_done, $sformatf(
            "%s: B at cycle %0d, last snoop data beat at cycle %0d", what, t.t_b, a.data_done));
    check(ref_model.state_of(0, x) == ST_I, $sformatf("%s: core 0 kept line %h after B", what, x));
  endfunction

  // Make core 0 the only holder of a line, in E or M
  task automatic hold_line(addr_t x, bit modified);
    l2_done_t d;
    l2_op(0, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique of the holder");
    if (modified) begin
      l2_op(0, CMD_STORE, x, d);
      check(d.rsp == 0, "store of the holder refused");
    end
    wait_quiet();
    isl_llc_tb.g_l2[0].u_l2.snoop_log.delete();
  endtask

  // Read a stashed line after its B, expecting a hit granted E with the given data
  task automatic read_stashed(int c, addr_t x, line_t want, string what);
    l2_done_t d;
    int unsigned reads;
    reads = mem_reads[slice_of(x)];
    l2_op(c, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, what);
    check(d.data == want, $sformatf(
          "%s: core %0d read line %h without the expected data", what, c, x));
    check(mem_reads[slice_of(x)] == reads, $sformatf("%s: line %h missed", what, x));
    l2_op(c, REQ_EVICT, x, d);
    wait_quiet();
  endtask

  // One line write with a fixed byte mask
  function automatic isl_stash_txn masked_stash(addr_t line, int id, bit [63:0] mask);
    isl_stash_txn t;
    bit [511:0] d;
    t = new();
    t.id = id;
    t.addr = line << 6;
    t.len = 0;
    t.size = 6;
    t.burst = AXI_BURST_INCR;
    t.user = 8'h0;
    for (int w = 0; w < 8; w++) d[w*64+:64] = rng.next();
    t.data.push_back(d);
    t.strb.push_back(mask);
    t.exp_resp = AXI_RESP_OKAY;
    t.build();
    return t;
  endfunction

  // Wait until core 0 has taken a line snoop
  task automatic wait_holder_snoop(int limit = 2000);
    longint unsigned t0;
    t0 = cycle;
    while (isl_llc_tb.g_l2[0].u_l2.snoop_log.size() == 0) begin
      if (cycle - t0 > limit) begin
        fail("core 0 got no snoop");
        return;
      end
      tick();
    end
  endtask

  // Full-line stash over an E line whose holder answers late: B waits for the answer
  task automatic test_recall_late_answer();
    int hold[4] = '{20, 20, 40, 3};
    l2_srsp_delay = 0;
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      isl_stash_txn t;
      holder_answer_t a;
      x = addr_t'(64'hC1000 + i);
      $display("[%0d] full stash over line %h held E by core 0, answer %0d cycles late", cycle, x,
               hold[i]);
      hold_line(x, 0);
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = hold[i];
      t = full_stash(x, 1, i, 0);
      stash_q.push_back(t);
      wait_stash(t);
      wait_quiet();
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = 0;
      a = holder_answer(x);
      check(a.answered >= a.seen + hold[i], "snoop hold of core 0 not applied");
      check_recall(x, a, SRSP_ACK, t, "late answer");
      read_stashed(0, x, t.line_bytes[x], "holder's read after B");
    end
    l2_srsp_delay = 4;
    flush_all();
  endtask

  // Partial stash of bytes 32 to 63 over a line core 0 has written in bytes 0 to 31
  task automatic test_recall_partial_dirty();
    int hold[4] = '{0, 4, 12, 24};
    l2_srsp_delay = 0;
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      isl_stash_txn t;
      holder_answer_t a;
      line_t original;
      line_t mine;
      line_t want;
      x = addr_t'(64'hC2000 + i);
      $display("[%0d] partial stash over line %h modified by core 0, answer %0d cycles late",
               cycle, x, hold[i]);
      original = ref_model.cur(x);
      isl_llc_tb.g_l2[0].u_l2.store_first = 0;
      isl_llc_tb.g_l2[0].u_l2.store_bytes = 32;
      hold_line(x, 1);
      isl_llc_tb.g_l2[0].u_l2.store_first = -1;
      mine = isl_llc_tb.g_l2[0].u_l2.cp[x];
      check(mine[255:0] != original[255:0] && mine[511:256] == original[511:256],
            "store of bytes 0 to 31 not made");
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = hold[i];
      t = masked_stash(x, i, 64'hFFFF_FFFF_0000_0000);
      stash_q.push_back(t);
      wait_stash(t);
      wait_quiet();
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = 0;
      a = holder_answer(x);
      check_recall(x, a, SRSP_ACK_DATA, t, "partial stash over M");
      want = {t.line_bytes[x][511:256], mine[255:0]};
      read_stashed(1, x, want, "read after the partial stash");
    end
    l2_srsp_delay = 4;
    flush_all();
  endtask

  // Full-line stash over an E line, then core 1's read of it a few cycles after core 0 took
  // the SNP_INV. Sweep the read's offset and the answer delay so that the direct release
  // meets the read in the pipeline, or parked when asked.
  task automatic recall_with_read(bit parked);
    int answers[$];
    int offsets[$];
    int n;
    l2_srsp_delay = 0;
    if (parked) begin
      answers = '{16, 20, 24};
      offsets = '{2, 4, 6};
    end else begin
      answers = '{0, 1, 2, 3, 4, 5, 6, 7, 8};
      offsets = '{0, 1, 2};
    end
    n = 0;
    foreach (answers[i])
      foreach (offsets[k]) begin
        addr_t x;
        isl_stash_txn t;
        holder_answer_t a;
        l2_done_t d;
        x = addr_t'((parked ? 64'hC4000 : 64'hC3000) + n);
        $display(
            "[%0d] full stash over line %h, core 1 reads %0d cycles after the SNP_INV, core 0 answers after %0d",
            cycle, x, offsets[k], answers[i]);
        hold_line(x, 0);
        isl_llc_tb.g_l2[0].u_l2.snoop_hold = answers[i];
        t = full_stash(x, 1, n % 16, 0);
        stash_q.push_back(t);
        wait_holder_snoop();
        tick(offsets[k]);
        l2_req(1, REQ_READ_SHARED, x, n % 2);
        wait_stash(t);
        l2_wait(1, d);
        wait_quiet();
        isl_llc_tb.g_l2[0].u_l2.snoop_hold = 0;
        a = holder_answer(x);
        check_recall(x, a, SRSP_ACK, t, parked ? "parked read" : "read in flight");
        $display("[%0d] core 1's read issued at cycle %0d, granted at %0d", cycle, d.issued,
                 d.first);
        expect_rsp(d, RSP_DATA, GNT_E, "core 1's read behind the recall");
        check(d.data == t.line_bytes[x], $sformatf(
              "core 1's read of line %h behind the recall lacks the stash data", x));
        check(
            d.first > a.answered, $sformatf(
            "core 1 granted at cycle %0d, before core 0 answered at cycle %0d", d.first, a.answered
            ));
        if (parked)
          check(d.issued + 4 < a.answered, $sformatf(
                "core 1's read issued at cycle %0d was not parked behind the answer at cycle %0d",
                d.issued,
                a.answered
                ));
        l2_op(1, REQ_EVICT, x, d);
        wait_quiet();
        n++;
      end
    l2_srsp_delay = 4;
    flush_all();
  endtask

  task automatic test_recall_release_flight();
    recall_with_read(0);
  endtask

  task automatic test_recall_release_parked();
    recall_with_read(1);
  endtask

  // Full-line stash over an M line whose owner sends WriteBack before the SNP_INV reaches it
  task automatic test_recall_writeback();
    int crossed;
    bit snooped_first;
    crossed = 0;
    snooped_first = 0;
    for (int off = 0; off < 12 && !snooped_first; off++) begin
      addr_t x;
      isl_stash_txn t;
      holder_answer_t a;
      l2_done_t d;
      int unsigned writes;
      int stored;
      line_t dropped;
      bit sent;
      x = addr_t'(64'hC5000 + off);
      $display("[%0d] full stash over line %h modified by core 0, WriteBack %0d cycles after AW",
               cycle, x, off);
      hold_line(x, 1);
      dropped = isl_llc_tb.g_l2[0].u_l2.cp[x];
      writes = mem_line_writes.exists(x) ? mem_line_writes[x] : 0;
      t = full_stash(x, 1, off % 16, 0);
      stash_q.push_back(t);
      while (t.t_aw == 0) tick();
      tick(off);

      // Send the WriteBack only while core 0 still holds the line
      sent = isl_llc_tb.g_l2[0].u_l2.snoop_log.size() == 0;
      if (sent) l2_req(0, REQ_WRITE_BACK, x);
      wait_stash(t);
      if (sent) l2_wait(0, d);
      wait_quiet();
      a = holder_answer(x);
      if (!sent || (a.snoops != 0 && a.seen <= d.issued)) begin
        $display("[%0d] SNP_INV reached core 0 before its WriteBack, sweep ends", cycle);
        snooped_first = 1;
      end else if (a.snoops != 0) begin
        crossed++;
        check_recall(x, a, SRSP_ACK_DATA, t, "WriteBack crossing the recall");
        expect_rsp(d, RSP_WRITE_STALE, -1, "WriteBack crossing the recall");
        check(d.done > a.answered && d.done > a.data_done, $sformatf(
              "WriteBack answered at cycle %0d while the recall was open (answer %0d, data %0d)",
              d.done,
              a.answered,
              a.data_done
              ));
        check(dropped != t.line_bytes[x], "core 0's data equals the stash data");
        stored = (mem_line_writes.exists(x) ? mem_line_writes[x] : 0) - writes;
        check(stored == 0 || (stored == 1 && ref_model.from_memory(x) == t.line_bytes[x]),
              $sformatf("line %h written to memory %0d times during the recall", x, stored));
        check(ref_model.from_memory(x) != dropped, $sformatf(
              "core 0's dropped data of line %h reached memory", x));
      end else begin
        $display("[%0d] WriteBack served ahead of the stash, no recall", cycle);
        expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack ahead of the stash");
      end
      read_stashed(1, x, t.line_bytes[x], "read after the stash");
    end
    $display("[%0d] %0d WriteBacks crossed the recall", cycle, crossed);
    check(crossed != 0, "no WriteBack crossed the recall, so the case was not replayed");
    flush_all();
  endtask

  // Two full-line stashes of an E line back to back, the second while the recall is open
  task automatic test_recall_second_stash();
    int hold[6] = '{6, 12, 24, 6, 12, 24};
    l2_srsp_delay = 0;
    for (int i = 0; i < 6; i++) begin
      addr_t x;
      isl_stash_txn first;
      isl_stash_txn second;
      holder_answer_t a;
      x = addr_t'(64'hC6000 + i);
      $display("[%0d] two full stashes over line %h held E by core 0, %s IDs, answer after %0d",
               cycle, x, i < 3 ? "equal" : "different", hold[i]);
      hold_line(x, 0);
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = hold[i];
      first = full_stash(x, 1, 2 * i, 0);
      second = full_stash(x, 1, i < 3 ? 2 * i : 2 * i + 1, 0);
      check(first.line_bytes[x] != second.line_bytes[x], "two stashes with equal data");
      stash_q.push_back(first);
      stash_q.push_back(second);
      wait_stash(first);
      wait_stash(second);
      wait_quiet();
      isl_llc_tb.g_l2[0].u_l2.snoop_hold = 0;
      a = holder_answer(x);
      check_recall(x, a, SRSP_ACK, first, "first of two stashes");
      check(second.t_aw > first.t_aw && second.t_aw < a.answered, $sformatf(
            "second AW at cycle %0d, not inside the recall (first AW %0d, answer %0d)",
            second.t_aw,
            first.t_aw,
            a.answered
            ));
      check(second.t_b > first.t_b, $sformatf(
            "Bs out of order: first at %0d, second at %0d", first.t_b, second.t_b));
      read_stashed(1, x, second.line_bytes[x], "read after two stashes");
    end
    l2_srsp_delay = 4;
    flush_all();
  endtask

  // Snoop data sent well before its acknowledgment
  task automatic test_snoop_data_early();
    l2_done_t d;
    l2_srsp_min   = 30;
    l2_srsp_delay = 0;
    l2_wdat_delay = 0;
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      int a;
      int b;
      x = line_in_set(120 + i, i % P_SLICES, 0);
      a = i % C;
      b = (i + 5) % C;
      $display("[%0d] snoop data ahead of its answer on line %h, core %0d to core %0d", cycle, x,
               a, b);
      l2_op(a, REQ_READ_UNIQUE, x, d);
      l2_op(a, CMD_STORE, x, d);
      l2_op(b, (i % 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, (i % 2) ? GNT_E : GNT_S, "read of a line whose owner answers late");
    end
    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    l2_wdat_delay = 4;
    flush_all();
  endtask

  // A dirty line held by two sharers and evicted by misses to its set
  task automatic test_dirty_shared_victim();
    l2_done_t d;
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      int unsigned writes;
      x = line_in_set(140 + i, i % P_SLICES, 0);
      $display("[%0d] evict dirty line %h held S by two cores", cycle, x);
      l2_op(0, REQ_READ_UNIQUE, x, d);
      l2_op(0, CMD_STORE, x, d);
      l2_op(0, REQ_WRITE_BACK, x, d);
      expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack making the line dirty in the cache");
      l2_op(1, REQ_READ_SHARED, x, d);
      l2_op(2, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, GNT_S, "second sharer");
      writes = mem_line_writes.exists(x) ? mem_line_writes[x] : 0;

      // Fill the set, touch every line once more, then miss enough to replace them all
      for (int n = 1; n < 3 * P_WAYS + 4; n++) begin
        int k;
        k = (n < P_WAYS) ? n : n - P_WAYS + 1;
        l2_op(3 + n % (C - 3), REQ_READ_SHARED, line_in_set(140 + i, i % P_SLICES, k), d);
        l2_op(3 + n % (C - 3), REQ_EVICT, line_in_set(140 + i, i % P_SLICES, k), d);
      end
      wait_quiet();
      tick(50);
      check(ref_model.state_of(1, x) == ST_I && ref_model.state_of(2, x) == ST_I, $sformatf(
            "sharers of evicted line %h not snooped away", x));
      check((mem_line_writes.exists(x) ? mem_line_writes[x] : 0) == writes + 1, $sformatf(
            "evicted dirty line %h written to memory %0d times",
            x,
            (mem_line_writes.exists(
                x
            ) ? mem_line_writes[x] : 0) - writes
            ));
      l2_op(5, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read of the evicted line");
      l2_op(5, REQ_EVICT, x, d);
    end
  endtask

  // Requests whose line is released a few cycles after their lookup
  task automatic test_wake_race();
    l2_done_t d;
    l2_srsp_min   = 10;
    l2_srsp_delay = 0;
    for (int k = 0; k < 16; k++) begin
      addr_t x;
      x = line_in_set(160 + k, k % P_SLICES, 0);
      l2_op(0, REQ_READ_UNIQUE, x, d);
      l2_op(0, CMD_STORE, x, d);
      l2_req(1, REQ_READ_SHARED, x);
      tick(k);
      l2_req(2, REQ_READ_SHARED, x);
      l2_req(3, REQ_READ_UNIQUE, x);
      l2_wait(1, d);
      expect_rsp(d, RSP_DATA, GNT_S, "reader that snoops the owner");
      l2_wait(2, d);
      expect_rsp(d, RSP_DATA, -1, $sformatf("reader %0d cycles behind", k));
      l2_wait(3, d);
      expect_rsp(d, RSP_DATA, GNT_E, $sformatf("writer %0d cycles behind", k));
    end
    $display("[%0d] 16 offsets done", cycle);
    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    flush_all();
  endtask

  // Open a window while a ReadUnique fill to its range is held up
  task automatic test_window_drain();
    l2_done_t d;
    bit err;
    int unsigned took;
    bit [31:0] page;
    addr_t x;
    page = 32'h3100;
    x = (addr_t'(page) << 6) + 5;
    mem_lat_min = 300;
    mem_lat_max = 300;
    $display("[%0d] ReadUnique miss to line %h, then the window opens over it", cycle, x);
    l2_req(0, REQ_READ_UNIQUE, x);
    tick(20);
    set_window(0, page, page, 1, err);
    check(!err, "commit opening a window refused");
    l2_wait(0, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique issued before the window opened");
    mem_lat_min = 20;
    mem_lat_max = 80;
    wait_window(0, WIN_OPEN, 20000, took);
    check(ref_model.state_of(0, x) == ST_I, "E copy survived the window opening");
    l2_op(1, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared in the open window");
    set_window(0, page, page, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);
  endtask

  // Overwrite every pinned way of a set twice and read the evicted lines back
  task automatic test_pinned_overwrite();
    l2_done_t d;
    isl_stash_txn t;
    addr_t lines[$];
    configure(16'hFFFF, 16'hF000);
    for (int n = 0; n < 12; n++) lines.push_back(line_in_set(33, 0, n));
    foreach (lines[i]) begin
      $display("[%0d] pinned stash %0d of 12 to line %h", cycle, i + 1, lines[i]);
      t = full_stash(lines[i], 1, i % 16, 1);
      stash_q.push_back(t);
      wait_stash(t);
    end
    // The last four stay pinned and are granted S, the first eight come back from memory
    foreach (lines[i]) begin
      l2_op(i % C, REQ_READ_SHARED, lines[i], d);
      expect_rsp(d, RSP_DATA, i >= 8 ? GNT_S : GNT_E, $sformatf("read back of stashed line %0d", i
                 ));
      l2_op(i % C, REQ_EVICT, lines[i], d);
    end
    configure(16'hFFFF, 16'h0000);
  endtask

  // Stash throughput and B latency with every stash evicting a dirty pinned line
  task automatic test_stash_rate();
    int unsigned region;
    configure(16'hFFFF, 16'hC000);
    region = P_SETS * P_SLICES * 2;
    $display("[%0d] filling %0d pinned lines", cycle, region);
    for (int i = 0; i < region / 16; i++)
      stash_q.push_back(full_stash(addr_t'(64'h100000 + i * 16), 16, i % 16, 1));
    wait_quiet(400000);
    $display("[%0d] overwriting them with %0d new lines", cycle, region);
    lat_stash_b.delete();
    stash_window_start();
    for (int i = 0; i < region; i++)
      stash_q.push_back(full_stash(addr_t'(64'h200000 + i), 1, i % 16, 1));
    wait_quiet(400000);
    measure_stash_rate("stash throughput evicting dirty pinned lines");
    measure("full-line stash B with dirty pinned victims", maximum(lat_stash_b), 20,
            lat_stash_b.size());
    configure(16'hFFFF, 16'h0000);
  endtask

  function automatic int unsigned sum_slices(int unsigned counts[MAX_SLICES]);
    int unsigned n;
    n = 0;
    for (int sl = 0; sl < P_SLICES; sl++) n += counts[sl];
    return n;
  endfunction

  // Packet ring of the ring tests, its transactions and lap of each, and the B bookkeeping
  addr_t ring_base;
  int unsigned ring_len;
  int unsigned ring_capacity;
  isl_stash_txn ring_txns[$];
  int ring_lap_of[$];
  int ring_open[$];
  int unsigned ring_sent;
  int unsigned ring_lap_done[RING_LAPS];
  int unsigned ring_b_lat[$];
  bit ring_steady;
  int unsigned ring_snoops0;
  int unsigned ring_writes0;
  int unsigned ring_reads0;

  // Lay a ring out at 0x100000 over the two pinned ways, or twice their size, and cut every
  // lap into transactions of one to four full lines inside a 4 KiB page, each naming the next
  // core when asked
  function automatic void ring_cut(bit fits, bit name_cores);
    ring_base = addr_t'(64'h100000);
    ring_capacity = P_SETS * P_SLICES * 2;
    ring_len = fits ? ring_capacity : 2 * ring_capacity;
    check_ring_spread(ring_base, ring_len, P_SETS, P_SLICES);
    ring_txns.delete();
    ring_lap_of.delete();
    for (int lap = 0; lap < RING_LAPS; lap++) begin
      int unsigned pos;
      pos = 0;
      while (pos < ring_len) begin
        int unsigned  n;
        isl_stash_txn t;
        n = 1 + rnd(4);
        if (n > ring_len - pos) n = ring_len - pos;
        if (pos % 64 + n > 64) n = 64 - pos % 64;
        t = full_stash(ring_base + pos, n, ring_txns.size() % 16, 1);
        if (name_cores) name_core(t, ring_txns.size() % C);
        ring_txns.push_back(t);
        ring_lap_of.push_back(lap);
        pos += n;
      end
    end
  endfunction

  // Queue every lap back to back and open the throughput window
  function automatic void ring_send();
    ring_snoops0 = snp_seen[SNP_INV];
    ring_writes0 = sum_slices(mem_writes);
    ring_reads0  = sum_slices(mem_reads);
    foreach (ring_lap_done[i]) ring_lap_done[i] = 0;
    ring_open.delete();
    ring_b_lat.delete();
    ring_sent   = 0;
    ring_steady = 0;
    stash_window_start();
    foreach (ring_txns[i]) stash_q.push_back(ring_txns[i]);
  endfunction

  // Reopen the throughput window at the first W beat of the second lap, once
  function automatic bit ring_second_lap();
    if (ring_steady || stash_w_beats < ring_len) return 0;
    check(stash_w_beats == ring_len, "throughput window opened late");
    stash_window_start();
    ring_steady = 1;
    return 1;
  endfunction

  // Note the B of every transaction sent, and return the ones answered since the last call
  function automatic void ring_take_b(output int answered[$]);
    answered.delete();
    while (ring_sent < ring_txns.size() - stash_q.size()) begin
      ring_open.push_back(ring_sent);
      ring_sent++;
    end
    for (int j = ring_open.size() - 1; j >= 0; j--) begin
      isl_stash_txn t;
      int lap;
      t = ring_txns[ring_open[j]];
      if (!t.done) continue;
      lap = ring_lap_of[ring_open[j]];
      check(t.resp == AXI_RESP_OKAY, $sformatf("ring stash to %h answered %0d", t.addr, t.resp));
      answered.push_back(ring_open[j]);
      if (lap != 0) ring_b_lat.push_back(int'(t.t_b - t.t_last_w));
      ring_lap_done[lap] += t.lines.size();
      if (ring_lap_done[lap] == ring_len)
        $display("[%0d] lap %0d of %0d stashed", cycle, lap + 1, RING_LAPS);
      ring_open.delete(j);
    end
  endfunction

  // Report throughput and B over the laps after the first
  function automatic void ring_report(string name);
    measure_stash_rate($sformatf("stash throughput, %s, laps 2 to %0d", name, RING_LAPS));
    $display("MEASURE %s, last W to B, laps 2 to %0d: %s (%0d samples)", name, RING_LAPS,
             max_and_mean(ring_b_lat), ring_b_lat.size());
  endfunction

  // Check one SnpInv per stash over a held line, the memory traffic, the holder of every ring
  // line, then memory, and read the ring back with only the evicted lines from memory
  task automatic ring_final_checks(string name, bit fits, int holder[$], string no_read_why);
    int unsigned steady_lines;
    int unsigned victims;
    int unsigned snoops;
    int unsigned writes;
    int unsigned reads;
    int unsigned held;
    addr_t ring_lines[$];

    // Count one held line per stash after the first lap, and no memory read
    steady_lines = fits ? (RING_LAPS - 1) * ring_len : RING_LAPS * ring_len - ring_capacity;
    victims = fits ? 0 : steady_lines;
    snoops = snp_seen[SNP_INV] - ring_snoops0;
    writes = sum_slices(mem_writes) - ring_writes0;
    reads = sum_slices(mem_reads) - ring_reads0;
    check(snoops == steady_lines, $sformatf(
          "%s: %0d SnpInv for %0d stashes over held lines", name, snoops, steady_lines));
    check(writes == victims, $sformatf(
          "%s: %0d memory writes for %0d pinned victims", name, writes, victims));
    check(reads == 0, $sformatf("%s: %0d memory reads, %s", name, reads, no_read_why));

    // Check that the cores hold exactly the pinned lines, each in its own core
    held = 0;
    for (int unsigned i = 0; i < ring_len; i++) begin
      for (int c = 0; c < C; c++) begin
        int state;
        state = ref_model.state_of(c, ring_base + i);
        if (state == ST_I) continue;
        check(c == holder[i] && state == ST_S, $sformatf(
              "core %0d holds ring line %h in state %0d", c, ring_base + i, state));
        held++;
      end
    end
    check(held == ring_capacity, $sformatf(
          "cores hold %0d ring lines, %0d are pinned", held, ring_capacity));

    // Check memory, then read the ring back, pinned lines as hits
    final_memory_check();
    ring_reads0 = sum_slices(mem_reads);
    for (int unsigned i = 0; i < ring_len; i++) ring_lines.push_back(ring_base + i);
    read_back(ring_lines);
    reads = sum_slices(mem_reads) - ring_reads0;
    check(reads == ring_len - ring_capacity, $sformatf(
          "%s: %0d memory reads to read the ring back, %0d lines evicted",
          name,
          reads,
          ring_len - ring_capacity
          ));
    configure(16'hFFFF, 16'h0000);
  endtask

  // Stash a packet ring lap after lap at the full rate while every line is read once, after
  // its B, by the core whose share it is, which keeps its S copy. The ring either fits the two
  // pinned ways, so every stash rewrites a line that a core holds, or is twice as large, so
  // every stash evicts a dirty pinned line that a core holds. The first lap only warms up.
  task automatic test_stash_ring(bit fits);
    int answered[$];
    int unsigned reads_left;
    int unsigned read_lat[$];
    int holder[$];
    longint unsigned t0;
    l2_done_t d;
    string name;

    name = fits ? "ring that fits the pinned ways" : "ring twice the pinned ways";
    configure(16'hFFFF, 16'hC000);
    ring_cut(fits, 0);
    $display("[%0d] %s: %0d laps of %0d lines in %0d transactions, %0d pinned lines", cycle, name,
             RING_LAPS, ring_len, ring_txns.size(), ring_capacity);

    // Stream every lap back to back and read each line after its B
    ring_send();
    reads_left = RING_LAPS * ring_len;
    t0 = cycle;
    while (reads_left != 0) begin
      tick();
      void'(ring_second_lap());

      // Read the lines of every transaction that has its B
      ring_take_b(answered);
      foreach (answered[j]) begin
        isl_stash_txn t;
        t = ring_txns[answered[j]];
        foreach (t.lines[k]) begin
          l2_req(int'((t.lines[k] - ring_base) % C), REQ_READ_SHARED, t.lines[k], rnd(2));
        end
      end

      // Check every read: a hit, granted S
      for (int c = 0; c < C; c++) begin
        while (l2_done_q[c].size() != 0) begin
          d = l2_done_q[c].pop_front();
          expect_rsp(d, RSP_DATA, GNT_S, $sformatf("core %0d read of ring line %h", c, d.line));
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

    // Measure throughput and B over the last laps
    ring_report(name);
    $display("MEASURE %s, core read to first beat: %s (%0d reads)", name, max_and_mean(read_lat),
             read_lat.size());

    // Hold the larger ring to the B target, because only its victims have private copies
    if (!fits)
      measure($sformatf("full-line stash B, %s", name), maximum(ring_b_lat), 20, ring_b_lat.size());

    for (int unsigned i = 0; i < ring_len; i++) holder.push_back(int'(i % C));
    ring_final_checks(name, fits, holder, "all stashes full lines");
  endtask

  // Average request credits held and requests open per core over some cycles
  task automatic sample_cores(int unsigned cycles);
    longint unsigned credit_sum;
    longint unsigned open_sum;
    credit_sum = 0;
    open_sum   = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      tick();
      for (int c = 0; c < C; c++) begin
        credit_sum += l2_credits[c];
        open_sum += l2_open[c];
      end
    end
    $display("[%0d] per core on average: %0d.%0d request credits held, %0d.%0d requests open",
             cycle, credit_sum / (C * cycles), (credit_sum * 10 / (C * cycles)) % 10,
             open_sum / (C * cycles), (open_sum * 10 / (C * cycles)) % 10);
  endtask

  // Fill bandwidth streams, one per core, each keeping every transaction ID of its core busy
  // with ReadShared misses to one slice
  localparam int unsigned FILL_SLICE = 0;
  localparam int unsigned FILL_WARM_UP = 1000;
  bit fill_on;
  int unsigned fill_open[MAX_CORES];
  int unsigned fill_done[MAX_CORES];

  // Read upward from base the one line of each aligned group that the slice hash gives to the
  // slice. The L2 keeps every line, so every read is new to the LLC and misses.
  task automatic fill_stream(int c, addr_t base, int unsigned slice);
    l2_done_t d;
    addr_t line;
    longint unsigned n;
    n = 0;
    while (fill_on || fill_open[c] != 0) begin
      while (l2_done_q[c].size() != 0) begin
        d = l2_done_q[c].pop_front();
        check(d.op == REQ_READ_SHARED && d.rsp == RSP_DATA && d.gnt == GNT_E, $sformatf(
              "core %0d: read of new line %h answered %0d grant %0d", c, d.line, d.rsp, d.gnt));
        fill_open[c]--;
        fill_done[c]++;
      end
      while (fill_on && l2_cmd_q[c].size() < 2) begin
        line = base + (addr_t'(n) << tb_slice_w);
        line |= addr_t'(slice_of(line) ^ slice);
        l2_req(c, REQ_READ_SHARED, line, int'(n % 2));
        n++;
        fill_open[c]++;
      end
      tick();
    end
  endtask

  // Measure one slice's R beats per cycle under eight streams. Stream c starts c * 2^18 +
  // c * stagger lines above base, so that with no stagger every stream walks the same sets.
  task automatic fill_bw_case(string id, string what, addr_t base, int unsigned stagger);
    longint unsigned t0;
    longint unsigned cycles;
    longint unsigned open0;
    longint unsigned latency_sum;
    int unsigned latency_max;
    int unsigned latency_count;
    int unsigned beats0;
    int unsigned beats;
    int unsigned reads0;
    int unsigned done;
    int unsigned per_mille;

    // Start the streams and let every MSHR of the slice fill
    $display("[%0d] %s: eight streams of ReadShared misses to slice %0d, %s", cycle, id,
             FILL_SLICE, what);
    reads0 = mem_reads[FILL_SLICE];
    for (int c = 0; c < C; c++) fill_done[c] = 0;
    fill_on = 1;
    for (int c = 0; c < C; c++) begin
      automatic int core = c;
      automatic addr_t start = base + (addr_t'(c) << 18) + addr_t'(c) * stagger;
      fork
        fill_stream(core, start, FILL_SLICE);
      join_none
    end
    tick(FILL_WARM_UP);

    // Count the R beats of the slice's memory port over the window
    beats0 = mem_r_beats[FILL_SLICE];
    open0 = mem_open_sum[FILL_SLICE];
    t0 = cycle;
    $display("[%0d] %s: measuring over %0d cycles", cycle, id, run_cycles);
    sample_cores(run_cycles);
    cycles = cycle - t0;
    beats = mem_r_beats[FILL_SLICE] - beats0;
    check(cycles >= 5000, $sformatf("%s: window of %0d cycles", id, cycles));

    // Take the latency of the memory from the reads whose first beat fell in the window
    latency_sum = 0;
    latency_max = 0;
    latency_count = 0;
    foreach (ar_cycle[l]) begin
      longint unsigned first;
      longint unsigned latency;
      if (slice_of(l) != FILL_SLICE) continue;
      if (!r_beat_cycle.exists(l * 2) || !r_beat_cycle.exists(l * 2 + 1)) continue;
      first = r_beat_cycle[l*2] < r_beat_cycle[l*2+1] ? r_beat_cycle[l*2] : r_beat_cycle[l*2+1];
      if (first < t0 || first >= t0 + cycles) continue;
      latency = first - ar_cycle[l];
      latency_sum += latency;
      latency_count++;
      if (latency > latency_max) latency_max = int'(latency);
    end

    // Drain, and check that every read of the streams went to memory
    fill_on = 0;
    for (int c = 0; c < C; c++) while (fill_open[c] != 0) tick();
    wait_quiet();
    done = 0;
    for (int c = 0; c < C; c++) done += fill_done[c];
    check(mem_reads[FILL_SLICE] - reads0 == done, $sformatf(
          "%s: %0d reads of new lines, %0d reads at the memory", id, done,
          mem_reads[FILL_SLICE] - reads0));

    per_mille = beats * 1000 / cycles;
    $display(
        "[%0d] %s: %0d R beats in %0d cycles, AR to first R %0d.%02d cycles on average and %0d at most over %0d reads, %0d.%0d reads open at the memory on average",
        cycle, id, beats, cycles, latency_count ? latency_sum / latency_count : 0,
        latency_count ? latency_sum * 100 / latency_count % 100 : 0, latency_max, latency_count,
        (mem_open_sum[FILL_SLICE] - open0) / cycles,
        (mem_open_sum[FILL_SLICE] - open0) * 10 / cycles % 10);
    figure(id, $sformatf("%0d.%03d", per_mille / 1000, per_mille % 1000), ">=", "1.000",
           beats >= cycles, $sformatf("R beats per cycle at the memory port of slice %0d, %s",
                                      FILL_SLICE, what));
  endtask

  // Fill bandwidth of one slice with a 60-cycle memory, every read a miss
  task automatic test_fill_bw();
    mem_lat_min   = 60;
    mem_lat_max   = 60;
    mem_ready_pct = 100;

    // The memory returns the two beats of a burst back to back, as the MSHR count in the
    // requirements assumes. Beats of other reads between them would hold each MSHR longer.
    mem_interleave = 0;

    // Serve ready reads oldest first, so that no read waits on R behind later ones
    mem_reorder = 0;
    l2_req_gap = 0;
    fill_bw_case("fill_bw_staggered", "streams in staggered sets", addr_t'(64'h1_0000_0000),
                 P_SETS / C);
    fill_bw_case("fill_bw_neighbouring", "streams in neighbouring sets",
                 addr_t'(64'h1_0040_0000), 0);
  endtask

  // Commit that removes the ways fills are headed for
  task automatic test_commit_mid_fill();
    l2_done_t d;
    addr_t lines[$];
    int unsigned reads;
    mem_lat_min = 60;
    mem_lat_max = 60;
    configure(16'hFFFF, 16'h0000);
    for (int n = 0; n < 16; n++) lines.push_back(line_in_set(44 + n, 0, n));
    $display("[%0d] %0d misses to different sets, then a commit down to four ways", cycle,
             lines.size());
    foreach (lines[i]) l2_req(i % C, REQ_READ_SHARED, lines[i], i % 2);
    tick(10);
    configure(16'h000F, 16'h0000);
    foreach (lines[i]) begin
      l2_wait(i % C, d);
      expect_rsp(d, RSP_DATA, -1, "fill across a commit");
    end
    foreach (lines[i]) begin
      l2_op(i % C, REQ_EVICT, lines[i], d);
    end
    reads = mem_reads[0];
    foreach (lines[i]) begin
      l2_op((i + 1) % C, REQ_READ_SHARED, lines[i], d);
      expect_rsp(d, RSP_DATA, -1, "read after the commit");
      l2_op((i + 1) % C, REQ_EVICT, lines[i], d);
    end
    check(mem_reads[0] == reads, $sformatf(
          "%0d lines filled across the commit missed afterwards", mem_reads[0] - reads));
    configure(16'hFFFF, 16'h0000);
    mem_lat_min = 20;
    mem_lat_max = 80;
  endtask

  // Program and commit one read-only window
  task automatic set_window(int w, bit [31:0] base_page, bit [31:0] limit_page, bit enable,
                            output bit err);
    bit [31:0] en;
    bit e;
    apb_read(REG_SHADOW_WIN_EN, en, e);
    en[w] = enable;
    apb_write(w == 0 ? REG_SHADOW_WIN0_BASE : REG_SHADOW_WIN1_BASE, base_page, e);
    apb_write(w == 0 ? REG_SHADOW_WIN0_LIMIT : REG_SHADOW_WIN1_LIMIT, limit_page, e);
    apb_write(REG_SHADOW_WIN_EN, en, e);
    apb_write(REG_COMMIT, 32'h1, err);
  endtask

  // Wait until every slice reports one state for a window
  task automatic wait_window(int w, bit [1:0] state, int limit, output int unsigned took);
    bit [31:0] v;
    bit e;
    bit done;
    longint unsigned t0;
    t0 = cycle;
    do begin
      tick(20);
      apb_read(REG_WIN_STATE, v, e);
      done = 1;
      for (int sl = 0; sl < P_SLICES; sl++) if (v[sl*4+w*2+:2] != state) done = 0;
    end while (!done && cycle - t0 < limit);
    took = int'(cycle - t0);
    check(done, $sformatf(
          "window %0d did not reach state %0d in %0d cycles (reads %h)", w, state, limit, v));
  endtask

  // Open a window under traffic, use it, then close it
  task automatic test_window();
    l2_done_t d;
    isl_stash_txn t;
    addr_t in_range[$];
    bit err;
    int unsigned took;
    bit [31:0] page;
    page = 32'h3000;
    for (int i = 0; i < 128; i++) in_range.push_back((addr_t'(page) << 6) + i);

    // Hold copies of the range in every state
    foreach (in_range[i]) begin
      if (i % 4 == 0) begin
        l2_op(i % C, REQ_READ_UNIQUE, in_range[i], d);
        l2_op(i % C, CMD_STORE, in_range[i], d);
      end else l2_op(i % C, REQ_READ_SHARED, in_range[i], d);
    end

    // Open under random traffic elsewhere
    make_pools(64, 2);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    $display("[%0d] opening window 0 over pages %h..%h", cycle, page, page + 1);
    set_window(0, page, page + 1, 1, err);
    check(!err, "commit opening a window refused");
    wait_window(0, WIN_OPEN, 20000, took);
    $display("MEASURE window opening on every slice: %0d cycles  target <= 10000  %s", took,
             took <= 10000 ? "met" : "MISSED");
    check(took <= 10000, $sformatf("window opening took %0d cycles", took));
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    wait_quiet();
    foreach (in_range[i])
      check(ref_model.state_of(i % C, in_range[i]) == ST_I, $sformatf(
            "core %0d kept line %h through the recall", i % C, in_range[i]));

    // Reads are read-only and untracked, writes are refused
    $display("[%0d] using the open window", cycle);
    for (int i = 0; i < 8; i++) begin
      l2_op(i % C, REQ_READ_SHARED, in_range[i*5], d);
      expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared in an open window");
      l2_op((i + 1) % C, REQ_READ_SHARED, in_range[i*5], d);
      expect_rsp(d, RSP_DATA, GNT_RO, "second ReadShared in an open window");
      l2_op((i + 2) % C, REQ_READ_UNIQUE, in_range[i*5], d);
      expect_rsp(d, RSP_ERROR, GNT_NONE, "ReadUnique in an open window");
    end
    t = full_stash(in_range[50], 1, 3, 0);
    t.exp_resp = AXI_RESP_SLVERR;
    stash_q.push_back(t);
    wait_stash(t);
    stash_busy.delete(in_range[50]);

    // Close with a read in flight
    $display("[%0d] closing window 0 with a read in flight", cycle);
    l2_req(6, REQ_READ_SHARED, in_range[77]);
    set_window(0, page, page + 1, 0, err);
    check(!err, "commit closing a window refused");
    wait_window(0, WIN_CLOSED, 20000, took);
    l2_wait(6, d);
    expect_rsp(d, RSP_DATA, -1, "read in flight across the close");
    wait_quiet();
    check(ref_model.copies_in(in_range[0], in_range[$], ST_RO) == 0,
          "RO copies survive the window closing");
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    l2_op(7, REQ_READ_UNIQUE, in_range[0], d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique after the window closed");
    l2_op(7, CMD_STORE, in_range[0], d);
    flush_all();
    read_back(in_range);
  endtask

  // Write error on B
  task automatic test_write_error();
    l2_done_t d;
    bit [31:0] st;
    bit err;
    addr_t x;
    x = line_in_set(90, 0, 0);
    l2_op(0, REQ_READ_UNIQUE, x, d);
    l2_op(0, CMD_STORE, x, d);
    l2_op(0, REQ_WRITE_BACK, x, d);
    mem_b_err = 1;
    for (int n = 1; n <= P_WAYS + 4; n++) begin
      l2_op(1, REQ_READ_SHARED, line_in_set(90, 0, n), d);
      l2_op(1, REQ_EVICT, line_in_set(90, 0, n), d);
    end
    wait_quiet();
    tick(50);
    check(mem_b_err == 0, "no write reached memory after the set was overfilled");
    check(irq === 1'b1, "no interrupt after a write error");
    apb_read(REG_ERR_STATUS, st, err);
    check(!err && st[ERR_MEM_WRITE], $sformatf("error status %h after a write error", st));
    apb_write(REG_ERR_STATUS, st, err);
    tick(5);
    check(irq === 1'b0, "interrupt stays up after the status was cleared");
  endtask

  // Clean victim whose owner answers its back-invalidation without data
  task automatic test_r2_victim_nodata();
    l2_done_t d;
    bit err;
    bit [31:0] mask;
    int unsigned delays[4] = '{8, 24, 60, 150};
    max_cycles = cycle + 60000;
    $display("[%0d] watchdog set at cycle %0d", cycle, max_cycles);

    // Leave way 0 as the only candidate of partition 1
    configure(16'hFFFF, 16'h0000);
    apb_write(REG_SHADOW_MASK0 + 12'd4, 32'h0001, err);
    check(!err, "APB write of partition mask 1 refused");
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, "commit of partition mask 1 refused");
    tick(20);
    apb_read(REG_MASK0 + 12'd4, mask, err);
    check(!err && mask == 32'h0001, $sformatf("committed MASK1 reads %h", mask));

    for (int i = 0; i < 2 * $size(delays); i++) begin
      addr_t v;
      addr_t w;
      addr_t v_crit;
      int a;
      int b;
      int c;
      int unsigned delay;
      int unsigned offset;
      int unsigned writes;
      longint unsigned t0;
      v = line_in_set(200 + i, i % P_SLICES, 0);
      w = line_in_set(200 + i, i % P_SLICES, 1);
      a = (1 + i) % C;
      b = (2 + i) % C;
      c = (3 + i) % C;
      delay = delays[i/2];
      offset = (i % 2) ? delay / 2 : 0;
      $display("[%0d] line %h clean and held E by core %0d, snoop answer delay %0d, read %0d later",
               cycle, v, a, delay, offset);

      // Make V clean in the cache and exclusive in core A
      l2_req(a, REQ_READ_SHARED, v, i % 2, 1);
      l2_wait(a, d, 5000);
      expect_rsp(d, RSP_DATA, GNT_E, "first read of V");
      check(ref_model.state_of(a, v) == ST_E, "owner does not hold V in E");
      tick(40);
      writes = mem_line_writes.exists(v) ? mem_line_writes[v] : 0;

      // Send a miss from core B that can only evict V
      l2_srsp_min = delay;
      l2_srsp_delay = 0;
      l2_req(b, REQ_READ_SHARED, w, 0, 1);
      t0 = cycle;
      while (ref_model.state_of(a, v) != ST_I && cycle - t0 < 2000) tick();
      check(ref_model.state_of(a, v) == ST_I, $sformatf(
            "no SnpInv reached core %0d for victim %h", a, v));
      $display("[%0d] SnpInv for %h reached core %0d", cycle, v, a);
      t0 = cycle;

      // Read V while the back-invalidation is open
      tick(offset);
      l2_req(c, REQ_READ_SHARED, v, (i + 1) % 2, 0);
      l2_wait(c, d, 5000);
      expect_rsp(d, RSP_DATA, -1, "read of V during its back-invalidation");
      check(d.data == ref_model.from_memory(v), $sformatf(
            "core %0d read of %h did not return the memory contents", c, v));
      $display("[%0d] core %0d got %h after %0d cycles", cycle, c, v, d.done - d.issued);

      // Check the read was fetched after the dataless answer
      v_crit = v * 2 + (i + 1) % 2;
      check(r_beat_cycle.exists(v_crit) && r_beat_cycle[v_crit] > t0, $sformatf(
            "read of %h after its back-invalidation was not fetched from memory", v));
      l2_wait(b, d, 5000);
      expect_rsp(d, RSP_DATA, -1, "miss that chose V as its victim");

      // Check the clean victim was not written back
      l2_srsp_min   = 0;
      l2_srsp_delay = 4;
      tick(50);
      check((mem_line_writes.exists(v) ? mem_line_writes[v] : 0) == writes, $sformatf(
            "clean victim %h written to memory", v));
      l2_op(c, REQ_EVICT, v, d);
      l2_op(b, REQ_EVICT, w, d);
    end

    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    configure(16'hFFFF, 16'h0000);
    flush_all();
  endtask

  // Critical beat for an idle core behind a burst for another core
  task automatic test_r2_crit_block();
    l2_done_t d;
    int unsigned lat[$];
    int lined_up;
    max_cycles = cycle + 60000;
    $display("[%0d] watchdog set at cycle %0d", cycle, max_cycles);
    if (P_SLICES < 3 || C < 2) begin
      fail("needs at least three slices and two cores");
      return;
    end
    mem_reorder = 0;
    mem_interleave = 0;
    mem_lat_min = 1;
    mem_lat_max = 1;
    lined_up = 0;
    lat_crit.delete();

    for (int i = 0; i < 6; i++) begin
      addr_t a1;
      addr_t b1;
      addr_t b2;
      addr_t x0;
      addr_t a1_late;
      addr_t b1_crit;
      addr_t b2_crit;
      addr_t x0_crit;
      bit recorded;
      int crit0;
      int crit1;
      int rd[3];
      int set;
      longint unsigned t0;

      // Keep the set inside the array, because a set number past it would share tag bits and
      // give the same line twice at 256 sets
      set = (300 + i) % P_SETS;
      a1 = line_in_set(set, 0, 0);
      x0 = line_in_set(set, 0, 1);
      b1 = line_in_set(set, 1, 0);
      b2 = line_in_set(set, 2, 0);
      crit0 = i % 2;
      crit1 = (i / 2) % 2;
      $display("[%0d] core 1 lines %h %h %h, core 0 line %h", cycle, a1, b1, b2, x0);
      for (int sl = 0; sl < 3; sl++) begin
        mem_pause[sl] = 1;
        rd[sl] = mem_reads[sl];
      end

      // Queue the reads, A1 ahead of X0 in slice 0
      l2_req(1, REQ_READ_SHARED, a1, crit1);
      t0 = cycle;
      while (mem_reads[0] == rd[0] && cycle - t0 < 2000) tick();
      l2_req(0, REQ_READ_SHARED, x0, crit0);
      l2_req(1, REQ_READ_SHARED, b1, crit1 ^ 1);
      l2_req(1, REQ_READ_SHARED, b2, crit1);
      while ((mem_reads[0] < rd[0] + 2 || mem_reads[1] == rd[1] || mem_reads[2] == rd[2])
             && cycle - t0 < 2000) begin
        tick();
      end
      check(mem_reads[0] == rd[0] + 2 && mem_reads[1] == rd[1] + 1 && mem_reads[2] == rd[2] + 1,
            "reads did not reach the memories");
      tick(5);

      // Let slice 0 send the critical beat of A1 only
      mem_pause[0] = 0;
      tick();
      mem_pause[0] = 1;
      tick(10);

      // Release the three slices together
      for (int sl = 0; sl < 3; sl++) mem_pause[sl] = 0;
      l2_wait(0, d, 5000);
      expect_rsp(d, RSP_DATA, -1, "read of X0");
      for (int k = 0; k < 3; k++) begin
        l2_done_t e;
        l2_wait(1, e, 5000);
        expect_rsp(e, RSP_DATA, -1, "read for core 1");
      end

      // Check the beats met on R as planned
      a1_late  = a1 * 2 + (crit1 ^ 1);
      b1_crit  = b1 * 2 + (crit1 ^ 1);
      b2_crit  = b2 * 2 + crit1;
      x0_crit  = x0 * 2 + crit0;
      recorded = r_beat_cycle.exists(a1_late) && r_beat_cycle.exists(b1_crit);
      recorded = recorded && r_beat_cycle.exists(b2_crit) && r_beat_cycle.exists(x0_crit);
      if (recorded) begin
        longint unsigned n;
        n = r_beat_cycle[a1_late];
        $display("[%0d] R handshakes: A1 second %0d, B1 %0d, B2 %0d, X0 %0d, X0 on RDAT %0d", cycle,
                 n, r_beat_cycle[b1_crit], r_beat_cycle[b2_crit], r_beat_cycle[x0_crit], d.first);
        if (r_beat_cycle[b1_crit] == n && r_beat_cycle[b2_crit] == n
            && r_beat_cycle[x0_crit] == n + 1) begin
          lined_up++;
          lat.push_back(int'(d.first - r_beat_cycle[x0_crit]));
        end
      end else begin
        fail("R handshake of a planned beat not recorded");
      end
      for (int sl = 0; sl < 3; sl++) mem_pause[sl] = 0;
      l2_op(0, REQ_EVICT, x0, d);
      l2_op(1, REQ_EVICT, a1, d);
      l2_op(1, REQ_EVICT, b1, d);
      l2_op(1, REQ_EVICT, b2, d);
    end

    mem_reorder = 1;
    mem_interleave = 1;
    mem_lat_min = 20;
    mem_lat_max = 80;
    $display("[%0d] %0d of 6 rounds lined up the beats as planned", cycle, lined_up);
    check(lined_up != 0, "the R beats never lined up, so the latency was not measured");
    measure("critical beat after R, idle core behind a burst", maximum(lat), 3, lat.size());
    measure("critical beat after R, every read of the test", maximum(lat_crit), 3, lat_crit.size());
    flush_all();
  endtask

  // Run each test in a process of its own
  // The coverage build inlines every task into its caller, so a single process that can call
  // every test becomes one function that its optimizer takes most of an hour over. With a
  // process per test, each function holds one test.
  bit test_go;
  bit test_known;
  bit test_ended;

`define ISL_TEST(NAME, BODY) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      BODY; \
      test_ended = 1'b1; \
    end \
  end

  // Tests of the core path, stash port and windows
  `ISL_TEST("req_types", test_req_types())
  `ISL_TEST("two_upgrades", test_two_upgrades())
  `ISL_TEST("stash_vs_miss", test_stash_vs_miss())
  `ISL_TEST("stash_same_line", test_stash_same_line())
  `ISL_TEST("fill_errors", test_fill_errors())
  `ISL_TEST("crit_collide", test_crit_collide())
  `ISL_TEST("bi_race", test_bi_race())
  `ISL_TEST("random", test_random())
  `ISL_TEST("random_hot", test_random_hot())
  `ISL_TEST("final_clean", test_final_clean())
  `ISL_TEST("snoop_data_early", test_snoop_data_early())
  `ISL_TEST("dirty_shared_victim", test_dirty_shared_victim())
  `ISL_TEST("wake_race", test_wake_race())
  `ISL_TEST("window_drain", test_window_drain())
  `ISL_TEST("reset", test_reset())
  `ISL_TEST("perf_hit", test_perf_hit())
  `ISL_TEST("perf_load", test_perf_load())
  `ISL_TEST("perf_load_evict", test_perf_load_evict())
  `ISL_TEST("perf_stash", test_perf_stash())
  `ISL_TEST("snoop_data_late", test_snoop_data_late())
  `ISL_TEST("pinned_overwrite", test_pinned_overwrite())
  `ISL_TEST("stash_rate", test_stash_rate())
  `ISL_TEST("stash_ring_fits", test_stash_ring(1))
  `ISL_TEST("stash_ring_large", test_stash_ring(0))
  `ISL_TEST("l2s_delivery", test_l2s_delivery())
  `ISL_TEST("l2s_ring_fits", test_l2s_ring(1))
  `ISL_TEST("l2s_ring_large", test_l2s_ring(0))
  `ISL_TEST("fill_bw", test_fill_bw())
  `ISL_TEST("write_error", test_write_error())
  `ISL_TEST("commit_mid_fill", test_commit_mid_fill())
  `ISL_TEST("window", test_window())
  `ISL_TEST("stash_recall", test_stash_recall())
  `ISL_TEST("recall_late_answer", test_recall_late_answer())
  `ISL_TEST("recall_partial_dirty", test_recall_partial_dirty())
  `ISL_TEST("recall_release_flight", test_recall_release_flight())
  `ISL_TEST("recall_release_parked", test_recall_release_parked())
  `ISL_TEST("recall_writeback", test_recall_writeback())
  `ISL_TEST("recall_second_stash", test_recall_second_stash())
  `ISL_TEST("registers", test_registers())
  `ISL_TEST("r2_victim_nodata", test_r2_victim_nodata())
  `ISL_TEST("r2_crit_block", test_r2_crit_block())

  // L2 stash measurements
  `include "isl_llc_tests_l2s_perf.svh"

  // Window and maintenance tests, error, counter and injection tests, live reconfiguration
  `include "isl_llc_tests_win.svh"
  `include "isl_llc_tests_err.svh"
  `include "isl_llc_tests_reconf.svh"
  `include "isl_llc_tests_l2s.svh"
  `include "isl_llc_tests_bw.svh"

  // Stream prefetcher measurements
  `include "isl_llc_tests_pf_perf.svh"

  // Bandwidth limit measurements and random limits
  `include "isl_llc_tests_bw_perf.svh"

  // Stream prefetcher
  `include "isl_llc_tests_pf.svh"

  // Reply times at the proof size
  `include "isl_llc_tests_bound.svh"

  // Cycle and progress watchdog
  always @(negedge clk) begin
    if (max_cycles != 0 && cycle > max_cycles) begin
      fail($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      finish_test();
    end
    if (last_progress != 0 && cycle > last_progress + 40000) begin
      fail($sformatf("watchdog: no progress since cycle %0d", last_progress));
      dump_state = 1;
      $display("stash: %0d queued, %0d outstanding", stash_q.size(), stash_outstanding);
      repeat (2) @(negedge clk);
      finish_test();
    end
  end

  function automatic void finish_test();
    $display("test %s ends at cycle %0d", test_name, cycle);
    $display(
        "responses: %0d data, %0d grant, %0d write-go, %0d write-stale, %0d evict-ack, %0d error",
        rsp_seen[RSP_DATA], rsp_seen[RSP_GRANT], rsp_seen[RSP_WRITE_GO], rsp_seen[RSP_WRITE_STALE],
        rsp_seen[RSP_EVICT_ACK], rsp_seen[RSP_ERROR]);
    $display("snoops: %0d shared, %0d invalidate, %0d answered with data, %0d range; stashes: %0d",
             snp_seen[SNP_SHARED], snp_seen[SNP_INV], snp_data_seen,
             snp_seen[SNP_RANGE_RECALL] + snp_seen[SNP_RANGE_INV], stash_done_count);
    for (int sl = 0; sl < P_SLICES; sl++)
    $display("memory %0d: %0d reads, %0d writes", sl, mem_reads[sl], mem_writes[sl]);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "FAIL %s", test_name);
    if (figures_missed != 0)
      $display("every check of %s passed, target figures missed: %0d", test_name, figures_missed);
    else $display("PASS %s", test_name);
    $finish;
  endfunction

  // Start with reset high and drop it after one step, so a design that starts in two-state
  // still sees a falling edge on rst_n
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = TEST;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = CYCLES;
    void'($value$plusargs("print_limit=%d", print_limit));
    max_cycles = 400000 + 4 * run_cycles;
    seed_base = mix64(64'(seed) + 64'h5EED);
    rng = new(rng_seed(500));

    // Sizes for the package
    tb_cores = P_CORES;
    tb_offers = P_OFFERS;
    tb_slices = P_SLICES;
    tb_line_w = P_PA - 6;
    tb_slice_w = (P_SLICES > 1) ? $clog2(P_SLICES) : 1;
    tb_set_w = (P_SETS > 1) ? $clog2(P_SETS) : 1;
    ref_model = new();
    $display("test %s seed %0d: %0d cores, %0d slices, %0d sets", test_name, seed, P_CORES,
             P_SLICES, P_SETS);

    tick(10);
    apply_reset(10);
    last_progress = cycle;
    tick(20);
    if (test_name != "reset") warm_up();

    // Start the test's own process and wait for it to end
    test_go = 1'b1;
    tick();
    if (!test_known) fail($sformatf("unknown test %s", test_name));
    else wait (test_ended);

    // The behavioural home of the self-test has no bandwidth monitors
`ifndef ISL_TB_SELFTEST
    bw_monitors_check("at the end of the test");
`endif
    pf_end_check();
    finish_test();
  end

endmodule
