// Stash port testbench

module tb_isl_stash;

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  localparam P_PA = 40;
  localparam LINE_W = P_PA - 6;
  localparam SLICE_W = (P_SLICES > 1) ? $clog2(P_SLICES) : 1;

  // Line tag fields: transaction, L2 stash, core, partition
  localparam TXN_BITS = 5;
  localparam TAG_L2 = 5;
  localparam TAG_CORE_LSB = 6;
  localparam TAG_PART_LSB = 9;
  localparam TAG_W = 12;
  localparam MAX_TXNS = 4096;
  localparam MAX_BEATS = 65536;
  localparam WATCHDOG = 5000;
  localparam MAX_CYCLES = 200000;

  typedef struct {
    bit [3:0]      id;
    bit [P_PA-1:0] addr;
    bit [7:0]      len;
    bit [2:0]      size;
    bit [1:0]      burst;
    bit [7:0]      user;
    int            lines;
    int            acked;
    bit            err;
    int            last_ack_cycle;
  } txn_t;

  typedef struct {
    bit [LINE_W-1:0] line;
    bit [511:0]      data;
    bit [63:0]       mask;
    int              txn;
  } line_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } beat_t;

  typedef struct {
    bit [TAG_W-1:0] tag;
    int             txn;
    bit             err;
    int             due;
  } ack_t;

  // Generate clock
  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Declare DUT ports
  reg                        s_awvalid;
  wire                       s_awready;
  reg  [                3:0] s_awid;
  reg  [           P_PA-1:0] s_awaddr;
  reg  [                7:0] s_awlen;
  reg  [                2:0] s_awsize;
  reg  [                1:0] s_awburst;
  reg  [                7:0] s_awuser;
  reg                        s_wvalid;
  wire                       s_wready;
  reg  [              511:0] s_wdata;
  reg  [               63:0] s_wstrb;
  reg                        s_wlast;
  wire                       s_bvalid;
  reg                        s_bready;
  wire [                3:0] s_bid;
  wire [                1:0] s_bresp;
  wire [       P_SLICES-1:0] st_sw_valid;
  reg  [       P_SLICES-1:0] st_sw_ready;
  wire [P_SLICES*LINE_W-1:0] st_sw_addr;
  wire [   P_SLICES*512-1:0] st_sw_data;
  wire [    P_SLICES*64-1:0] st_sw_mask;
  wire [       P_SLICES-1:0] st_sw_pin;
  wire [     P_SLICES*3-1:0] st_sw_part;
  wire [ P_SLICES*TAG_W-1:0] st_sw_tag;
  reg  [       P_SLICES-1:0] tp_sa_valid;
  reg  [ P_SLICES*TAG_W-1:0] tp_sa_tag;
  reg  [       P_SLICES-1:0] tp_sa_err;

  isl_stash #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_PA    (P_PA)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_awvalid  (s_awvalid),
      .s_awready  (s_awready),
      .s_awid     (s_awid),
      .s_awaddr   (s_awaddr),
      .s_awlen    (s_awlen),
      .s_awsize   (s_awsize),
      .s_awburst  (s_awburst),
      .s_awuser   (s_awuser),
      .s_wvalid   (s_wvalid),
      .s_wready   (s_wready),
      .s_wdata    (s_wdata),
      .s_wstrb    (s_wstrb),
      .s_wlast    (s_wlast),
      .s_bvalid   (s_bvalid),
      .s_bready   (s_bready),
      .s_bid      (s_bid),
      .s_bresp    (s_bresp),
      .st_sw_valid(st_sw_valid),
      .st_sw_ready(st_sw_ready),
      .st_sw_addr (st_sw_addr),
      .st_sw_data (st_sw_data),
      .st_sw_mask (st_sw_mask),
      .st_sw_pin  (st_sw_pin),
      .st_sw_part (st_sw_part),
      .st_sw_tag  (st_sw_tag),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag  (tp_sa_tag),
      .tp_sa_err  (tp_sa_err)
  );

  // Hold testbench state
  txn_t txns[MAX_TXNS];
  int txn_count;
  int aw_pending[$];
  beat_t w_pending[$];
  line_t expect_lines[P_SLICES][$];
  int b_order[16][$];
  ack_t acks[P_SLICES][$];

  int cycle;
  int last_progress;
  int passed;
  int failed;
  int lines_checked;
  int lines_hinted;
  int hints_ignored;
  int b_checked;
  int beats_accepted;
  int outstanding;
  int outstanding_max;
  int b_gap_min;

  // Hold the knobs of the phase
  int aw_gap_pct;
  int w_gap_pct;
  int b_stall_pct;
  int sw_stall_pct;
  int ack_delay_max;
  int err_pct;
  int id_range;

  // Expected hint bits of a line tag, from the AWUSER of its transaction
  function automatic bit [TAG_W-1:TXN_BITS] tag_hint(input bit [7:0] user);
    bit [TAG_W-1:TXN_BITS] hint;
    bit l2;
    l2 = user[4] && (user[7:5] < P_CORES);
    hint = '0;
    hint[TAG_L2] = l2;
    hint[TAG_CORE_LSB+:3] = l2 ? user[7:5] : 3'd0;
    hint[TAG_PART_LSB+:3] = user[3:1];
    return hint;
  endfunction

  task automatic fail(input string msg);
    failed++;
    if (failed < 30) $error("cycle %0d: %s", cycle, msg);
  endtask

  // Hash a line bit by bit
  function automatic int slice_of(input bit [LINE_W-1:0] line);
    bit [SLICE_W-1:0] h;
    h = '0;
    if (P_SLICES == 1) return 0;
    for (int i = 0; i < LINE_W; i++) h[i%SLICE_W] ^= line[i];
    return h;
  endfunction

  // Model the line writes of one burst from the AXI data transfer rules
  task automatic model_burst(input int t, input beat_t beats[$]);
    longint unsigned addr;
    longint unsigned aligned;
    longint unsigned nbytes;
    longint unsigned lower_wrap;
    longint unsigned upper_wrap;
    bit is_aligned;
    int lower;
    int upper;
    line_t cur;
    bit have;
    bit [63:0] eff;

    nbytes = 64'd1 << ((txns[t].size > 3'd6) ? 3'd6 : txns[t].size);
    addr = txns[t].addr;
    aligned = (addr / nbytes) * nbytes;
    is_aligned = (aligned == addr);
    lower_wrap = (addr / (nbytes * (txns[t].len + 1))) * (nbytes * (txns[t].len + 1));
    upper_wrap = lower_wrap + nbytes * (txns[t].len + 1);
    have = 0;
    txns[t].lines = 0;

    for (int n = 0; n <= txns[t].len; n++) begin
      lower = addr % 64;
      if (is_aligned) upper = lower + nbytes - 1;
      else upper = aligned + nbytes - 1 - (addr / 64) * 64;
      eff = '0;
      for (int b = lower; b <= upper; b++) eff[b] = beats[n].strb[b];

      // Merge only with a beat of the same line
      if (have && cur.line != addr[P_PA-1:6]) begin
        if (cur.mask != 0) begin
          expect_lines[slice_of(cur.line)].push_back(cur);
          txns[t].lines++;
        end
        have = 0;
      end
      if (!have) begin
        cur.line = addr[P_PA-1:6];
        cur.mask = '0;
        cur.data = '0;
        cur.txn = t;
        have = 1;
      end
      for (int b = 0; b < 64; b++) begin
        if (eff[b]) begin
          cur.mask[b] = 1'b1;
          cur.data[b*8+:8] = beats[n].data[b*8+:8];
        end
      end

      if (txns[t].burst != 2'd0) begin
        if (is_aligned) begin
          addr = addr + nbytes;
          if (txns[t].burst == 2'd2 && addr >= upper_wrap) addr = lower_wrap;
        end else begin
          addr = aligned + nbytes;
          is_aligned = 1;
        end
      end
    end
    if (have && cur.mask != 0) begin
      expect_lines[slice_of(cur.line)].push_back(cur);
      txns[t].lines++;
    end
  endtask

  // Create a transaction with its beats and lines
  task automatic add_txn(input bit [3:0] id, input bit [P_PA-1:0] addr, input bit [7:0] len,
                         input bit [2:0] size, input bit [1:0] burst, input bit [7:0] user,
                         input int strobe_kind);
    beat_t beats[$];
    beat_t beat;
    int t;
    t = txn_count++;
    txns[t].id = id;
    txns[t].addr = addr;
    txns[t].len = len;
    txns[t].size = size;
    txns[t].burst = burst;
    txns[t].user = user;
    txns[t].acked = 0;
    txns[t].err = 0;
    txns[t].last_ack_cycle = 0;
    for (int n = 0; n <= len; n++) begin
      for (int k = 0; k < 16; k++) beat.data[k*32+:32] = $urandom;
      case (strobe_kind)
        0: beat.strb = '1;
        1: beat.strb = {$urandom, $urandom} & {$urandom, $urandom};
        2: beat.strb = '0;
        default: beat.strb = ($urandom % 2) ? '1 : {$urandom, $urandom};
      endcase
      beat.last = (n == len);
      beats.push_back(beat);
      w_pending.push_back(beat);
    end
    model_burst(t, beats);
    aw_pending.push_back(t);
    b_order[id].push_back(t);
  endtask

  // Pick a legal random burst
  task automatic add_random_txn(input int strobe_kind);
    bit [P_PA-1:0] addr;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    int nbytes;
    int room;
    size   = $urandom % 7;
    nbytes = 1 << size;
    burst  = $urandom % 3;
    addr   = {$urandom, $urandom};
    if ($urandom % 2) addr[P_PA-1:12] = $urandom % 4;
    case (burst)
      2'd0: len = $urandom % 16;
      2'd2: begin
        len  = (2 << ($urandom % 4)) - 1;
        addr = addr & ~(P_PA'(nbytes) - 1);
      end
      default: begin
        len  = ($urandom % 4 == 0) ? $urandom % 256 : $urandom % 8;
        room = (4096 - (addr % 4096) / nbytes * nbytes) / nbytes;
        if (len + 1 > room) len = room - 1;
      end
    endcase
    add_txn($urandom % id_range, addr, len, size, burst, $urandom, strobe_kind);
  endtask

  // Drop everything in flight
  task automatic clear_model();
    aw_pending.delete();
    w_pending.delete();
    for (int s = 0; s < P_SLICES; s++) begin
      expect_lines[s].delete();
      acks[s].delete();
    end
    for (int i = 0; i < 16; i++) b_order[i].delete();
  endtask

  function automatic bit idle();
    if (aw_pending.size() != 0 || w_pending.size() != 0) return 0;
    for (int s = 0; s < P_SLICES; s++)
    if (expect_lines[s].size() != 0 || acks[s].size() != 0) return 0;
    for (int i = 0; i < 16; i++) if (b_order[i].size() != 0) return 0;
    return 1;
  endfunction

  // Offer the oldest AW and W not yet accepted
  task automatic present_aw();
    int t;
    t = aw_pending[0];
    s_awvalid <= 1'b1;
    s_awid <= txns[t].id;
    s_awaddr <= txns[t].addr;
    s_awlen <= txns[t].len;
    s_awsize <= txns[t].size;
    s_awburst <= txns[t].burst;
    s_awuser <= txns[t].user;
  endtask

  task automatic present_w();
    s_wvalid <= 1'b1;
    s_wdata  <= w_pending[0].data;
    s_wstrb  <= w_pending[0].strb;
    s_wlast  <= w_pending[0].last;
  endtask

  // Step the AXI master and slice models
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // Drive AW
      if (s_awvalid && s_awready) begin
        void'(aw_pending.pop_front());
        last_progress <= cycle;
      end
      outstanding = outstanding + (s_awvalid && s_awready) - (s_bvalid && s_bready);
      if (outstanding > outstanding_max) outstanding_max = outstanding;
      if (outstanding > 32) fail($sformatf("%0d transactions outstanding", outstanding));
      if (!s_awvalid || s_awready) begin
        if (aw_pending.size() != 0 && ($urandom % 100) >= aw_gap_pct) present_aw();
        else s_awvalid <= 1'b0;
      end

      // Drive W
      if (s_wvalid && s_wready) begin
        void'(w_pending.pop_front());
        beats_accepted <= beats_accepted + 1;
        last_progress  <= cycle;
      end
      if (!s_wvalid || s_wready) begin
        if (w_pending.size() != 0 && ($urandom % 100) >= w_gap_pct) present_w();
        else s_wvalid <= 1'b0;
      end

      // Check B order per ID and completion
      if (s_bvalid && s_bready) begin
        last_progress <= cycle;
        if (b_order[s_bid].size() == 0) begin
          fail($sformatf("B for ID %0d with nothing outstanding", s_bid));
        end else begin
          int t;
          t = b_order[s_bid].pop_front();
          b_checked++;
          if (txns[t].acked != txns[t].lines) begin
            fail($sformatf(
                 "B for transaction %0d (ID %0d) after %0d of %0d lines",
                 t,
                 s_bid,
                 txns[t].acked,
                 txns[t].lines
                 ));
          end else if (s_bresp !== (txns[t].err ? 2'b10 : 2'b00)) begin
            fail($sformatf(
                 "transaction %0d: BRESP %0d, expected %0d", t, s_bresp, txns[t].err ? 2 : 0));
          end else begin
            passed++;
            if (txns[t].lines != 0 && cycle - txns[t].last_ack_cycle < b_gap_min)
              b_gap_min = cycle - txns[t].last_ack_cycle;
          end
        end
      end
      s_bready <= ($urandom % 100) >= b_stall_pct;

      // Check line writes and queue their acknowledgments
      for (int s = 0; s < P_SLICES; s++) begin
        if (st_sw_valid[s] && st_sw_ready[s]) begin
          line_t exp;
          ack_t ack;
          bit [511:0] got_data;
          bit [63:0] got_mask;
          bit [LINE_W-1:0] got_line;
          bit ok;
          last_progress <= cycle;
          got_line = st_sw_addr[s*LINE_W+:LINE_W];
          got_data = st_sw_data[s*512+:512];
          got_mask = st_sw_mask[s*64+:64];
          if (expect_lines[s].size() == 0) begin
            fail($sformatf("slice %0d: unexpected line write %h", s, got_line));
          end else begin
            exp = expect_lines[s].pop_front();
            ok  = (got_line == exp.line) && (got_mask == exp.mask);
            for (int b = 0; b < 64; b++)
            if (exp.mask[b] && got_data[b*8+:8] != exp.data[b*8+:8]) ok = 0;
            if (st_sw_pin[s] != txns[exp.txn].user[0] || st_sw_part[s*3+:3] != txns[exp.txn].user[3:1])
              ok = 0;
            if (st_sw_tag[s*TAG_W+TXN_BITS+:TAG_W-TXN_BITS] != tag_hint(txns[exp.txn].user)) begin
              fail($sformatf(
                   "slice %0d: line %h tag hint %h, expected %h from AWUSER %h",
                   s,
                   got_line,
                   st_sw_tag[s*TAG_W+TXN_BITS+:TAG_W-TXN_BITS],
                   tag_hint(
                       txns[exp.txn].user
                   ),
                   txns[exp.txn].user
                   ));
            end else begin
              if (txns[exp.txn].user[4] && txns[exp.txn].user[7:5] < P_CORES) lines_hinted++;
              if (txns[exp.txn].user[4] && txns[exp.txn].user[7:5] >= P_CORES) hints_ignored++;
            end
            if (!ok) begin
              fail($sformatf(
                   "slice %0d: line %h mask %h, expected line %h mask %h (transaction %0d)",
                   s,
                   got_line,
                   got_mask,
                   exp.line,
                   exp.mask,
                   exp.txn
                   ));
            end else begin
              lines_checked++;
              passed++;
            end
            // Return random hint bits, because only the transaction bits may be matched
            ack.tag = st_sw_tag[s*TAG_W+:TAG_W];
            if ($urandom % 2) ack.tag[TAG_W-1:TXN_BITS] = $urandom;
            ack.txn = exp.txn;
            ack.err = ($urandom % 100) < err_pct;
            ack.due = cycle + 1 + ((ack_delay_max > 0) ? $urandom % ack_delay_max : 0);
            acks[s].push_back(ack);
          end
        end
        st_sw_ready[s] <= ($urandom % 100) >= sw_stall_pct;

        // Acknowledge one due line, chosen at random
        tp_sa_valid[s] <= 1'b0;
        tp_sa_err[s]   <= 1'b0;
        if (acks[s].size() != 0) begin
          int pick;
          int due_count;
          due_count = 0;
          for (int k = 0; k < acks[s].size(); k++) if (acks[s][k].due <= cycle) due_count++;
          if (due_count != 0) begin
            pick = $urandom % due_count;
            for (int k = 0; k < acks[s].size(); k++) begin
              if (acks[s][k].due <= cycle) begin
                if (pick == 0) begin
                  tp_sa_valid[s] <= 1'b1;
                  tp_sa_tag[s*TAG_W+:TAG_W] <= acks[s][k].tag;
                  tp_sa_err[s] <= acks[s][k].err;
                  txns[acks[s][k].txn].acked++;
                  txns[acks[s][k].txn].last_ack_cycle = cycle;
                  if (acks[s][k].err) txns[acks[s][k].txn].err = 1;
                  acks[s].delete(k);
                  break;
                end
                pick--;
              end
            end
          end
        end
      end
    end
  end

  // Stop a hung run with a failure instead of waiting forever
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES || (rst_n && !idle() && cycle - last_progress > 3 * WATCHDOG)) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_isl_stash: FAIL, no progress at cycle %0d", cycle);
    end
  end

  // Wait for every B
  task automatic drain(input string phase);
    int start;
    start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("%s: no progress for %0d cycles", phase, WATCHDOG));
        clear_model();
        return;
      end
    end
    repeat (10) @(posedge clk);
    $display(
        "tb_isl_stash: %s done at cycle %0d (%0d cycles), %0d lines and %0d B checked, %0d failed",
        phase, cycle, cycle - start, lines_checked, b_checked, failed);
  endtask

  task automatic set_knobs(input int aw_gap, input int w_gap, input int b_stall, input int sw_stall,
                           input int ack_delay, input int err);
    aw_gap_pct = aw_gap;
    w_gap_pct = w_gap;
    b_stall_pct = b_stall;
    sw_stall_pct = sw_stall;
    ack_delay_max = ack_delay;
    err_pct = err;
    id_range = 16;
  endtask

  task automatic apply_reset();
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    rst_n = 1'b0;
    outstanding = 0;
    clear_model();
  endtask

  // Send every burst type, size and wrap length
  task automatic directed_phase();
    bit [P_PA-1:0] base;
    base = 40'h12_3456_7000;
    for (int size = 0; size <= 6; size++) begin
      add_txn(1, base + 64 * size, 0, size, 2'd1, 8'h01, 0);
      add_txn(2, base + 512 + 64 * size + 3, 5, size, 2'd1, 8'h0E, 1);
      add_txn(3, base + 1024 + 64 * size + 5, 3, size, 2'd0, 8'hF5, 1);
      add_txn(4, base + 2048 + (64 << size) * 0 + 32 * size, 7, size, 2'd0, 8'h02, 3);
      for (int w = 0; w < 4; w++) begin
        int beats;
        beats = 2 << w;
        add_txn(5 + w, (base + 3072 + 17 * (1 << size)) & ~(P_PA'(1 << size) - 1), beats - 1, size,
                2'd2, 8'h03, (w == 3) ? 1 : 0);
      end
    end
    add_txn(9, base + 64, 15, 3'd6, 2'd1, 8'h01, 0);
    add_txn(9, base + 4096 - 64 * 4, 3, 3'd6, 2'd1, 8'h01, 0);
    add_txn(10, base + 128, 255, 3'd2, 2'd1, 8'h00, 0);
    add_txn(11, base + 200, 3, 3'd6, 2'd1, 8'h00, 2);
    add_txn(12, base + 256, 15, 3'd6, 2'd0, 8'h01, 1);
    add_txn(13, base + 20, 63, 3'd0, 2'd1, 8'h01, 3);
  endtask

  // Send every core number with and without the L2 stash hint, one line and four lines each
  task automatic hint_phase();
    bit [P_PA-1:0] base;
    bit [7:0] user;
    base = 40'h21_0000_0000;
    for (int core = 0; core < 8; core++) begin
      for (int l2 = 0; l2 < 2; l2++) begin
        user = {3'(core), 1'(l2), 3'((core + l2) % 8), 1'(core % 2)};
        add_txn(core, base + 4096 * (2 * core + l2), 0, 3'd6, 2'd1, user, 0);
        add_txn(core + 8, base + 4096 * (2 * core + l2) + 256, 3, 3'd6, 2'd1, user, 1);
      end
    end
  endtask

  // Send sizes above 64 bytes and the reserved burst type, which AXI forbids
  task automatic illegal_phase();
    bit [P_PA-1:0] base;
    base = 40'h12_3456_9000;
    add_txn(14, base + 1024 + 192, 1, 3'd7, 2'd2, 8'h01, 0);
    add_txn(14, base + 2048 + 64, 3, 3'd7, 2'd2, 8'h01, 1);
    add_txn(15, base + 512, 2, 3'd7, 2'd1, 8'h01, 0);
    add_txn(15, base + 768, 2, 3'd6, 2'd3, 8'h01, 0);
  endtask

  // Measure the sustained beat rate
  task automatic throughput_phase(input int len, input int bursts, output real rate);
    int first;
    int beats0;
    set_knobs(0, 0, 0, 0, 8, 0);
    beats0 = beats_accepted;
    for (int i = 0; i < bursts; i++) begin
      add_txn(i % 16, 40'h40_0000_0000 + 64 * (len + 1) * i, len, 3'd6, 2'd1, 8'h01, 0);
    end
    @(posedge clk);
    while (beats_accepted == beats0) @(posedge clk);
    first  = cycle;
    beats0 = beats_accepted;
    while (w_pending.size() != 0 && cycle - last_progress < WATCHDOG) @(posedge clk);
    rate = real'(beats_accepted - beats0) / real'(cycle - first);
    drain("throughput");
  endtask

  int  seed;
  real rate_long;
  real rate_short;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = -1;
    cycle = 0;
    last_progress = 0;
    passed = 0;
    failed = 0;
    lines_checked = 0;
    lines_hinted = 0;
    hints_ignored = 0;
    b_checked = 0;
    beats_accepted = 0;
    outstanding = 0;
    outstanding_max = 0;
    b_gap_min = 1000;
    txn_count = 0;
    s_awvalid = 1'b0;
    s_awid = '0;
    s_awaddr = '0;
    s_awlen = '0;
    s_awsize = '0;
    s_awburst = '0;
    s_awuser = '0;
    s_wvalid = 1'b0;
    s_wdata = '0;
    s_wstrb = '0;
    s_wlast = 1'b0;
    s_bready = 1'b0;
    st_sw_ready = '0;
    tp_sa_valid = '0;
    tp_sa_tag = '0;
    tp_sa_err = '0;
    set_knobs(0, 0, 0, 0, 4, 0);

    // Give reset a falling edge, so flops from a random start state see it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    if (seed < 0) $display("tb_isl_stash: seed from the simulator");
    else $display("tb_isl_stash: seed %0d", seed);

    // Run directed bursts, quiet then stalled
    directed_phase();
    drain("directed");
    set_knobs(30, 30, 40, 40, 30, 0);
    directed_phase();
    drain("directed with backpressure");

    // Run the L2 stash hint for every core number
    set_knobs(0, 0, 0, 0, 4, 0);
    lines_hinted  = 0;
    hints_ignored = 0;
    hint_phase();
    drain("L2 stash hints");
    $display("tb_isl_stash: %0d lines carried the L2 stash hint, %0d hints ignored (%0d cores)",
             lines_hinted, hints_ignored, P_CORES);
    if (lines_hinted != 5 * P_CORES)
      fail($sformatf("%0d hinted lines, expected %0d", lines_hinted, 5 * P_CORES));
    if (hints_ignored != 5 * (8 - P_CORES))
      fail($sformatf("%0d ignored hints, expected %0d", hints_ignored, 5 * (8 - P_CORES)));

    // Turn off the master's legality check while the forbidden bursts run
    $assertoff(0, dut.u_isl_stash_sva.a_aw_legal);
    illegal_phase();
    drain("sizes above 64 bytes and the reserved burst");
    $asserton(0, dut.u_isl_stash_sva.a_aw_legal);

    // Run random bursts with mixed IDs and refusals
    set_knobs(20, 20, 30, 30, 40, 5);
    for (int i = 0; i < 600; i++) begin
      add_random_txn($urandom % 4);
      while (aw_pending.size() > 6) @(posedge clk);
    end
    drain("random");

    // Chain many transactions on two IDs
    set_knobs(10, 10, 30, 30, 80, 5);
    id_range = 2;
    for (int i = 0; i < 200; i++) begin
      add_random_txn($urandom % 4);
      while (aw_pending.size() > 6) @(posedge clk);
    end
    drain("two IDs");

    // Stall every channel hard
    set_knobs(30, 10, 70, 90, 60, 10);
    for (int i = 0; i < 200; i++) begin
      add_random_txn($urandom % 4);
      while (aw_pending.size() > 6) @(posedge clk);
    end
    drain("heavy backpressure");

    // Block every slice for a while
    set_knobs(0, 0, 0, 100, 10, 0);
    for (int i = 0; i < 40; i++) add_random_txn(0);
    repeat (300) @(posedge clk);
    if (!(s_wvalid && !s_wready)) fail("W not stalled while every slice refuses");
    if (dut.swq_full == '0) fail("no slice queue full while every slice refuses");
    last_progress = cycle;
    set_knobs(0, 0, 0, 20, 10, 0);
    drain("slices blocked");

    // Refuse every line
    set_knobs(0, 0, 0, 0, 10, 100);
    for (int i = 0; i < 20; i++) add_random_txn(0);
    drain("refused lines");

    // Fill all 32 transaction entries
    set_knobs(0, 0, 0, 0, 300, 0);
    outstanding_max = 0;
    for (int i = 0; i < 100; i++)
    add_txn(i % 16, 40'h50_0000_0000 + 64 * i, 0, 3'd6, 2'd1, 8'h01, 0);
    drain("outstanding limit");
    $display("tb_isl_stash: at most %0d transactions outstanding", outstanding_max);
    if (outstanding_max != 32)
      fail($sformatf("outstanding limit reached %0d, expected 32", outstanding_max));

    // Measure full-line and single-beat rates
    throughput_phase(15, 64, rate_long);
    $display(
        "tb_isl_stash: sustained rate %0.3f beats per cycle with 16-beat bursts (%0.1f GB/s at 575 MHz)",
        rate_long, rate_long * 64.0 * 0.575);
    throughput_phase(0, 512, rate_short);
    $display(
        "tb_isl_stash: sustained rate %0.3f beats per cycle with 1-beat bursts (%0.1f GB/s at 575 MHz)",
        rate_short, rate_short * 64.0 * 0.575);
    if (rate_long < 0.95)
      fail($sformatf("sustained rate %0.3f below 0.95 beats per cycle", rate_long));
    if (rate_short < 0.95)
      fail($sformatf("single-beat rate %0.3f below 0.95 beats per cycle", rate_short));

    // Reset in mid-burst and access at once
    for (int r = 0; r < 3; r++) begin
      set_knobs(10, 10, 20, 20, 20, 0);
      add_txn(3, 40'h33_0000_0000 + 4096 * r, 15, 3'd6, 2'd1, 8'h01, 0);
      for (int i = 0; i < 20; i++) add_random_txn(0);
      wait (s_wvalid && s_wready && !s_wlast);
      @(negedge clk);
      apply_reset();
      $display("tb_isl_stash: reset in mid-burst at cycle %0d", cycle);
      add_txn(7, 40'h77_0000_0040 + 4096 * r, 3, 3'd6, 2'd1, 8'h01, 0);
      add_txn(7, 40'h77_0000_0100 + 4096 * r, 0, 3'd4, 2'd1, 8'h01, 1);
      set_knobs(0, 0, 0, 0, 4, 0);
      repeat (3) @(posedge clk);

      // Offer both channels during reset
      present_aw();
      present_w();
      @(negedge clk);
      rst_n = 1'b1;
      drain("access after reset");
    end

    $display("tb_isl_stash: B accepted %0d cycles after the last line acknowledgment at best",
             b_gap_min);
    $display(
        "tb_isl_stash: %0d transactions, %0d lines (%0d with the L2 stash hint), %0d B checked",
        txn_count, lines_checked, lines_hinted, b_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_stash: FAIL");
    $display("tb_isl_stash: PASS");
    $finish;
  end

endmodule
