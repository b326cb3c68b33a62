// Window and maintenance tests

  localparam bit [31:0] ALL_PAGES = 32'((64'd1 << (P_PA - 12)) - 1);

  function automatic addr_t page_first(bit [31:0] page);
    return addr_t'(page) << 6;
  endfunction

  function automatic addr_t page_last(bit [31:0] page);
    return (addr_t'(page) << 6) + 63;
  endfunction

  function automatic bit [31:0] page_of(addr_t line);
    return 32'(line >> 6);
  endfunction

  function automatic int tracked_in(addr_t lo, addr_t hi);
    return ref_model.copies_in(lo, hi, ST_S) + ref_model.copies_in(lo, hi, ST_E) +
        ref_model.copies_in(lo, hi, ST_M);
  endfunction

  // First line of a page range homed by a slice
  function automatic addr_t line_of_slice(bit [31:0] page, int slice, int n);
    int found;
    found = 0;
    for (addr_t l = page_first(page); l <= page_last(page); l++)
    if (slice_of(l) == slice) begin
      if (found == n) return l;
      found++;
    end
    return page_first(page);
  endfunction

  // Start a maintenance operation
  task automatic mnt_start(int op, bit by_range, int slice, int set, int way, bit [31:0] base,
                           bit [31:0] limit, output bit err);
    bit e;
    if (by_range) begin
      apb_write(REG_MNT_BASE, base, e);
      apb_write(REG_MNT_LIMIT, limit, e);
    end else begin
      apb_write(REG_MNT_SET, {12'h0, 4'(way), 5'h0, 11'(set)}, e);
    end
    apb_write(REG_MNT_CTRL, {22'h0, 2'(slice), 3'h0, by_range, 3'(op), 1'b1}, err);
  endtask

  // Wait until MNT_STATUS.BUSY clears
  task automatic mnt_wait(int limit, output int unsigned took);
    bit [31:0] v;
    bit e;
    longint unsigned t0;
    t0 = cycle;
    do begin
      tick(10);
      apb_read(REG_MNT_STATUS, v, e);
    end while (v[MNT_ST_BUSY] && cycle - t0 < limit);
    took = int'(cycle - t0);
    check(!v[MNT_ST_BUSY], $sformatf("maintenance still busy after %0d cycles", took));
  endtask

  // Run one operation to its end, then check and clear DONE and ERROR
  task automatic mnt_run(int op, bit by_range, int slice, int set, int way, bit [31:0] base,
                         bit [31:0] limit, string what, input int limit_cycles = 400000,
                         input bit want_error = 0);
    bit err;
    bit [31:0] v;
    int unsigned took;
    mnt_start(op, by_range, slice, set, way, base, limit, err);
    check(!err, $sformatf("%s refused", what));
    if (err) return;
    mnt_wait(limit_cycles, took);
    $display("[%0d] %s done in %0d cycles", cycle, what, took);
    apb_read(REG_MNT_STATUS, v, err);
    check(v[MNT_ST_DONE] && v[MNT_ST_ERROR] == want_error, $sformatf(
          "%s: MNT_STATUS reads %h at the end", what, v));
    apb_write(REG_MNT_STATUS, 32'h6, err);
    apb_read(REG_MNT_STATUS, v, err);
    check(v[2:1] == 0, $sformatf("MNT_STATUS reads %h after DONE and ERROR were cleared", v));
  endtask

  // Recall and clean all of memory, then compare memory with the model
  task automatic final_memory_check();
    int wrong;
    int held;
    wait_quiet();
    $display("[%0d] range RECALL and CLEAN of all memory", cycle);
    mnt_run(MNT_RECALL, 1, 0, 0, 0, 0, ALL_PAGES, "range RECALL of all memory");
    mnt_run(MNT_CLEAN, 1, 0, 0, 0, 0, ALL_PAGES, "range CLEAN of all memory");
    wait_quiet();

    // Let the last memory writes land
    tick(300);
    held = tracked_in(0, '1) + ref_model.copies_in(0, '1, ST_RO);
    check(held == 0, $sformatf("%0d private copies survive a RECALL of all memory", held));
    wrong = ref_model.compare_memory();
    $display("[%0d] memory against the model: %0d of %0d lines differ", cycle, wrong,
             ref_model.rec.num());
    check(wrong == 0, "memory differs from the model after RECALL and CLEAN");
  endtask

  // Commit one partition mask
  task automatic set_part_mask(int p, bit [15:0] mask);
    bit err;
    apb_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, mask}, err);
    apb_write(REG_COMMIT, 32'h1, err);
    check(!err, $sformatf("commit of partition mask %0d = %h refused", p, mask));
    tick(20);
  endtask

  // True when some slice shows a state for window w
  task automatic win_any(int w, bit [1:0] state, output bit any, output bit [31:0] v);
    bit e;
    apb_read(REG_WIN_STATE, v, e);
    any = 0;
    for (int sl = 0; sl < P_SLICES; sl++) if (v[sl*4+w*2+:2] == state) any = 1;
  endtask

  // Check what a window leaves behind in the private caches
  function automatic void check_open_clean(bit [31:0] base, bit [31:0] limit, string what);
    int n;
    n = tracked_in(page_first(base), page_last(limit));
    check(n == 0, $sformatf("%s: %0d tracked copies in an open window", what, n));
  endfunction

  function automatic void check_closed_clean(bit [31:0] base, bit [31:0] limit, string what);
    int n;
    n = ref_model.copies_in(page_first(base), page_last(limit), ST_RO);
    check(n == 0, $sformatf("%s: %0d RO copies survive CLOSED", what, n));
  endfunction

  // Misses, snoops and tracked grants in flight to the range when it starts opening
  task automatic test_win_open_busy();
    l2_done_t d;
    bit err;
    int unsigned took;
    bit [31:0] page;
    addr_t x[8];
    longint unsigned last_done;
    int busy_cores[5] = '{1, 2, 4, 5, 6};
    page = 32'h3200;
    for (int i = 0; i < 8; i++) x[i] = page_first(page) + addr_t'(3 * i);

    // Owned, shared and absent lines
    l2_op(0, REQ_READ_UNIQUE, x[0], d);
    l2_op(0, CMD_STORE, x[0], d);
    l2_op(2, REQ_READ_SHARED, x[2], d);
    l2_op(3, REQ_READ_SHARED, x[2], d);
    l2_op(7, REQ_READ_UNIQUE, x[7], d);

    // Slow memory and slow snoop answers and CompAcks keep everything open
    mem_lat_min = 300;
    mem_lat_max = 300;
    l2_srsp_min = 200;
    l2_srsp_delay = 0;
    range_recall_first = 0;
    $display("[%0d] five requests in flight to page %h, then the window opens", cycle, page);
    l2_req(1, REQ_READ_SHARED, x[0]);
    l2_req(4, REQ_READ_UNIQUE, x[4]);
    l2_req(5, REQ_READ_SHARED, x[5], 1);
    l2_req(2, REQ_CLEAN_UNIQUE, x[2]);
    l2_req(6, REQ_READ_UNIQUE, x[7]);
    tick(30);
    set_window(0, page, page, 1, err);
    check(!err, "commit opening a window refused");
    // A request still waiting for its snoops when OPENING starts may be served under the
    // window rules instead, so RO and refused writes are accepted there
    last_done = 0;
    foreach (busy_cores[i]) begin
      int c;
      c = busy_cores[i];
      l2_wait(c, d, 5000);
      $display("[%0d] core %0d: response %0d grant %0d", cycle, c, d.rsp, d.gnt);
      if (d.rsp == RSP_ERROR) begin
        check(d.op != REQ_READ_SHARED, $sformatf("ReadShared of core %0d refused", c));
      end else begin
        check(d.rsp == RSP_DATA || d.rsp == RSP_GRANT, $sformatf(
              "request of core %0d issued before opening answered %0d", c, d.rsp));
        check(d.gnt != GNT_RO || d.op == REQ_READ_SHARED, $sformatf(
              "unique request of core %0d granted RO", c));
        if ((d.gnt == GNT_S || d.gnt == GNT_E) && d.done > last_done) last_done = d.done;
      end
    end
    mem_lat_min = 20;
    mem_lat_max = 80;
    wait_window(0, WIN_OPEN, 20000, took);
    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    $display("[%0d] window open %0d cycles after the last grant, recall sent at %0d", cycle,
             cycle - last_done, range_recall_first);
    check(range_recall_first > last_done + 200, $sformatf(
          "range recall at %0d, before the CompAck of a tracked grant given at %0d",
          range_recall_first,
          last_done
          ));
    check_open_clean(page, page, "opening with requests in flight");

    // The range is read-only now
    for (int i = 0; i < 8; i++) begin
      l2_op(i, REQ_READ_SHARED, x[i], d);
      expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared after opening");
    end
    l2_op(4, REQ_READ_UNIQUE, x[3], d);
    expect_rsp(d, RSP_ERROR, GNT_NONE, "ReadUnique after opening");
    set_window(0, page, page, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page, "after closing");
    flush_all();
  endtask

  // Stale presence bits between the range recall and OPEN
  task automatic test_win_stale();
    l2_done_t d;
    bit err;
    bit any;
    bit [31:0] v;
    int unsigned took;
    int unsigned acks0;
    int unsigned snoops0;
    int unsigned opening;
    longint unsigned t0;
    bit [31:0] page;
    addr_t x[$];
    page = 32'h3300;
    for (int i = 0; i < 48; i++) x.push_back(page_first(page) + addr_t'(i));

    // Two sharers of most lines, an owner of some
    foreach (x[i]) begin
      if (i % 4 == 3) begin
        l2_op(i % C, REQ_READ_UNIQUE, x[i], d);
        l2_op(i % C, CMD_STORE, x[i], d);
      end else begin
        l2_op(i % C, REQ_READ_SHARED, x[i], d);
        l2_op((i + 3) % C, REQ_READ_SHARED, x[i], d);
      end
    end

    // Open and wait for every range recall acknowledgment
    acks0 = range_acks_sent;
    set_window(0, page, page, 1, err);
    check(!err, "commit opening a window refused");
    t0 = cycle;
    while (range_acks_sent < acks0 + C * P_SLICES && cycle - t0 < 20000) tick();
    check(range_acks_sent >= acks0 + C * P_SLICES, "range recall not acknowledged by every core");

    // Give the last acknowledgment time to reach its slice
    tick(20);
    snoops0 = snp_seen[SNP_SHARED] + snp_seen[SNP_INV];

    // Read every line from a core that never held it
    foreach (x[i]) l2_req((i + 5) % C, REQ_READ_SHARED, x[i], i % 2);
    win_any(0, WIN_OPENING, any, v);
    opening = any;
    foreach (x[i]) begin
      l2_wait((i + 5) % C, d, 5000);
      expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared after the range recall");
    end
    $display("[%0d] reads after the recall done, window states %h (%0s)", cycle, v,
             opening ? "still OPENING" : "already OPEN");
    check(snp_seen[SNP_SHARED] + snp_seen[SNP_INV] == snoops0, $sformatf(
          "%0d line snoops sent for stale presence bits",
          snp_seen[SNP_SHARED] + snp_seen[SNP_INV] - snoops0
          ));
    wait_window(0, WIN_OPEN, 20000, took);
    check_open_clean(page, page, "stale presence");
    set_window(0, page, page, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page, "after closing");
    flush_all();
  endtask

  // One slice has work open in the range while the other could recall at once
  task automatic test_window_two_slices();
    l2_done_t d;
    bit err;
    bit any;
    bit [31:0] v;
    int unsigned took;
    bit [31:0] page;
    addr_t a;
    addr_t b;
    addr_t u;
    longint unsigned cu_done;
    longint unsigned ru_done;
    if (P_SLICES < 2) begin
      fail("needs two slices");
      return;
    end
    page = 32'h3400;
    a = line_of_slice(page, 0, 0);
    u = line_of_slice(page, 0, 1);
    b = line_of_slice(page, 1, 0);
    $display("[%0d] slice 0 lines %h %h busy, slice 1 line %h idle", cycle, a, u, b);
    l2_op(0, REQ_READ_SHARED, a, d);
    l2_op(1, REQ_READ_SHARED, a, d);
    l2_op(2, REQ_READ_SHARED, b, d);

    // CleanUnique whose SnpInv is answered late, and a ReadUnique miss with slice 0's memory paused
    l2_srsp_min = 400;
    l2_srsp_delay = 0;
    mem_pause[0] = 1;
    range_recall_first = 0;
    l2_req(0, REQ_CLEAN_UNIQUE, a);
    l2_req(3, REQ_READ_UNIQUE, u);
    tick(30);
    set_window(0, page, page, 1, err);
    check(!err, "commit opening a window refused");

    // No slice may report OPEN, or any core see a recall, while slice 0 is held
    repeat (10) begin
      tick(20);
      win_any(0, WIN_OPEN, any, v);
      check(!any, $sformatf("a slice reports OPEN while slice 0 still has work (states %h)", v));
    end
    mem_pause[0] = 0;
    // The CleanUnique may be refused if it is still waiting for its snoop when OPENING starts
    l2_wait(0, d, 5000);
    $display("[%0d] CleanUnique answered %0d grant %0d", cycle, d.rsp, d.gnt);
    check(d.rsp == RSP_ERROR || (d.rsp == RSP_GRANT && d.gnt == GNT_E), $sformatf(
          "CleanUnique accepted before opening: response %0d grant %0d", d.rsp, d.gnt));
    cu_done = (d.rsp == RSP_ERROR) ? 0 : d.done;
    l2_wait(3, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique accepted before opening");
    ru_done = d.done;
    wait_window(0, WIN_OPEN, 20000, took);
    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    $display("[%0d] CleanUnique done at %0d, ReadUnique at %0d, first range recall at %0d", cycle,
             cu_done, ru_done, range_recall_first);
    check(range_recall_first > cu_done && range_recall_first > ru_done,
          "a range recall reached a core before slice 0 had finished its wait");
    check_open_clean(page, page, "two slices");
    l2_op(4, REQ_READ_SHARED, a, d);
    expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared of slice 0 line after opening");
    l2_op(4, REQ_READ_SHARED, b, d);
    expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared of slice 1 line after opening");
    set_window(0, page, page, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page, "after closing");
    flush_all();
  endtask

  // Merged ReadShared misses in an open window, then closing and a ReadUnique
  task automatic test_win_close_merge();
    l2_done_t d;
    bit err;
    int unsigned took;
    bit [31:0] page;
    page = 32'h3500;
    set_window(1, page, page + 1, 1, err);
    check(!err, "commit opening window 1 refused");
    wait_window(1, WIN_OPEN, 20000, took);
    mem_lat_min = 200;
    mem_lat_max = 200;
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      x = page_first(page) + addr_t'(11 * i + 1);
      $display("[%0d] five ReadShared misses on line %h", cycle, x);
      for (int c = 0; c < 5; c++) l2_req(c, REQ_READ_SHARED, x, c == 4 ? 1 : 0);
      for (int c = 0; c < 5; c++) begin
        l2_wait(c, d, 5000);
        expect_rsp(d, RSP_DATA, GNT_RO, "merged ReadShared in an open window");
      end
      check(tracked_in(x, x) == 0, "tracked copy after merged misses in an open window");
    end
    mem_lat_min = 20;
    mem_lat_max = 80;
    set_window(1, page, page + 1, 0, err);
    check(!err, "commit closing window 1 refused");
    wait_window(1, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page + 1, "merged reads");
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      x = page_first(page) + addr_t'(11 * i + 1);
      l2_op(6, REQ_READ_UNIQUE, x, d);
      expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique after closing");
      l2_op(6, CMD_STORE, x, d);
      l2_op(i, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, GNT_S, "ReadShared of a line stored after closing");
    end
    flush_all();
  endtask

  // A window closing with a read to it in flight
  task automatic test_win_close_read();
    l2_done_t d;
    bit err;
    bit any;
    bit [31:0] v;
    int unsigned took;
    bit [31:0] page;
    addr_t x;
    addr_t y;
    longint unsigned t0;
    page = 32'h3600;
    x = page_first(page) + 9;
    y = page_first(page) + 20;
    l2_op(2, REQ_READ_SHARED, y, d);
    l2_op(2, REQ_EVICT, y, d);
    set_window(0, page, page, 1, err);
    wait_window(0, WIN_OPEN, 20000, took);

    // RO miss in flight, then the close, with slow range acknowledgments
    mem_lat_min   = 400;
    mem_lat_max   = 400;
    l2_srsp_min   = 800;
    l2_srsp_delay = 0;
    l2_req(0, REQ_READ_SHARED, x);
    tick(20);
    $display("[%0d] closing with a ReadShared miss of %h in flight", cycle, x);
    set_window(0, page, page, 0, err);
    check(!err, "commit closing a window refused");
    t0 = cycle;
    do win_any(0, WIN_CLOSING, any, v); while (!any && cycle - t0 < 2000);
    check(any, $sformatf("window never seen CLOSING (states %h)", v));
    l2_req(1, REQ_READ_SHARED, x);
    l2_req(3, REQ_READ_UNIQUE, y);
    l2_wait(0, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_RO, "ReadShared served before closing");
    l2_wait(1, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared served in CLOSING");
    l2_wait(3, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique that waited for CLOSED");
    check(ref_model.state_of(0, x) == ST_I, "RO grant marked by SnpRangeInv was kept");
    mem_lat_min   = 20;
    mem_lat_max   = 80;
    l2_srsp_min   = 0;
    l2_srsp_delay = 4;
    wait_window(0, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page, "read in flight");
    l2_op(3, CMD_STORE, y, d);
    l2_op(5, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique after closing");
    l2_op(5, CMD_STORE, x, d);
    l2_op(6, REQ_READ_SHARED, x, d);
    l2_op(6, REQ_READ_SHARED, y, d);
    flush_all();
  endtask

  // An RO miss whose fill is held in memory until its window is CLOSED keeps its GNT_RO, and the
  // L2 uses it once because SnpRangeInv marked the read
  task automatic test_win_close_late_ro();
    l2_done_t d;
    bit err;
    int unsigned took;
    bit [31:0] page;
    addr_t x;
    int unsigned slice;
    page = 32'h3680;
    x = page_first(page) + 5;
    slice = slice_of(x);
    set_window(0, page, page, 1, err);
    check(!err, "commit opening a window refused");
    wait_window(0, WIN_OPEN, 20000, took);

    // Hold the fill of an RO miss, then close the window around it
    mem_pause[slice] = 1;
    l2_req(0, REQ_READ_SHARED, x);
    tick(50);
    $display("[%0d] closing with the fill of RO miss %h held in memory", cycle, x);
    set_window(0, page, page, 0, err);
    check(!err, "commit closing a window refused");
    wait_window(0, WIN_CLOSED, 20000, took);
    check(l2_done_q[0].size() == 0, "RO miss answered while its fill was held");
    $display("[%0d] window CLOSED, releasing the fill", cycle);
    mem_pause[slice] = 0;
    l2_wait(0, d, 5000);
    expect_rsp(d, RSP_DATA, GNT_RO, "RO miss answered after CLOSED");
    check(ref_model.state_of(0, x) == ST_I, "RO grant after CLOSED was kept");
    check_closed_clean(page, page, "late RO grant");

    // The line is tracked again
    l2_op(5, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique after the late RO grant");
    l2_op(5, CMD_STORE, x, d);
    l2_op(6, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_S, "ReadShared of the owned line");
    flush_all();
  endtask

  // Make one line clean, LLC dirty, owned, shared or pinned
  localparam int K_CLEAN = 0;
  localparam int K_DIRTY = 1;
  localparam int K_OWNED = 2;
  localparam int K_SHARED = 3;
  localparam int K_PINNED = 4;

  task automatic make_kind(int kind, addr_t x);
    l2_done_t d;
    isl_stash_txn t;
    case (kind)
      K_CLEAN: begin
        l2_op(0, REQ_READ_SHARED, x, d, 0, 1);
        l2_op(0, REQ_EVICT, x, d);
      end
      K_DIRTY: begin
        l2_op(0, REQ_READ_UNIQUE, x, d, 0, 1);
        l2_op(0, CMD_STORE, x, d);
        l2_op(0, REQ_WRITE_BACK, x, d);
        expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack making a line LLC dirty");
      end
      K_OWNED: begin
        l2_op(0, REQ_READ_UNIQUE, x, d, 0, 1);
        l2_op(0, CMD_STORE, x, d);
      end
      K_SHARED: begin
        l2_op(0, REQ_READ_SHARED, x, d, 0, 1);
        l2_op(1, REQ_READ_SHARED, x, d);
        expect_rsp(d, RSP_DATA, GNT_S, "second sharer");
      end
      default: begin
        t = full_stash(x, 1, 2, 1);
        stash_q.push_back(t);
        wait_stash(t);
        stash_busy.delete(x);
      end
    endcase
  endtask

  // Range and set-way CLEAN, RECALL and INVALIDATE on each kind of line
  task automatic test_mnt_ops();
    int unsigned took;
    string kinds[5] = '{"clean", "dirty", "owned", "shared", "pinned"};
    string ops[4] = '{"", "CLEAN", "RECALL", "INVALIDATE"};
    int k;
    bit err;
    bit [31:0] v;

    // Starts that must be refused
    apb_write(REG_MNT_CTRL, {22'h0, 2'd0, 3'h0, 1'b1, 3'd0, 1'b1}, err);
    check(err, "MNT_CTRL START with OP 0 not refused");
    apb_write(REG_MNT_CTRL, {22'h0, 2'd0, 3'h0, 1'b1, 3'(MNT_WIN_SWEEP), 1'b1}, err);
    check(err, "MNT_CTRL START with OP 4 not refused");
    if (P_SLICES < 4) begin
      apb_write(REG_MNT_CTRL, {22'h0, 2'(P_SLICES), 3'h0, 1'b0, 3'(MNT_CLEAN), 1'b1}, err);
      check(err, "set-way START naming a missing slice not refused");
    end
    mnt_start(MNT_CLEAN, 1, 0, 0, 0, 0, ALL_PAGES, err);
    check(!err, "range CLEAN refused");
    apb_write(REG_MNT_CTRL, {22'h0, 2'd0, 3'h0, 1'b1, 3'(MNT_RECALL), 1'b1}, err);
    check(err, "MNT_CTRL START while BUSY not refused");
    apb_write(REG_COMMIT, 32'h1, err);
    check(err, "COMMIT while BUSY not refused");
    mnt_wait(100000, took);
    apb_read(REG_MNT_STATUS, v, err);
    check(v[MNT_ST_DONE] && !v[MNT_ST_ERROR], $sformatf("MNT_STATUS reads %h after a CLEAN", v));
    apb_write(REG_MNT_STATUS, 32'h6, err);

    configure(16'hFFFF, 16'h8000);
    k = 0;
    for (int op = MNT_CLEAN; op <= MNT_INVALIDATE; op++) begin
      for (int kind = K_CLEAN; kind <= K_PINNED; kind++) begin
        for (int by_range = 0; by_range < 2; by_range++) begin
          l2_done_t d;
          addr_t x;
          line_t mem_before;
          int sl;
          int way;
          int reads;
          sl  = k % P_SLICES;
          way = (kind == K_PINNED) ? 15 : k % 15;
          x   = line_in_set((k * (P_SETS / 32) + 5) % P_SETS, sl, 0);
          $display("[%0d] %s %s of a %s line %h (slice %0d, way %0d)", cycle,
                   by_range ? "range" : "set-way", ops[op], kinds[kind], x, sl, way);
          if (!by_range && kind != K_PINNED) set_part_mask(1, 16'(1 << way));
          make_kind(kind, x);
          wait_quiet();
          mem_before = ref_model.from_memory(x);
          if (by_range) mnt_run(op, 1, 0, 0, 0, page_of(x), page_of(x), "range operation");
          else mnt_run(op, 0, sl, (k * (P_SETS / 32) + 5) % P_SETS, way, 0, 0, "set-way operation");
          wait_quiet();
          tick(200);

          // Private copies
          if (op == MNT_CLEAN) begin
            check(ref_model.state_of(0, x
                  ) == (kind == K_OWNED ? ST_M : kind == K_SHARED ? ST_S : ST_I) &&
                      ref_model.state_of(
                  1, x) == (kind == K_SHARED ? ST_S : ST_I), "CLEAN changed a private copy");
          end else begin
            check(ref_model.state_of(0, x) == ST_I && ref_model.state_of(1, x) == ST_I, $sformatf(
                  "%s left a private copy", ops[op]));
          end

          // Memory
          if (op == MNT_RECALL || (op == MNT_CLEAN && (kind == K_OWNED || kind == K_CLEAN
                                                       || kind == K_SHARED)))
            check(ref_model.from_memory(x) == mem_before, $sformatf(
                  "%s wrote a %s line to memory", ops[op], kinds[kind]));
          else
            check(ref_model.from_memory(x) == ref_model.cur(x), $sformatf(
                  "%s left memory stale for a %s line", ops[op], kinds[kind]));

          // Kept or dropped
          reads = mem_reads[sl];
          l2_op(2, REQ_READ_SHARED, x, d);
          expect_rsp(d, RSP_DATA, -1, "read after the operation");
          check((mem_reads[sl] != reads) == (op == MNT_INVALIDATE), $sformatf(
                "%s of a %s line: %0d memory reads on the next read",
                ops[op],
                kinds[kind],
                mem_reads[sl] - reads
                ));
          l2_op(2, REQ_EVICT, x, d);
          k++;
        end
      end
    end
    configure(16'hFFFF, 16'h0000);
    flush_all();
    final_memory_check();
  endtask

  // Range INVALIDATE of a set whose every way is dirty while core traffic holds writeback entries
  task automatic test_mnt_dirty_set();
    l2_done_t d;
    addr_t x[$];
    int reads;
    int unsigned took;
    bit err;
    for (int n = 0; n < P_WAYS; n++) x.push_back(line_in_set(77, 0, n));
    $display("[%0d] stashing %0d lines into every way of set 77 of slice 0", cycle, x.size());
    foreach (x[i]) stash_q.push_back(full_stash(x[i], 1, i % 16, 0));
    wait_quiet();
    stash_busy.delete();

    // Dirty evictions from crowded sets with slow memory writes
    make_pools(64, 4);
    mem_ready_pct = 15;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(2000);
    $display("[%0d] range INVALIDATE of pages %h..%h under traffic", cycle, page_of(x[0]), page_of(
             x[x.size()-1]));
    mnt_start(MNT_INVALIDATE, 1, 0, 0, 0, page_of(x[0]), page_of(x[x.size()-1]), err);
    check(!err, "range INVALIDATE refused");
    mnt_wait(200000, took);
    $display("MEASURE range INVALIDATE of a fully dirty set under load: %0d cycles", took);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    mem_ready_pct = 80;
    wait_quiet();
    tick(300);
    foreach (x[i])
      check(ref_model.from_memory(x[i]) == ref_model.cur(x[i]), $sformatf(
            "stashed line %h lost by the INVALIDATE", x[i]));
    reads = mem_reads[0];
    foreach (x[i]) begin
      l2_op(i % C, REQ_READ_SHARED, x[i], d);
      l2_op(i % C, REQ_EVICT, x[i], d);
    end
    check(mem_reads[0] - reads == x.size(), $sformatf(
          "%0d of %0d invalidated lines read from memory", mem_reads[0] - reads, x.size()));
    final_memory_check();
  endtask

  // Set-way CLEAN leaves a way whose tag failed parity unusable, INVALIDATE returns it to use
  task automatic test_mnt_parity();
`ifndef ISL_TB_SELFTEST
    l2_done_t d;
    bit err;
    addr_t x;
    addr_t y;
    isl_tb_inject_pkg::isl_ram_probe ram;
    int unsigned index;
    int off;
    int way;
    way = 6;
    // Take lines with tags unlikely to appear anywhere else in the tag array
    x   = err_line(91, 0);
    y   = err_line(91, 0);
    configure(16'hFFFF, 16'h0000);
    set_part_mask(1, 16'(1 << way));
    make_kind(K_DIRTY, x);
    off = find_tag(x, ram, index);
    check(off >= 0, $sformatf("tag of line %h not found", x));
    if (off < 0) return;
    $display("[%0d] tag of dirty line %h in way %0d of set 91 fails parity", cycle, x, way);
    ram.flip(index, off);

    // The only candidate of partition 1 is unusable, and CLEAN does not change that
    l2_op(1, REQ_READ_SHARED, y, d, 0, 1);
    expect_rsp(d, RSP_ERROR, GNT_NONE, "miss whose only candidate way failed parity");
    mnt_run(MNT_CLEAN, 0, 0, 91, way, 0, 0, "set-way CLEAN of the failed way", 100000, 1);
    l2_op(1, REQ_READ_SHARED, y, d, 0, 1);
    expect_rsp(d, RSP_ERROR, GNT_NONE, "miss after a CLEAN of the failed way");
    mnt_run(MNT_INVALIDATE, 0, 0, 91, way, 0, 0, "set-way INVALIDATE of the failed way");
    l2_op(1, REQ_READ_SHARED, y, d, 0, 1);
    expect_rsp(d, RSP_DATA, -1, "miss into the way returned to use");
    l2_op(1, REQ_EVICT, y, d);

    // The dirty data behind the failed tag is lost, so the model restarts that line
    ref_model.rec.delete(x);
    configure(16'hFFFF, 16'h0000);
    apb_write(REG_ERR_STATUS, 32'h3F, err);
`else
    fail("needs the RAM probes of the block");
`endif
  endtask

  // Software that reconfigures under random traffic: masks, pinned ways, both windows and
  // maintenance operations, one at a time
  bit [31:0] rw_base[2] = '{32'h1000, 32'h1003};
  bit [31:0] rw_limit[2] = '{32'h1001, 32'h1004};
  bit rw_open[2];
  bit rw_running;

  task automatic reconfig_software();
    bit err;
    int unsigned took;
    int unsigned counts[5];
    rw_running = 1;
    while (stash_gen_on) begin
      int what;
      tick(300 + rnd(700));
      if (!stash_gen_on) break;
      mnt_wait(100000, took);
      what = rnd(5);
      counts[what]++;
      case (what)
        0: begin
          bit [15:0] pinned;
          if (pf_churn && rnd(4) == 0) pf_random_refusal();
          pinned = 16'(rng.next()) & 16'hF000;
          for (int p = 0; p < PARTS; p++) begin
            bit [15:0] mask;
            mask = 16'(rng.next());
            if ((mask & ~pinned) == 0) mask = mask | 16'h0001;
            apb_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, mask}, err);
          end
          apb_write(REG_SHADOW_PINNED, {16'h0, pinned}, err);
          if (pf_churn) pf_random_shadow();
          apb_write(REG_COMMIT, 32'h1, err);
          check(!err, "commit of masks under traffic refused");
          if (pf_churn) pf_try_settle();
        end
        1, 2: begin
          int w;
          w = what - 1;
          rw_open[w] = !rw_open[w];
          $display("[%0d] %s window %0d", cycle, rw_open[w] ? "opening" : "closing", w);
          set_window(w, rw_base[w], rw_limit[w], rw_open[w], err);
          check(!err, "commit of a window under traffic refused");
          wait_window(w, rw_open[w] ? WIN_OPEN : WIN_CLOSED, 30000, took);
          if (rw_open[w]) check_open_clean(rw_base[w], rw_limit[w], "random opening");
          else check_closed_clean(rw_base[w], rw_limit[w], "random closing");
        end
        3: begin
          addr_t l;
          int op;
          l  = all_lines[rnd(all_lines.size())];
          op = MNT_CLEAN + rnd(3);
          mnt_run(op, 1, 0, 0, 0, page_of(l), page_of(l) + rnd(2), "random range operation",
                  100000);
        end
        default: begin
          mnt_run(MNT_CLEAN + rnd(3), 0, rnd(P_SLICES), rnd(P_SETS), rnd(P_WAYS), 0, 0,
                  "random set-way operation", 100000);
        end
      endcase
    end
    $display("[%0d] %0d mask commits, %0d window changes, %0d range and %0d set-way operations",
             cycle, counts[0], counts[1] + counts[2], counts[3], counts[4]);
    rw_running = 0;
  endtask

  task automatic test_win_random();
    bit err;
    int unsigned took;
    hint_start(25);
    make_pools(64, 4);
    mem_ready_pct = 70;
    stash_ready_pct = 80;
    stash_w_gap_pct = 20;
    l2_wdat_delay = 12;
    l2_credit_delay = 20;
    rw_open = '{0, 0};
    rw_running = 1;
    pf_traffic_start(2, 25, '{32'h1000, 32'h1001, 32'h1003, 32'h2000});
    stash_gen_on = 1;
    fork
      stash_generator();
      reconfig_software();
    join_none
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    for (int unsigned t = 0; t < run_cycles; t += 1000) begin
      tick(1000);
      $display("[%0d] random traffic: %0d requests done, %0d stashes done, %0d checks passed",
               cycle, l2_completed, stash_done_count, pass_count);
    end
    stash_gen_on = 0;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;

    // Wait for the software to finish its last step, then close what is open
    tick(2);
    while (rw_running) tick();
    wait_quiet();
    mnt_wait(100000, took);
    for (int w = 0; w < 2; w++)
      if (rw_open[w]) begin
        set_window(w, rw_base[w], rw_limit[w], 0, err);
        wait_window(w, WIN_CLOSED, 30000, took);
        check_closed_clean(rw_base[w], rw_limit[w], "final closing");
        rw_open[w] = 0;
      end
    pf_traffic_stop("random traffic with windows");
    hint_check("random traffic with windows");
    final_memory_check();
  endtask

  // Reset in mid-opening and in mid-sweep, then an access on every port at once
  task automatic reset_and_access(string where);
    bit [31:0] v;
    bit err;
    isl_stash_txn t;
    l2_done_t d;
    $display("[%0d] reset asserted %s", cycle, where);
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
    tick(8);
    ref_model.reset_from_memory();
    t = full_stash(ro_pool[5], 1, 7, 0);
    stash_q.push_back(t);
    l2_req(1, REQ_READ_SHARED, ro_pool[6]);
    rst_n = 1'b1;
    apb_read(REG_WIN_STATE, v, err);
    check(!err && v == 0, $sformatf("WIN_STATE reads %h after reset", v));
    apb_read(REG_MNT_STATUS, v, err);
    check(!err && v == 0, $sformatf("MNT_STATUS reads %h after reset", v));
    apb_read(REG_WIN_EN, v, err);
    check(!err && v == 0, $sformatf("WIN_EN reads %h after reset", v));
    wait_stash(t);
    stash_busy.delete();
    l2_wait(1, d);
    expect_rsp(d, RSP_DATA, -1, "first request after reset");
    l2_op(1, REQ_EVICT, ro_pool[6], d);
  endtask

  task automatic test_win_reset();
    bit err;
    bit any;
    bit [31:0] v;
    int unsigned took;
    int unsigned acks0;
    longint unsigned t0;
    bit [31:0] page;
    page = 32'h1000;
    make_pools(64, 2);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(3000);

    // Reset while the window is opening
    set_window(0, page, page + 1, 1, err);
    check(!err, "commit opening a window refused");
    t0 = cycle;
    do win_any(0, WIN_OPENING, any, v); while (!any && cycle - t0 < 500);
    check(any, $sformatf("window never seen OPENING (states %h)", v));
    reset_and_access("in mid-opening");
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(2000);

    // Reset between the recall and OPEN, during the sweep
    acks0 = range_acks_sent;
    set_window(0, page, page + 1, 1, err);
    check(!err, "commit opening a window refused");
    t0 = cycle;
    while (range_acks_sent < acks0 + C * P_SLICES && cycle - t0 < 20000) tick();
    win_any(0, WIN_OPENING, any, v);
    check(any, $sformatf("window already OPEN after its recall, no sweep to reset (%h)", v));
    reset_and_access("in mid-sweep of an opening");
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(2000);

    // Reset during a range maintenance sweep
    mnt_start(MNT_CLEAN, 1, 0, 0, 0, 0, ALL_PAGES, err);
    check(!err, "range CLEAN refused");
    tick(100);
    apb_read(REG_MNT_STATUS, v, err);
    check(v[MNT_ST_BUSY], "range CLEAN of all memory finished within 100 cycles");
    reset_and_access("in mid-sweep of a range CLEAN");

    // Everything still works
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    set_window(0, page, page + 1, 1, err);
    check(!err, "commit opening a window after reset refused");
    wait_window(0, WIN_OPEN, 20000, took);
    tick(1000);
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    wait_quiet();
    set_window(0, page, page + 1, 0, err);
    wait_window(0, WIN_CLOSED, 20000, took);
    check_closed_clean(page, page + 1, "after the resets");
    final_memory_check();
  endtask

  // Opening a four-way window over every slice under 60% read load
  task automatic test_perf_window();
    l2_done_t d;
    bit err;
    bit [31:0] v;
    bit [31:0] base;
    bit [31:0] limit;
    int unsigned lines;
    int unsigned window_lines;
    longint unsigned t0;
    longint unsigned steady_reads;
    longint unsigned steady_cycles;
    longint unsigned open_reads;
    longint unsigned open_cycles;
    longint unsigned done0;
    int unsigned took;
    int unsigned pct;
    bit done;
    longint unsigned last_print;
    int unsigned last_reads;
    int unsigned last_wb;
    int unsigned open_now;
    int unsigned credits_now;

    // The window covers four lines of every set of every slice
    window_lines = 4 * P_SETS * P_SLICES;
    base = 32'h8000;
    limit = base + 32'(window_lines / 64) - 1;
    $display("[%0d] window of %0d lines, pages %h..%h", cycle, window_lines, base, limit);

    // Reads of first-touch lines placed by stash outside the window
    lines = (2 * run_cycles + 12000) * 3 / 20 * C;
    lines = (lines + 15) / 16 * 16;
    core_pool.delete();
    ro_pool.delete();
    for (int unsigned i = 0; i < lines; i++) ro_pool.push_back(addr_t'(64'h1000000 + i));
    $display("[%0d] placing %0d read lines by stash", cycle, lines);
    for (int unsigned i = 0; i < lines / 16; i++)
      stash_q.push_back(full_stash(ro_pool[i*16], 16, i % 16, 0));
    wait_quiet(800000);
    stash_busy.delete();

    // Every window line cached and held by one core, one in four modified
    $display("[%0d] caching the window lines in the cores", cycle);
    for (int unsigned i = 0; i < window_lines; i++)
      l2_req(i % C, (i / C) % 4 == 1 ? REQ_READ_UNIQUE : REQ_READ_SHARED, page_first(base) + i);
    wait_quiet(800000);
    for (int unsigned i = 0; i < window_lines; i++)
      if ((i / C) % 4 == 1) l2_req(i % C, CMD_STORE, page_first(base) + i);
    l2_cap = 1 << 20;
    wait_quiet(800000);
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    check(tracked_in(page_first(base), page_last(limit)) == window_lines,
          "window lines not all held by the cores");

    // Steady read load at 60% of slice bandwidth, 0.15 reads per core per cycle
    l2_ro_pct = 100;
    l2_read_evict = 1;
    l2_no_evict = 1;
    l2_private = 1;
    l2_req_gap = 0;
    l2_rate = 15;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 1;
    tick(500);
    done0 = lat_read.size();
    t0 = cycle;
    tick(run_cycles);
    steady_reads = lat_read.size() - done0;
    steady_cycles = cycle - t0;

    // Open and count reads until every slice reports OPEN
    done0 = lat_read.size();
    set_window(0, base, limit, 1, err);
    check(!err, "commit opening the window refused");
    t0 = cycle;
    last_print = cycle;
    last_reads = lat_read.size();
    last_wb = rsp_seen[RSP_WRITE_GO] + rsp_seen[RSP_WRITE_STALE];
    do begin
      bit e;
      tick(10);
      apb_read(REG_WIN_STATE, v, e);
      done = 1;
      for (int sl = 0; sl < P_SLICES; sl++) if (v[sl*4+:2] != WIN_OPEN) done = 0;

      // Report the opening as it goes
      if (cycle - last_print >= 500 || done) begin
        longint unsigned lat_sum;
        int unsigned n;
        n = lat_read.size() - last_reads;
        lat_sum = 0;
        for (int unsigned i = last_reads; i < lat_read.size(); i++) lat_sum += lat_read[i];
        open_now = 0;
        credits_now = 0;
        for (int c = 0; c < C; c++) begin
          open_now += l2_open[c];
          credits_now += l2_credits[c];
        end
        $display("[%0d] opening: states %h, %0d reads (mean %0d cycles), %0d WriteBacks, %s",
                 cycle, v[15:0], n, n ? lat_sum / n : 0,
                 rsp_seen[RSP_WRITE_GO] + rsp_seen[RSP_WRITE_STALE] - last_wb,
                 $sformatf("%0d range acks, %0d requests open and %0d credits held over the cores",
                           range_acks_sent, open_now, credits_now));
        last_print = cycle;
        last_reads = lat_read.size();
        last_wb = rsp_seen[RSP_WRITE_GO] + rsp_seen[RSP_WRITE_STALE];
      end
    end while (!done && cycle - t0 < 40000);
    open_cycles = cycle - t0;
    open_reads  = lat_read.size() - done0;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    wait_quiet();
    check(done, $sformatf("window not OPEN on every slice after %0d cycles (%h)", open_cycles, v));
    check_open_clean(base, limit, "four-way window");
    pct = int'((open_reads * steady_cycles * 100) / (steady_reads * open_cycles + 1));
    $display("[%0d] steady: %0d reads in %0d cycles; opening: %0d reads in %0d cycles", cycle,
             steady_reads, steady_cycles, open_reads, open_cycles);
    $display("[%0d] steady load %0d%% of slice bandwidth", cycle,
             (steady_reads * 2 * 100) / (steady_cycles * P_SLICES));
    $display("MEASURE four-way window opening on every slice: %0d cycles  target <= 10000  %s",
             open_cycles, open_cycles <= 10000 ? "met" : "MISSED");
    $display("MEASURE read throughput during the opening: %0d%% of steady  target >= 70%%  %s",
             pct, pct >= 70 ? "met" : "MISSED");
    check(open_cycles <= 10000, $sformatf("window opening took %0d cycles", open_cycles));
    check(pct >= 70, $sformatf("read throughput during the opening %0d%% of steady", pct));
    l2_read_evict = 0;
    l2_no_evict = 0;
    l2_private = 0;
    l2_rate = 20;
    l2_ro_pct = 20;
    l2_req_gap = 2;
    l2_cap = 48;
  endtask

  `ISL_TEST("win_open_busy", test_win_open_busy())
  `ISL_TEST("win_stale", test_win_stale())
  `ISL_TEST("window_two_slices", test_window_two_slices())
  `ISL_TEST("win_close_merge", test_win_close_merge())
  `ISL_TEST("win_close_read", test_win_close_read())
  `ISL_TEST("win_close_late_ro", test_win_close_late_ro())
  `ISL_TEST("mnt_ops", test_mnt_ops())
  `ISL_TEST("mnt_dirty_set", test_mnt_dirty_set())
  `ISL_TEST("mnt_parity", test_mnt_parity())
  `ISL_TEST("win_random", test_win_random())
  `ISL_TEST("win_reset", test_win_reset())
  `ISL_TEST("perf_window", test_perf_window())
