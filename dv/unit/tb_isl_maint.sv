// Maintenance engine unit testbench

module tb_isl_maint;

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 64;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;
  parameter RETRY_PCT = 25;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  // Pages used by the model lines, so ranges cut through them
  localparam PAGE_SPAN = 16;

  reg clk;
  reg rst_n;

  // Engine ports
  reg cf_mnt_start;
  reg [MNT_OP_W-1:0] cf_mnt_op;
  reg cf_mnt_range;
  reg [SLICE_W-1:0] cf_mnt_slice;
  reg [SET_W-1:0] cf_mnt_set;
  reg [WAY_W-1:0] cf_mnt_way;
  reg [PAGE_W-1:0] cf_mnt_base;
  reg [PAGE_W-1:0] cf_mnt_limit;
  reg [WINDOWS*PAGE_W-1:0] cf_win_base;
  reg [WINDOWS*PAGE_W-1:0] cf_win_limit;
  wire mt_busy;
  wire mt_done;
  wire mt_err;
  wire [P_SLICES-1:0] mt_slice_busy;
  wire [P_SLICES-1:0] mt_op_valid;
  reg [P_SLICES-1:0] fe_mt_ready;
  wire [P_SLICES*MNT_OP_W-1:0] mt_op;
  wire [P_SLICES*SET_W-1:0] mt_set;
  wire [P_SLICES*WAY_W-1:0] mt_way;
  wire [P_SLICES-1:0] mt_by_range;
  wire [P_SLICES*PAGE_W-1:0] mt_base;
  wire [P_SLICES*PAGE_W-1:0] mt_limit;
  reg [P_SLICES-1:0] tp_mt_done;
  reg [P_SLICES*SET_W-1:0] tp_mt_set;
  reg [P_SLICES-1:0] tp_mt_scan;
  reg [P_SLICES*P_WAYS-1:0] tp_mt_ways;
  reg [P_SLICES-1:0] tp_mt_retry;
  reg [P_SLICES-1:0] tp_mt_err;
  reg [P_SLICES*WINDOWS-1:0] wc_open_ready;
  wire [WINDOWS-1:0] mt_open_go;
  reg [P_SLICES*WINDOWS-1:0] wc_sweep_req;
  wire [P_SLICES*WINDOWS-1:0] mt_sweep_done;

  isl_maint #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cf_mnt_start (cf_mnt_start),
      .cf_mnt_op    (cf_mnt_op),
      .cf_mnt_range (cf_mnt_range),
      .cf_mnt_slice (cf_mnt_slice),
      .cf_mnt_set   (cf_mnt_set),
      .cf_mnt_way   (cf_mnt_way),
      .cf_mnt_base  (cf_mnt_base),
      .cf_mnt_limit (cf_mnt_limit),
      .cf_win_base  (cf_win_base),
      .cf_win_limit (cf_win_limit),
      .mt_busy      (mt_busy),
      .mt_done      (mt_done),
      .mt_err       (mt_err),
      .mt_slice_busy(mt_slice_busy),
      .mt_op_valid  (mt_op_valid),
      .fe_mt_ready  (fe_mt_ready),
      .mt_op        (mt_op),
      .mt_set       (mt_set),
      .mt_way       (mt_way),
      .mt_by_range  (mt_by_range),
      .mt_base      (mt_base),
      .mt_limit     (mt_limit),
      .tp_mt_done   (tp_mt_done),
      .tp_mt_set    (tp_mt_set),
      .tp_mt_scan   (tp_mt_scan),
      .tp_mt_ways   (tp_mt_ways),
      .tp_mt_retry  (tp_mt_retry),
      .tp_mt_err    (tp_mt_err),
      .wc_open_ready(wc_open_ready),
      .mt_open_go   (mt_open_go),
      .wc_sweep_req (wc_sweep_req),
      .mt_sweep_done(mt_sweep_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer passed;
  integer failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $error("tb_isl_maint: %s", what);
    end
  endtask

  // Line state of the slice model
  typedef struct packed {
    bit valid;
    bit pending;
    bit parity_bad;
    bit dirty;
    bit present;
    bit private_dirty;
    bit [PAGE_W-1:0] page;
  } line_t;

  // Op accepted by a slice, answered in order after its latency
  typedef struct {
    bit scan;
    bit [MNT_OP_W-1:0] op;
    int set;
    int way;
    bit [PAGE_W-1:0] base;
    bit [PAGE_W-1:0] limit;
    longint due;
  } op_t;

  line_t lines[P_SLICES][P_SETS][P_WAYS];
  line_t want[P_SLICES][P_SETS][P_WAYS];
  op_t queue[P_SLICES][$];
  longint last_due[P_SLICES];
  int reported[P_SLICES][int];
  int scans_seen[P_SLICES][P_SETS];
  int mem_writes;
  int want_mem_writes;
  int ops_seen;
  int retries_sent;
  longint cycle;
  bit model_on;
  int ready_pct;
  bit slow_answers;
  int retries_forced;

  // Slice busy model: slices the running operation concerns, ops in each slice, longest gap
  bit [P_SLICES-1:0] run_slices;
  int outstanding[P_SLICES];
  int quiet[P_SLICES];
  int gap[P_SLICES];
  int gap_max;
  int busy_checks;

  // Operation under way, for the op checks
  bit mt_busy_sw_range;
  bit [MNT_OP_W-1:0] want_op;
  bit [PAGE_W-1:0] want_base;
  bit [PAGE_W-1:0] want_limit;
  bit [P_SLICES-1:0] want_slices;
  bit sweep_phase;

  // Active sweep per slice and window, with the range the engine must use
  bit sweep_want[P_SLICES][WINDOWS];
  int sweep_dones[P_SLICES][WINDOWS];
  int go_count[WINDOWS];

  function automatic bit in_range(input bit [PAGE_W-1:0] page, input bit [PAGE_W-1:0] base,
                                  input bit [PAGE_W-1:0] limit);
    return (page >= base) && (page <= limit);
  endfunction

  function automatic int key(input int set, input int way);
    return set * P_WAYS + way;
  endfunction

  // Apply one op of the contract to a model line, from the line state alone
  function automatic void act(inout line_t line, input bit [MNT_OP_W-1:0] op, inout int writes,
                              output bit err);
    err = 1'b0;
    if (line.parity_bad) begin
      if (op == MNT_INVALIDATE) line = '0;
      else err = 1'b1;
    end else if (line.valid && !line.pending) begin
      case (op)
        MNT_CLEAN: begin
          if (line.dirty) writes = writes + 1;
          line.dirty = 1'b0;
        end
        MNT_RECALL: begin
          if (line.present && line.private_dirty) line.dirty = 1'b1;
          line.present = 1'b0;
          line.private_dirty = 1'b0;
        end
        MNT_INVALIDATE: begin
          if (line.dirty || (line.present && line.private_dirty)) writes = writes + 1;
          line = '0;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic bit needs(input line_t line, input bit [MNT_OP_W-1:0] op);
    if (!line.valid || line.pending || line.parity_bad) return 1'b0;
    case (op)
      MNT_CLEAN: return line.dirty;
      MNT_RECALL: return line.present;
      MNT_INVALIDATE: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Answer one op at its P5 cycle
  task automatic answer(input int s, input op_t o);
    bit [P_WAYS-1:0] ways;
    bit err;
    int way;
    ways = '0;
    err  = 1'b0;
    tp_mt_done[s] <= 1'b1;
    tp_mt_set[s*SET_W+:SET_W] <= SET_W'(o.set);
    tp_mt_scan[s] <= o.scan;
    tp_mt_retry[s] <= 1'b0;
    if (o.scan && (o.op == MNT_WIN_SWEEP)) begin
      for (way = 0; way < P_WAYS; way = way + 1) begin
        if (lines[s][o.set][way].valid && !lines[s][o.set][way].pending && in_range(
                lines[s][o.set][way].page, o.base, o.limit
            )) begin
          lines[s][o.set][way].present = 1'b0;
          lines[s][o.set][way].private_dirty = 1'b0;
        end
      end
    end else if (o.scan) begin
      for (way = 0; way < P_WAYS; way = way + 1) begin
        if (needs(
                lines[s][o.set][way], o.op
            ) && in_range(
                lines[s][o.set][way].page, o.base, o.limit
            )) begin
          ways[way] = 1'b1;
          if (reported[s].exists(key(o.set, way))) reported[s][key(o.set, way)] += 1;
          else reported[s][key(o.set, way)] = 1;
        end
      end
    end else if ((retries_forced > 0) || ($urandom_range(99) < RETRY_PCT)) begin
      tp_mt_retry[s] <= 1'b1;
      retries_sent = retries_sent + 1;
      if (retries_forced > 0) retries_forced = retries_forced - 1;
    end else begin
      if (lines[s][o.set][o.way].parity_bad || (lines[s][o.set][o.way].valid && in_range(
              lines[s][o.set][o.way].page, o.base, o.limit
          )))
        act(lines[s][o.set][o.way], o.op, mem_writes, err);
      if (reported[s].exists(key(o.set, o.way))) begin
        reported[s][key(o.set, o.way)] = reported[s][key(o.set, o.way)] - 1;
        if (reported[s][key(o.set, o.way)] == 0) reported[s].delete(key(o.set, o.way));
      end
    end
    tp_mt_ways[s*P_WAYS+:P_WAYS] <= ways;
    tp_mt_err[s] <= err;
  endtask

  // Slice model: accept ops, answer them in order
  always @(posedge clk) begin
    int  s;
    op_t o;
    cycle = cycle + 1;
    tp_mt_done  <= '0;
    tp_mt_retry <= '0;
    tp_mt_err   <= '0;
    for (s = 0; s < P_SLICES; s = s + 1) begin
      if (!rst_n || !model_on) begin
        fe_mt_ready[s] <= 1'b0;
        continue;
      end

      // Take an op from the engine
      if (mt_op_valid[s] && fe_mt_ready[s]) begin
        o.scan = mt_by_range[s];
        o.op = mt_op[s*MNT_OP_W+:MNT_OP_W];
        o.set = mt_set[s*SET_W+:SET_W];
        o.way = mt_way[s*WAY_W+:WAY_W];
        o.base = mt_base[s*PAGE_W+:PAGE_W];
        o.limit = mt_limit[s*PAGE_W+:PAGE_W];
        o.due = cycle + (slow_answers ? $urandom_range(20, 30) : $urandom_range(3, 12));
        if (o.due <= last_due[s]) o.due = last_due[s] + 1;
        last_due[s] = o.due;
        if (o.scan) scans_seen[s][o.set] = scans_seen[s][o.set] + 1;
        if (!o.scan) begin
          check(reported[s].exists(key(o.set, o.way)) || !mt_busy_sw_range, $sformatf(
                "slice %0d action on set %0d way %0d that no scan reported", s, o.set, o.way));
        end
        queue[s].push_back(o);
        ops_seen = ops_seen + 1;
      end
      fe_mt_ready[s] <= ($urandom_range(99) < ready_pct);

      // Answer the oldest op when it reaches P5
      if ((queue[s].size() != 0) && (queue[s][0].due <= cycle)) begin
        o = queue[s].pop_front();
        answer(s, o);
      end
    end
  end

  // Check each slice's busy bit
  // From the cycle after START to the cycle before DONE every slice the operation concerns is
  // busy, gaps between its ops included. A slice is also busy while an op is offered to it or
  // unanswered in it, and idle once nothing concerns it.
  always @(posedge clk) begin
    bit sweeping;
    if (!rst_n || !model_on) begin
      run_slices = '0;
      for (int s = 0; s < P_SLICES; s = s + 1) begin
        outstanding[s] = 0;
        quiet[s] = 100;
        gap[s] = 0;
      end
    end else begin
      for (int s = 0; s < P_SLICES; s = s + 1) begin
        sweeping = 1'b0;
        for (int w = 0; w < WINDOWS; w = w + 1)
          if (wc_sweep_req[s*WINDOWS+w] && (sweep_dones[s][w] == 0)) sweeping = 1'b1;
        if (run_slices[s] && !mt_done) begin
          check(mt_slice_busy[s], $sformatf("slice %0d not busy while the operation runs", s));
          busy_checks = busy_checks + 1;
        end
        if (mt_op_valid[s] || (outstanding[s] > 0))
          check(mt_slice_busy[s], $sformatf("slice %0d not busy with an op offered or unanswered",
                                            s));
        if ((!run_slices[s] || mt_done) && !sweeping && (quiet[s] > 3))
          check(!mt_slice_busy[s], $sformatf("slice %0d busy with nothing to do", s));

        // Measure the gaps with no op offered inside an operation
        if (run_slices[s] && !mt_done && !mt_op_valid[s]) begin
          gap[s] = gap[s] + 1;
          if (gap[s] > gap_max) gap_max = gap[s];
        end else begin
          gap[s] = 0;
        end

        // Count ops in the slice and the cycles since the last one
        outstanding[s] = outstanding[s] + int'(mt_op_valid[s] && fe_mt_ready[s]) -
            int'(tp_mt_done[s]);
        if (mt_op_valid[s] || (outstanding[s] > 0) || sweeping) quiet[s] = 0;
        else if (quiet[s] < 100) quiet[s] = quiet[s] + 1;
      end
      if (mt_done) run_slices = '0;
      if (cf_mnt_start) begin
        for (int s = 0; s < P_SLICES; s = s + 1)
          run_slices[s] = cf_mnt_range || (int'(cf_mnt_slice) == s);
      end
    end
  end

  // Check op fields against the operation or sweep that caused them
  always @(posedge clk) begin
    int s;
    int w;
    if (rst_n && model_on) begin
      for (s = 0; s < P_SLICES; s = s + 1) begin
        if (mt_op_valid[s] && fe_mt_ready[s] && !sweep_phase) begin
          check(want_slices[s], $sformatf("op sent to slice %0d, which the operation excludes", s));
          check(mt_op[s*MNT_OP_W+:MNT_OP_W] == want_op, $sformatf(
                "slice %0d op %0d, expected %0d", s, mt_op[s*MNT_OP_W+:MNT_OP_W], want_op));
          check({mt_base[s*PAGE_W+:PAGE_W], mt_limit[s*PAGE_W+:PAGE_W]} == {want_base, want_limit},
                $sformatf(
                "slice %0d range %0h to %0h, expected %0h to %0h",
                s,
                mt_base[s*PAGE_W+:PAGE_W],
                mt_limit[s*PAGE_W+:PAGE_W],
                want_base,
                want_limit
                ));
        end
        if (mt_op_valid[s] && fe_mt_ready[s] && sweep_phase) begin
          w = -1;
          for (int win = 0; win < WINDOWS; win = win + 1)
          if (sweep_want[s][win] && (mt_base[s*PAGE_W+:PAGE_W] == cf_win_base[win*PAGE_W+:PAGE_W]) &&
              (mt_limit[s*PAGE_W+:PAGE_W] == cf_win_limit[win*PAGE_W+:PAGE_W]))
            w = win;
          check((mt_op[s*MNT_OP_W+:MNT_OP_W] == MNT_WIN_SWEEP) && mt_by_range[s] && (w >= 0),
                $sformatf("slice %0d sweep op with wrong kind or range", s));
        end
        for (w = 0; w < WINDOWS; w = w + 1) begin
          if (mt_sweep_done[s*WINDOWS+w]) begin
            check(wc_sweep_req[s*WINDOWS+w] && sweep_want[s][w], $sformatf(
                  "slice %0d window %0d sweep done without a request", s, w));
            sweep_dones[s][w] = sweep_dones[s][w] + 1;
          end
        end
      end
      for (w = 0; w < WINDOWS; w = w + 1) begin
        if (mt_open_go[w]) go_count[w] = go_count[w] + 1;
      end
    end
  end

  // Fill the model arrays with random lines
  task automatic fill_lines(input bit [PAGE_W-1:0] page_lo);
    line_t line;
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int set = 0; set < P_SETS; set = set + 1)
        for (int way = 0; way < P_WAYS; way = way + 1) begin
          line = '0;
          line.valid = ($urandom_range(99) < 75);
          line.page = page_lo + PAGE_W'($urandom_range(PAGE_SPAN - 1));
          line.dirty = line.valid && ($urandom_range(99) < 40);
          line.present = line.valid && ($urandom_range(99) < 40);
          line.private_dirty = line.present && ($urandom_range(99) < 30);
          line.pending = line.valid && ($urandom_range(99) < 4);
          line.parity_bad = ($urandom_range(99) < 3);
          lines[s][set][way] = line;
        end
  endtask

  // Reference result of a range operation, line by line
  task automatic expect_range(input bit [MNT_OP_W-1:0] op, input bit [PAGE_W-1:0] base,
                              input bit [PAGE_W-1:0] limit);
    bit err;
    want = lines;
    want_mem_writes = mem_writes;
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int set = 0; set < P_SETS; set = set + 1)
        for (int way = 0; way < P_WAYS; way = way + 1) begin
          if (needs(want[s][set][way], op) && in_range(want[s][set][way].page, base, limit))
            act(want[s][set][way], op, want_mem_writes, err);
        end
  endtask

  // Wait for DONE, checking BUSY all along
  task automatic wait_done(input int limit_cycles, output bit err, output int took);
    took = 0;
    err  = 1'b0;
    while (!mt_done) begin
      @(posedge clk);
      #1;
      took = took + 1;
      if (!mt_done) check(mt_busy, "BUSY fell before DONE");
      if (took > limit_cycles) begin
        check(1'b0, "operation never finished");
        return;
      end
    end
    err = mt_err;
    @(posedge clk);
    #1;
    check(!mt_busy, "BUSY still set after DONE");
  endtask

  task automatic start_op(input bit [MNT_OP_W-1:0] op, input bit range, input int slice,
                          input int set, input int way, input bit [PAGE_W-1:0] base,
                          input bit [PAGE_W-1:0] limit);
    @(negedge clk);
    check(!mt_busy, "engine busy before a start");
    cf_mnt_start = 1'b1;
    cf_mnt_op = op;
    cf_mnt_range = range;
    cf_mnt_slice = SLICE_W'(slice);
    cf_mnt_set = SET_W'(set);
    cf_mnt_way = WAY_W'(way);
    cf_mnt_base = base;
    cf_mnt_limit = limit;
    want_op = op;
    want_base = range ? base : '0;
    want_limit = range ? limit : '1;
    want_slices = range ? '1 : (P_SLICES'(1) << slice);
    mt_busy_sw_range = range;
    @(negedge clk);
    cf_mnt_start = 1'b0;
    cf_mnt_op = MNT_NONE;
    cf_mnt_base = '0;
    cf_mnt_limit = '0;
  endtask

  // Compare the model arrays with the reference
  task automatic compare_lines(input string what);
    int bad;
    bad = 0;
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int set = 0; set < P_SETS; set = set + 1)
        for (int way = 0; way < P_WAYS; way = way + 1) begin
          if (lines[s][set][way] != want[s][set][way]) begin
            if (bad < 4)
              $display(
                  "tb_isl_maint: %s: slice %0d set %0d way %0d is %p, expected %p",
                  what,
                  s,
                  set,
                  way,
                  lines[s][set][way],
                  want[s][set][way]
              );
            bad = bad + 1;
          end
        end
    check(bad == 0, $sformatf("%s: %0d lines differ from the reference", what, bad));
    check(mem_writes == want_mem_writes, $sformatf(
          "%s: %0d memory writes, expected %0d", what, mem_writes, want_mem_writes));
    for (int s = 0; s < P_SLICES; s = s + 1) begin
      check(queue[s].size() == 0, $sformatf("%s: slice %0d still has ops after DONE", what, s));
      check(reported[s].num() == 0, $sformatf(
            "%s: slice %0d has %0d reported ways never acted on", what, s, reported[s].num()));
    end
  endtask

  task automatic clear_scans();
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int set = 0; set < P_SETS; set = set + 1) scans_seen[s][set] = 0;
  endtask

  task automatic check_scans(input string what, input bit [P_SLICES-1:0] slices);
    int bad;
    bad = 0;
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int set = 0; set < P_SETS; set = set + 1)
        if (scans_seen[s][set] != (slices[s] ? 1 : 0)) bad = bad + 1;
    check(bad == 0, $sformatf("%s: %0d sets not scanned exactly once", what, bad));
  endtask

  // Run one range operation and check it against the reference
  task automatic range_op(input bit [MNT_OP_W-1:0] op, input bit [PAGE_W-1:0] base,
                          input bit [PAGE_W-1:0] limit, input string what);
    bit err;
    int took;
    expect_range(op, base, limit);
    clear_scans();
    start_op(op, 1'b1, 0, 0, 0, base, limit);
    wait_done(200 * P_SETS * P_WAYS, err, took);
    check(!err, $sformatf("%s: ERROR without an error report", what));
    compare_lines(what);
    check_scans(what, '1);
    $display("tb_isl_maint: %s done in %0d cycles, %0d retries so far", what, took, retries_sent);
  endtask

  // Run one set-way operation
  task automatic set_way_op(input bit [MNT_OP_W-1:0] op, input int slice, input int set,
                            input int way, input string what);
    bit err;
    bit want_err;
    int took;
    want = lines;
    want_mem_writes = mem_writes;
    want_err = 1'b0;
    act(want[slice][set][way], op, want_mem_writes, want_err);
    clear_scans();
    start_op(op, 1'b0, slice, set, way, '0, '0);
    wait_done(1000, err, took);
    check(err == want_err, $sformatf("%s: ERROR %0b, expected %0b", what, err, want_err));
    if (want_err) errors_expected = errors_expected + 1;
    compare_lines(what);
    check_scans(what, '0);
  endtask

  // Drive window ready levels and check the barrier
  task automatic barrier_test(input int win);
    int order[P_SLICES];
    int go_before;
    for (int s = 0; s < P_SLICES; s = s + 1) order[s] = s;
    order.shuffle();
    go_before = go_count[win];
    for (int i = 0; i < P_SLICES; i = i + 1) begin
      @(negedge clk);
      wc_open_ready[order[i]*WINDOWS+win] = 1'b1;
      repeat ($urandom_range(1, 6)) @(negedge clk);
      if (i < P_SLICES - 1)
        check(go_count[win] == go_before, $sformatf(
              "window %0d recall released with %0d of %0d slices ready", win, i + 1, P_SLICES));
    end
    repeat (2) @(negedge clk);
    check(go_count[win] == go_before + 1, $sformatf(
          "window %0d: %0d release pulses once every slice was ready, expected 1",
          win,
          go_count[win] - go_before
          ));

    // Slices drop ready a few cycles after the pulse
    for (int s = 0; s < P_SLICES; s = s + 1) begin
      wc_open_ready[s*WINDOWS+win] = 1'b0;
      if ($urandom_range(1)) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    check(go_count[win] == go_before + 1, $sformatf("window %0d released twice", win));
  endtask

  // Raise sweep requests in some slices and wait for every sweep to finish
  task automatic sweep_test(input bit [P_SLICES*WINDOWS-1:0] requests);
    line_t line;
    int waited;
    bit all_done;
    want = lines;
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int w = 0; w < WINDOWS; w = w + 1)
        if (requests[s*WINDOWS+w]) begin
          sweep_want[s][w]  = 1'b1;
          sweep_dones[s][w] = 0;
          for (int set = 0; set < P_SETS; set = set + 1)
          for (int way = 0; way < P_WAYS; way = way + 1) begin
            line = want[s][set][way];
            if (line.valid && !line.pending && in_range(
                    line.page, cf_win_base[w*PAGE_W+:PAGE_W], cf_win_limit[w*PAGE_W+:PAGE_W]
                )) begin
              want[s][set][way].present = 1'b0;
              want[s][set][way].private_dirty = 1'b0;
            end
          end
        end
    want_mem_writes = mem_writes;
    clear_scans();
    sweep_phase = 1'b1;

    // Raise the requests at staggered times
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int w = 0; w < WINDOWS; w = w + 1)
        if (requests[s*WINDOWS+w]) begin
          @(negedge clk);
          wc_sweep_req[s*WINDOWS+w] = 1'b1;
          repeat ($urandom_range(0, 20)) @(negedge clk);
        end

    // Drop each request a little after its done pulse
    waited   = 0;
    all_done = 1'b0;
    while (!all_done && (waited < 100 * P_SETS * WINDOWS)) begin
      @(negedge clk);
      waited   = waited + 1;
      all_done = 1'b1;
      for (int s = 0; s < P_SLICES; s = s + 1)
      for (int w = 0; w < WINDOWS; w = w + 1) begin
        if (requests[s*WINDOWS+w] && (sweep_dones[s][w] == 0)) all_done = 1'b0;
        if (wc_sweep_req[s*WINDOWS+w] && (sweep_dones[s][w] != 0) && $urandom_range(1))
          wc_sweep_req[s*WINDOWS+w] = 1'b0;
      end
    end
    check(all_done, "sweeps never finished");
    wc_sweep_req = '0;
    repeat (20) @(negedge clk);
    for (int s = 0; s < P_SLICES; s = s + 1)
      for (int w = 0; w < WINDOWS; w = w + 1)
        if (requests[s*WINDOWS+w]) begin
          check(sweep_dones[s][w] == 1, $sformatf(
                "slice %0d window %0d: %0d sweep done pulses, expected 1", s, w, sweep_dones[s][w]
                ));
          sweep_want[s][w] = 1'b0;
        end
    for (int s = 0; s < P_SLICES; s = s + 1) begin
      int scans;
      int expected;
      scans = 0;
      expected = 0;
      for (int set = 0; set < P_SETS; set = set + 1) scans = scans + scans_seen[s][set];
      for (int w = 0; w < WINDOWS; w = w + 1) if (requests[s*WINDOWS+w]) expected += P_SETS;
      check(scans == expected, $sformatf(
            "slice %0d: %0d sweep scans, expected %0d", s, scans, expected));
    end
    compare_lines("window sweep");
    check(!mt_busy, "engine busy after the sweeps");
    sweep_phase = 1'b0;
    $display("tb_isl_maint: sweeps of %0h done in %0d cycles", requests, waited);
  endtask

  task automatic reset_model();
    for (int s = 0; s < P_SLICES; s = s + 1) begin
      queue[s].delete();
      reported[s].delete();
      last_due[s] = 0;
      for (int w = 0; w < WINDOWS; w = w + 1) begin
        sweep_want[s][w]  = 1'b0;
        sweep_dones[s][w] = 0;
      end
    end
    tp_mt_done = '0;
    tp_mt_set = '0;
    tp_mt_scan = '0;
    tp_mt_ways = '0;
    tp_mt_retry = '0;
    tp_mt_err = '0;
    fe_mt_ready = '0;
    wc_open_ready = '0;
    wc_sweep_req = '0;
  endtask

  bit [PAGE_W-1:0] page_lo;
  bit err;
  int took;
  int pick_slice;
  int pick_set;
  int pick_way;
  bit [P_SLICES*WINDOWS-1:0] sweep_pick;
  int errors_expected;

  initial begin
    passed = 0;
    failed = 0;
    errors_expected = 0;
    cycle = 0;
    mem_writes = 0;
    ops_seen = 0;
    retries_sent = 0;
    model_on = 1'b0;
    ready_pct = 70;
    slow_answers = 1'b0;
    retries_forced = 0;
    gap_max = 0;
    busy_checks = 0;
    sweep_phase = 1'b0;
    mt_busy_sw_range = 1'b0;
    rst_n = 1'b1;
    cf_mnt_start = 1'b0;
    cf_mnt_op = MNT_NONE;
    cf_mnt_range = 1'b0;
    cf_mnt_slice = '0;
    cf_mnt_set = '0;
    cf_mnt_way = '0;
    cf_mnt_base = '0;
    cf_mnt_limit = '0;
    for (int w = 0; w < WINDOWS; w = w + 1) go_count[w] = 0;
    reset_model();
    page_lo = PAGE_W'(32'h0001_2340);
    cf_win_base = {page_lo + PAGE_W'(9), page_lo + PAGE_W'(2)};
    cf_win_limit = {page_lo + PAGE_W'(14), page_lo + PAGE_W'(5)};
    fill_lines(page_lo);

    // Start high so a two-state start still sees a reset edge
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_on = 1'b1;
    @(negedge clk);
    check(!mt_busy && (mt_op_valid == '0), "engine idle after reset");

    // Range operations
    $display("tb_isl_maint: range operations");
    range_op(MNT_CLEAN, page_lo + PAGE_W'(3), page_lo + PAGE_W'(10), "range CLEAN");
    range_op(MNT_RECALL, '0, '1, "range RECALL of everything");
    fill_lines(page_lo);
    range_op(MNT_INVALIDATE, page_lo + PAGE_W'(6), page_lo + PAGE_W'(6),
             "range INVALIDATE of one page");
    range_op(MNT_CLEAN, page_lo + PAGE_W'(PAGE_SPAN), '1, "range CLEAN with nothing in range");

    // Set-way operations, including ways that failed tag parity
    $display("tb_isl_maint: set-way operations");
    fill_lines(page_lo);
    for (int i = 0; i < 24; i = i + 1) begin
      pick_slice = $urandom_range(P_SLICES - 1);
      pick_set   = $urandom_range(P_SETS - 1);
      pick_way   = $urandom_range(P_WAYS - 1);
      if (i % 4 == 3) lines[pick_slice][pick_set][pick_way].parity_bad = 1'b1;
      set_way_op(
          MNT_OP_W'(1 + (i % 3)), pick_slice, pick_set, pick_way, $sformatf(
          "set-way op %0d on slice %0d set %0d way %0d", 1 + (i % 3), pick_slice, pick_set, pick_way
          ));
    end

    check(errors_expected > 0, "no set-way operation ended with an error");

    // Range operation under heavy backpressure
    $display("tb_isl_maint: backpressure");
    fill_lines(page_lo);
    ready_pct = 15;
    range_op(MNT_INVALIDATE, page_lo, page_lo + PAGE_W'(7), "range INVALIDATE with backpressure");
    ready_pct = 100;
    fill_lines(page_lo);
    range_op(MNT_CLEAN, '0, '1, "range CLEAN with a ready queue");
    ready_pct = 70;

    // Offer a set-way op while the queue is not ready
    // A valid must never wait for ready, so the op has to show up with ready held low.
    $display("tb_isl_maint: op offered ahead of ready");
    fill_lines(page_lo);
    ready_pct = 0;
    fork
      set_way_op(MNT_CLEAN, P_SLICES - 1, 1, 2, "set-way CLEAN offered ahead of ready");
      begin
        int waited;
        waited = 0;
        while (!mt_op_valid[P_SLICES-1] && (waited < 20)) begin
          @(negedge clk);
          waited = waited + 1;
        end
        check(mt_op_valid[P_SLICES-1] && !fe_mt_ready[P_SLICES-1],
              "set-way op not offered while the queue was not ready");
        ready_pct = 70;
      end
    join

    // Slow answers and a retry leave gaps of more than 7 cycles between the ops offered to a slice
    $display("tb_isl_maint: long gaps between ops");
    fill_lines(page_lo);
    gap_max = 0;
    slow_answers = 1'b1;
    retries_forced = 1;
    set_way_op(MNT_INVALIDATE, P_SLICES - 1, 2, 3, "set-way INVALIDATE answered slowly and retried");
    check(retries_forced == 0, "forced retry never sent");
    retries_forced = 0;
    range_op(MNT_CLEAN, page_lo, page_lo + PAGE_W'(3), "range CLEAN answered slowly");
    slow_answers = 1'b0;
    check(gap_max > 7, $sformatf("longest gap between ops %0d cycles, expected more than 7",
                                 gap_max));
    $display("tb_isl_maint: longest gap between ops of a busy slice %0d cycles", gap_max);

    // Window barrier and sweeps
    $display("tb_isl_maint: window barrier");
    for (int w = 0; w < WINDOWS; w = w + 1) barrier_test(w);
    $display("tb_isl_maint: window sweeps");
    fill_lines(page_lo);
    sweep_test('1);
    fill_lines(page_lo);
    sweep_pick = '0;
    sweep_pick[0] = 1'b1;
    sweep_pick[(P_SLICES-1)*WINDOWS+1] = 1'b1;
    sweep_test(sweep_pick);

    // Reset in the middle of a range operation
    $display("tb_isl_maint: reset during an operation");
    fill_lines(page_lo);
    start_op(MNT_CLEAN, 1'b1, 0, 0, 0, '0, '1);
    repeat ($urandom_range(20, 60)) @(negedge clk);
    rst_n = 1'b0;
    model_on = 1'b0;
    @(negedge clk);
    reset_model();
    check(!mt_busy && (mt_op_valid == '0) && !mt_done, "engine idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    model_on = 1'b1;
    @(negedge clk);
    check(!mt_busy, "engine idle after reset");
    range_op(MNT_RECALL, page_lo + PAGE_W'(1), page_lo + PAGE_W'(12), "range RECALL after reset");

    check(busy_checks > 0, "slice busy bits never checked during an operation");
    $display("tb_isl_maint: %0d ops answered, %0d retries, %0d busy checks", ops_seen,
             retries_sent, busy_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_maint: FAILED");
    $finish;
  end

  initial begin
    #(2000 * 1000 * 100);
    $fatal(1, "tb_isl_maint: watchdog expired");
  end

endmodule
