// Error injection, log and counter tests

`ifndef ISL_TB_SELFTEST

  import isl_tb_inject_pkg::*;

  typedef struct {
    isl_ram_probe ram;
    int unsigned  index;
  } data_loc_t;

  // Bit offset of each 64-bit data word inside a data RAM word, learnt from the first line found
  int unsigned data_offs[8];
  bit data_offs_known;
  bit err_used[addr_t];

  // Line in a chosen set and slice with a random tag, never handed out twice
  function automatic addr_t err_line(int unsigned set, int unsigned slice);
    addr_t line;
    int unsigned tag_bits;
    tag_bits = tb_line_w - tb_set_w;
    forever begin
      line = ((addr_t'(rng.next()) & ((addr_t'(1) << tag_bits) - 1)) << tb_set_w) | addr_t'(set);
      if ((line >> tb_set_w) >= 4096 && !err_used.exists(line) && slice_of(line) == slice) break;
    end
    err_used[line] = 1;
    return line;
  endfunction

  function automatic int unsigned line_hi(addr_t line);
    return int'((line >> 32) & 64'hF);
  endfunction

  // Probe of one RAM of one slice, found by the words of its instance path
  function automatic isl_ram_probe slice_ram(int unsigned slice, string inst, int unsigned bank);
    isl_ram_probe found[$];
    string words[$];
    words.push_back($sformatf("g_slice[%0d].", slice));
    words.push_back($sformatf("bank[%0d].%s.", bank, inst));
    find_probes(words, found);
    if (found.size() != 1) begin
      fail($sformatf(
           "%0d RAM probes match %s of slice %0d bank %0d", found.size(), inst, slice, bank));
      return null;
    end
    return found[0];
  endfunction

  function automatic bit word_holds(ram_word_t w, line_t value);
    for (int k = 0; k < 8; k++) if (w[data_offs[k]+:64] != value[k*64+:64]) return 0;
    return 1;
  endfunction

  // Learn where the data words sit from a word that holds the line
  function automatic bit learn_offsets(ram_word_t w, int unsigned width, line_t value);
    int unsigned offs[8];
    for (int k = 0; k < 8; k++) begin
      bit seen;
      seen = 0;
      for (int unsigned off = 0; off + 64 <= width && !seen; off++) begin
        if (w[off+:64] == value[k*64+:64]) begin
          offs[k] = off;
          seen = 1;
        end
      end
      if (!seen) return 0;
    end
    data_offs = offs;
    data_offs_known = 1;
    $display("[%0d] data words of a line sit at bits %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
             offs[0], offs[1], offs[2], offs[3], offs[4], offs[5], offs[6], offs[7]);
    return 1;
  endfunction

  // Find the data RAM word that holds a line with the given value
  function automatic bit find_line_data(addr_t line, line_t value, output data_loc_t loc);
    isl_ram_probe ram;
    ram = slice_ram(slice_of(line), "u_ram", set_of(line) % 4);
    loc.ram = ram;
    loc.index = 0;
    if (ram == null) return 0;
    for (int unsigned idx = 0; idx < ram.depth; idx++) begin
      ram_word_t w;
      w = ram.peek(idx);
      if (!data_offs_known) begin
        if (learn_offsets(w, ram.width, value)) begin
          loc.index = idx;
          return 1;
        end
      end else if (word_holds(w, value)) begin
        loc.index = idx;
        return 1;
      end
    end
    return 0;
  endfunction

  // APB helpers
  task automatic reg_read(bit [11:0] a, output bit [31:0] d);
    bit err;
    apb_read(a, d, err);
    check(!err, $sformatf("APB read of %h refused", a));
  endtask

  task automatic reg_write(bit [11:0] a, bit [31:0] d);
    bit err;
    apb_write(a, d, err);
    check(!err, $sformatf("APB write of %h to %h refused", d, a));
  endtask

  task automatic clear_errors();
    bit [31:0] st;
    reg_write(REG_ERR_STATUS, 32'h3F);
    tick(4);
    reg_read(REG_ERR_STATUS, st);
    check(st[5:0] == 0, $sformatf("ERR_STATUS reads %h after clearing every bit", st));
    check(irq === 1'b0, "irq stays up after every status bit was cleared");
  endtask

  // Check one error log against the event expected first
  task automatic check_log(string what, bit [11:0] info_reg, bit [11:0] addr_reg, addr_t line,
                           bit overflow, int count = -1);
    bit [31:0] info;
    bit [31:0] a;
    reg_read(info_reg, info);
    reg_read(addr_reg, a);
    check(info[31], $sformatf("%s log not valid (reads %h)", what, info));
    check(info[30] == overflow, $sformatf(
          "%s log overflow %0d, expected %0d", what, info[30], overflow));
    check(info[21:20] == 2'(slice_of(line)), $sformatf(
          "%s log slice %0d, expected %0d", what, info[21:20], slice_of(line)));
    check(info[19:16] == 4'(line_hi(line)), $sformatf(
          "%s log LINE_HI %h for line %h", what, info[19:16], line));
    check(a == 32'(line), $sformatf("%s log address %h, expected %h", what, a, 32'(line)));
    if (count >= 0)
      check(info[15:0] == 16'(count), $sformatf(
            "%s count %0d, expected %0d", what, info[15:0], count));
  endtask

  task automatic expect_status(bit [5:0] want, string what);
    bit [31:0] st;
    reg_read(REG_ERR_STATUS, st);
    check(st[5:0] == want, $sformatf("%s: ERR_STATUS %h, expected %h", what, st[5:0], want));
  endtask

  // Bring a line into the cache clean and held by no core
  task automatic install_clean(addr_t x, int c, int part = 0);
    l2_done_t d;
    l2_req(c, REQ_READ_SHARED, x, rnd(2), part);
    l2_wait(c, d);
    expect_rsp(d, RSP_DATA, -1, $sformatf("read installing line %h", x));
    l2_req(c, REQ_EVICT, x, 0, part);
    l2_wait(c, d);
  endtask

  // Bring a line into the cache dirty and held by no core
  task automatic install_dirty(addr_t x, int c, int part = 0);
    l2_done_t d;
    l2_req(c, REQ_READ_UNIQUE, x, rnd(2), part);
    l2_wait(c, d);
    expect_rsp(d, RSP_DATA, GNT_E, $sformatf("ReadUnique of line %h", x));
    l2_op(c, CMD_STORE, x, d);
    l2_req(c, REQ_WRITE_BACK, x, 0, part);
    l2_wait(c, d);
    expect_rsp(d, RSP_WRITE_GO, -1, $sformatf("WriteBack of line %h", x));
    tick(20);
  endtask

  // Flip bits of one data word of a resident line
  task automatic inject_data(addr_t x, int word, int bit_a, int bit_b, output data_loc_t loc,
                             output bit ok);
    ok = find_line_data(x, ref_model.cur(x), loc);
    check(ok, $sformatf("line %h not found in the data array", x));
    if (!ok) return;
    loc.ram.flip(loc.index, data_offs[word] + bit_a);
    if (bit_b >= 0) loc.ram.flip(loc.index, data_offs[word] + bit_b);
  endtask

  // Single-bit errors: correction, scrub, log, count, overflow, re-arm and enable
  task automatic test_err_ecc_corr();
    l2_done_t d;
    bit [31:0] v;
    addr_t first;
    addr_t x;
    data_loc_t loc;
    bit ok;
    clear_errors();
    for (int i = 0; i < 8; i++) begin
      int c;
      int word;
      int b;
      c = i % C;
      x = err_line(500 + i, i % P_SLICES);
      if (i == 0) first = x;
      install_clean(x, c);
      word = rnd(8);
      b = rnd(64);
      inject_data(x, word, b, -1, loc, ok);
      if (!ok) continue;
      $display("[%0d] single-bit error in word %0d bit %0d of line %h", cycle, word, b, x);
      l2_op((c + 1) % C, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "read of a line with a single-bit error");
      check(d.psn == 2'b00, $sformatf("corrected line %h returned poisoned (%b)", x, d.psn));
      check(d.data == ref_model.cur(x), $sformatf("line %h not corrected", x));
      l2_op((c + 1) % C, REQ_EVICT, x, d);
      tick(20);
      check(word_holds(loc.ram.peek(loc.index), ref_model.cur(x)), $sformatf(
            "line %h not scrubbed in the data array", x));
      expect_status(6'h01, "after a corrected read");
      check(irq === 1'b1, "no interrupt after a corrected error");
      check_log("corrected", REG_ERR_CORR_COUNT, REG_ERR_CORR_ADDR, first, i != 0, i + 1);

      // Read the scrubbed line again
      l2_op((c + 2) % C, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, -1, "read of a scrubbed line");
      l2_op((c + 2) % C, REQ_EVICT, x, d);
      tick(10);
      reg_read(REG_ERR_CORR_COUNT, v);
      check(v[15:0] == 16'(i + 1), $sformatf("count rose to %0d reading a scrubbed line", v[15:0]));
    end

    $display("[%0d] clearing CORR re-arms the log and clears the count", cycle);
    reg_write(REG_ERR_STATUS, 32'h1 << ERR_CORR);
    tick(4);
    expect_status(6'h00, "after clearing CORR");
    check(irq === 1'b0, "irq stays up after CORR was cleared");
    reg_read(REG_ERR_CORR_COUNT, v);
    check(v[15:0] == 0 && !v[30] && !v[31], $sformatf(
          "ERR_CORR_COUNT reads %h after CORR was cleared", v));

    $display("[%0d] corrected error with its interrupt disabled", cycle);
    reg_write(REG_ERR_ENABLE, 32'h3F & ~(32'h1 << ERR_CORR));
    x = err_line(520, 0);
    install_clean(x, 3);
    inject_data(x, 5, 17, -1, loc, ok);
    l2_op(4, REQ_READ_SHARED, x, d);
    l2_op(4, REQ_EVICT, x, d);
    tick(10);
    expect_status(6'h01, "corrected error while disabled");
    check(irq === 1'b0, "irq raised for a disabled status bit");
    check_log("re-armed corrected", REG_ERR_CORR_COUNT, REG_ERR_CORR_ADDR, x, 0, 1);
    reg_write(REG_ERR_ENABLE, 32'h3F);
    tick(3);
    check(irq === 1'b1, "irq not raised when the status bit was enabled");
    clear_errors();

    // Two slices correct a read in the same cycle when the reads leave together
    for (int i = 0; i < 3 && P_SLICES > 1; i++) begin
      addr_t lines[2];
      l2_done_t got[2];
      int first;
      for (int k = 0; k < 2; k++) begin
        lines[k] = err_line(530 + i, (k + i) % P_SLICES);
        install_clean(lines[k], k);
        inject_data(lines[k], rnd(8), rnd(64), -1, loc, ok);
      end
      $display("[%0d] corrected reads of %h (slice %0d) and %h (slice %0d) sent together", cycle,
               lines[0], slice_of(lines[0]), lines[1], slice_of(lines[1]));
      l2_req(2, REQ_READ_SHARED, lines[0], 0);
      l2_req(3, REQ_READ_SHARED, lines[1], 0);
      l2_wait(2, got[0]);
      l2_wait(3, got[1]);
      tick(10);

      // With the first beats in one cycle the lowest slice is logged, otherwise the earlier one
      if (got[0].first == got[1].first) first = slice_of(lines[0]) < slice_of(lines[1]) ? 0 : 1;
      else first = got[0].first < got[1].first ? 0 : 1;
      $display("[%0d] first beats at cycles %0d and %0d", cycle, got[0].first, got[1].first);
      check_log("corrected, two slices", REG_ERR_CORR_COUNT, REG_ERR_CORR_ADDR, lines[first], 1, 2);
      for (int k = 0; k < 2; k++) l2_op(2 + k, REQ_EVICT, lines[k], d);
      clear_errors();
    end

    // A clear that meets an event leaves the status bit and the log agreeing
    for (int offset = 10; offset < 20; offset++) begin
      bit [31:0] st;
      x = err_line(540 + offset, offset % P_SLICES);
      install_clean(x, 6);
      inject_data(x, rnd(8), rnd(64), -1, loc, ok);
      l2_req(7, REQ_READ_SHARED, x, 0);
      tick(offset);
      reg_write(REG_ERR_STATUS, 32'h1 << ERR_CORR);
      l2_wait(7, d);
      l2_op(7, REQ_EVICT, x, d);
      tick(10);
      reg_read(REG_ERR_STATUS, st);
      reg_read(REG_ERR_CORR_COUNT, v);
      $display("[%0d] clear %0d cycles after the read: CORR %0d, count %0d, valid %0d", cycle,
               offset, st[ERR_CORR], v[15:0], v[31]);
      check(st[ERR_CORR] == v[31] && (st[ERR_CORR] ? v[15:0] == 1 : v[15:0] == 0), $sformatf(
            "status %h and log %h disagree after a clear met an event", st, v));
      clear_errors();
    end

    // A dirty victim with a single-bit error reaches memory corrected
    begin
      bit [15:0] masks[8];
      int unsigned writes;
      foreach (masks[p]) masks[p] = 16'hFFFF;
      masks[1] = 16'h0008;
      commit_masks(masks, 16'h0000);
      x = err_line(536, 1 % P_SLICES);
      install_dirty(x, 4, 1);
      inject_data(x, rnd(8), rnd(64), -1, loc, ok);
      writes = mem_line_writes.exists(x) ? mem_line_writes[x] : 0;
      $display("[%0d] dirty line %h with a single-bit error is evicted", cycle, x);
      install_clean(err_line(set_of(x), slice_of(x)), 5, 1);
      wait_quiet();
      tick(50);
      check((mem_line_writes.exists(x) ? mem_line_writes[x] : 0) == writes + 1, $sformatf(
            "dirty victim %h not written to memory once", x));
      check(ref_model.from_memory(x) == ref_model.cur(x) && !mem_read_psn(x * 2) && !mem_read_psn(
            x * 2 + 1), $sformatf("victim %h reached memory uncorrected", x));
      expect_status(6'h01, "after a corrected victim read");
      check_log("corrected victim", REG_ERR_CORR_COUNT, REG_ERR_CORR_ADDR, x, 0, 1);
      foreach (masks[p]) masks[p] = 16'hFFFF;
      commit_masks(masks, 16'h0000);
      clear_errors();
    end
  endtask

  // Double-bit errors: poison on the bad beat, log, overflow, and the poisoned write to memory
  task automatic test_err_ecc_uncorr();
    l2_done_t d;
    addr_t first;
    int first_word;
    addr_t dirty[$];
    int dirty_beat[$];
    data_loc_t loc;
    bit ok;
    bit [15:0] masks[8];
    clear_errors();

    // Partition 1 has one way, so one more miss of it evicts a line it placed
    foreach (masks[p]) masks[p] = 16'hFFFF;
    masks[1] = 16'h0002;
    commit_masks(masks, 16'h0000);
    for (int i = 0; i < 6; i++) begin
      addr_t x;
      int c;
      int word;
      int beat;
      int b1;
      int b2;
      c = i % C;
      x = err_line(540 + i, i % P_SLICES);
      if (i == 0) first = x;
      if (i % 2) install_dirty(x, c, 1);
      else install_clean(x, c);
      word = rnd(8);
      beat = word / 4;
      b1   = rnd(64);
      b2   = (b1 + 1 + rnd(63)) % 64;
      inject_data(x, word, b1, b2, loc, ok);
      if (!ok) continue;
      if (i == 0) first_word = word;
      $display("[%0d] double-bit error in word %0d (beat %0d) of %s line %h", cycle, word, beat,
               i % 2 ? "dirty" : "clean", x);
      ref_model.poison_beat(x, beat);
      l2_op((c + 1) % C, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "read of a line with a double-bit error");
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "poison %b on line %h, expected beat %0d only", d.psn, x, beat));
      l2_op((c + 1) % C, REQ_EVICT, x, d);
      tick(10);
      expect_status(6'h02, "after an uncorrectable read");
      check(irq === 1'b1, "no interrupt after an uncorrectable error");
      check_log("uncorrectable", REG_ERR_UNCORR_INFO, REG_ERR_UNCORR_ADDR, first, i != 0);
      begin
        bit [31:0] v;
        reg_read(REG_ERR_UNCORR_INFO, v);
        check(v[26:24] == 3'd1 && v[7:0] == 8'(1 << first_word), $sformatf(
              "uncorrectable log reads %h, expected KIND 1 and word %0d", v, first_word));
      end

      // The line stays poisoned
      l2_op((c + 2) % C, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "second read of a poisoned line");
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "second read of line %h poison %b, expected beat %0d only", x, d.psn, beat));
      l2_op((c + 2) % C, REQ_EVICT, x, d);
      if (i % 2) begin
        dirty.push_back(x);
        dirty_beat.push_back(beat);
      end
    end

    // Evict the dirty poisoned lines by filling their sets
    foreach (dirty[i]) begin
      addr_t x;
      int unsigned writes;
      x = dirty[i];
      writes = mem_line_writes.exists(x) ? mem_line_writes[x] : 0;
      $display("[%0d] evicting poisoned dirty line %h", cycle, x);
      install_clean(err_line(set_of(x), slice_of(x)), i % C, 1);
      wait_quiet();
      tick(50);
      check((mem_line_writes.exists(x) ? mem_line_writes[x] : 0) == writes + 1, $sformatf(
            "poisoned dirty line %h not written to memory once", x));
      check(mem_read_psn(x * 2 + dirty_beat[i]) && !mem_read_psn(x * 2 + (dirty_beat[i] ^ 1)),
            $sformatf("memory poison of line %h wrong for bad beat %0d", x, dirty_beat[i]));
    end
    clear_errors();

    // Fill the poisoned lines back with the bad beat last; RUSER poison is installed, not logged
    foreach (dirty[i]) begin
      addr_t x;
      int beat;
      int unsigned reads;
      x = dirty[i];
      beat = dirty_beat[i];
      reads = mem_reads[slice_of(x)];
      $display("[%0d] fill of line %h with RUSER poison on its late beat %0d", cycle, x, beat);
      l2_op(i % C, REQ_READ_SHARED, x, d, beat ^ 1);
      expect_rsp(d, RSP_DATA, -1, "fill of a line poisoned in memory");
      check(mem_reads[slice_of(x)] == reads + 1, $sformatf("line %h was not filled from memory", x
            ));
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "fill of line %h poison %b, expected beat %0d only", x, d.psn, beat));
      l2_op(i % C, REQ_EVICT, x, d);
      l2_op((i + 1) % C, REQ_READ_SHARED, x, d, beat);
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "hit on line %h poison %b, expected beat %0d only", x, d.psn, beat));
      l2_op((i + 1) % C, REQ_EVICT, x, d);
    end
    tick(10);
    expect_status(6'h00, "after fills with RUSER poison");
    foreach (masks[p]) masks[p] = 16'hFFFF;
    commit_masks(masks, 16'h0000);
    clear_errors();
  endtask

  // Watch one data RAM word: when it went back to the old value and when it left it
  bit dr8_watch_on;
  longint unsigned dr8_scrub_at;
  longint unsigned dr8_new_at;
  longint unsigned dr8_wdat_at;

  // Note when the word is rewritten with the old data and with new data, and the owner's WDAT
  task automatic dr8_watch(data_loc_t loc, line_t old, int owner);
    ram_word_t first;
    first = loc.ram.peek(loc.index);
    dr8_scrub_at = 0;
    dr8_new_at = 0;
    dr8_wdat_at = 0;
    while (dr8_watch_on) begin
      ram_word_t w;
      tick();
      w = loc.ram.peek(loc.index);
      if (dr8_scrub_at == 0 && word_holds(w, old)) dr8_scrub_at = cycle;
      if (dr8_new_at == 0 && w != first && !word_holds(w, old)) dr8_new_at = cycle;
      if (dr8_wdat_at == 0 && isl_llc_tb.wdat_valid[owner] === 1'b1) dr8_wdat_at = cycle;
    end
  endtask

  // A corrected read queues a scrub; a newer write of the line must survive it (DR8)
  task automatic test_err_dr8();
    l2_done_t d;
    int gaps[6] = '{0, 2, 4, 7, 10, 14};
    int unsigned in_flight;
    bit [31:0] v;
    in_flight = 0;
    clear_errors();
    for (int kind = 0; kind < 4; kind++) begin
      foreach (gaps[g]) begin
        addr_t x;
        data_loc_t loc;
        bit ok;
        int a;
        int b;
        isl_stash_txn t;
        a = (kind + g) % C;
        b = (kind + g + 3) % C;
        x = err_line(560 + kind * 8 + g, (kind + g) % P_SLICES);
        install_clean(x, b);
        clear_errors();
        inject_data(x, rnd(8), rnd(64), -1, loc, ok);
        if (!ok) continue;
        dr8_watch_on = 1;
        t = null;
        fork
          dr8_watch(loc, ref_model.cur(x), a);
        join_none
        case (kind)
          0, 1: begin
            $display("[%0d] %s stash of %h, then a read %0d cycles later", cycle,
                     kind == 0 ? "full" : "partial", x, 2 * gaps[g]);
            t = (kind == 0) ? full_stash(x, 1, g, 0) : partial_stash(x, g);
            stash_q.push_back(t);
            tick(2 * gaps[g]);
            l2_req(a, REQ_READ_SHARED, x, rnd(2));
            l2_wait(a, d);
            expect_rsp(d, RSP_DATA, -1, "read racing a stash");
            wait_stash(t);
            stash_busy.delete(x);
            l2_op(a, REQ_EVICT, x, d);
          end
          2: begin
            $display("[%0d] corrected read of %h, store, then snoop data %0d cycles later", cycle,
                     x, gaps[g]);
            l2_op(a, REQ_READ_SHARED, x, d);
            expect_rsp(d, RSP_DATA, GNT_E, "corrected read of a line no core holds");
            l2_op(a, CMD_STORE, x, d);
            tick(gaps[g]);
            l2_op(b, REQ_READ_SHARED, x, d);
            expect_rsp(d, RSP_DATA, GNT_S, "read that snoops the dirty owner");
            l2_op(a, REQ_EVICT, x, d);
            l2_op(b, REQ_EVICT, x, d);
          end
          default: begin
            $display("[%0d] corrected read of %h, store, then WriteBack %0d cycles later", cycle,
                     x, gaps[g]);
            l2_op(a, REQ_READ_SHARED, x, d);
            expect_rsp(d, RSP_DATA, GNT_E, "corrected read of a line no core holds");
            l2_op(a, CMD_STORE, x, d);
            tick(gaps[g]);
            l2_op(a, REQ_WRITE_BACK, x, d);
            expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack after a corrected read");
          end
        endcase
        wait_quiet();
        tick(30);
        dr8_watch_on = 0;
        tick(2);
        reg_read(REG_ERR_CORR_COUNT, v);
        begin
          longint unsigned sent;
          sent = (t != null) ? t.t_last_w : dr8_wdat_at;
          $display(
              "[%0d] %0d corrected, newer data sent at %0d, scrub at %0d, newer data in at %0d",
              cycle, v[15:0], sent, dr8_scrub_at, dr8_new_at);
          if (v[15:0] != 0 && sent != 0 && (dr8_scrub_at == 0 || sent < dr8_scrub_at)) in_flight++;
        end

        // The newest data is in the array and is what a reader gets
        check(word_holds(loc.ram.peek(loc.index), ref_model.cur(x)), $sformatf(
              "scrub wrote old data over the newer write of line %h", x));
        l2_op((b + 1) % C, REQ_READ_SHARED, x, d);
        expect_rsp(d, RSP_DATA, -1, "read after the newer write");
        check(d.data == ref_model.cur(x), $sformatf("read of line %h lost the newer write", x));
        l2_op((b + 1) % C, REQ_EVICT, x, d);
      end
    end
    $display("[%0d] newer data was on its way while a scrub was pending in %0d cases", cycle,
             in_flight);
    check(in_flight != 0, "no newer write was sent while a scrub was pending");
    clear_errors();
  endtask

  // A core read meeting a partial stash miss waits for the install and sees the stash bytes (DR1)
  task automatic test_err_dr1();
    mem_lat_min = 150;
    mem_lat_max = 150;
    for (int i = 0; i < 12; i++) begin
      addr_t x;
      line_t merged;
      isl_stash_txn t;
      int unsigned reads;
      int cores[$];
      int ops[$];
      longint unsigned t0;
      x = err_line(600 + i, i % P_SLICES);
      merged = ref_model.cur(x);
      reads = mem_reads[slice_of(x)];
      t = partial_stash(x, i % 16);
      foreach (t.line_mask[l])
      for (int b = 0; b < 64; b++) if (t.line_mask[l][b]) merged[b*8+:8] = t.line_bytes[l][b*8+:8];
      stash_q.push_back(t);
      t0 = cycle;
      while (mem_reads[slice_of(x)] == reads && cycle - t0 < 2000) tick();
      check(mem_reads[slice_of(x)] == reads + 1, $sformatf(
            "partial stash miss of line %h read memory %0d times", x, mem_reads[slice_of(x)] - reads
            ));
      tick(rnd(30));

      // One core, or a ReadShared and a ReadUnique together, on the open stash fill
      cores.push_back(i % C);
      ops.push_back(i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED);
      if (i >= 8) begin
        cores.push_back((i + 4) % C);
        ops.push_back(i % 2 ? REQ_READ_SHARED : REQ_READ_UNIQUE);
      end
      $display("[%0d] %0d core reads (first %s) on line %h while its partial stash miss is open",
               cycle, cores.size(), ops[0] == REQ_READ_SHARED ? "ReadShared" : "ReadUnique", x);
      foreach (cores[k]) l2_req(cores[k], ops[k], x, rnd(2));
      foreach (cores[k]) begin
        l2_done_t d;
        l2_wait(cores[k], d);
        expect_rsp(d, RSP_DATA, cores.size() == 1 ? GNT_E : -1,
                   "core read meeting a partial stash miss");
        check(d.data == merged, $sformatf(
              "core %0d got line %h without the bytes of the partial stash", cores[k], x));
      end
      wait_stash(t);
      stash_busy.delete(x);
      check(mem_reads[slice_of(x)] == reads + 1, $sformatf(
            "core read merged into or repeated the stash fill of line %h", x));
      foreach (cores[k]) begin
        l2_done_t d;
        l2_op(cores[k], (ref_model.state_of(cores[k], x) == ST_M) ? REQ_WRITE_BACK : REQ_EVICT, x,
              d);
      end
      wait_quiet();
    end
    mem_lat_min = 20;
    mem_lat_max = 80;
  endtask

  // DECERR on the first beat of a partial stash fill
  task automatic test_err_stash_decerr();
    bit [31:0] v;
    clear_errors();
    for (int i = 0; i < 4; i++) begin
      addr_t x;
      mem_inj_t inj;
      isl_stash_txn t;
      int unsigned reads;
      longint unsigned t0;
      l2_done_t d;
      x = err_line(620 + i, i % P_SLICES);
      reads = mem_reads[slice_of(x)];
      inj.line = x;
      inj.r_beat = 0;
      inj.resp = AXI_RESP_DECERR;
      mem_inj_q.push_back(inj);
      t = partial_stash(x, i);
      t.exp_resp = AXI_RESP_SLVERR;
      $display("[%0d] partial stash miss of line %h gets DECERR on its first fill beat%s", cycle,
               x, i >= 2 ? ", with a core read waiting" : "");
      stash_q.push_back(t);
      if (i >= 2) begin
        t0 = cycle;
        while (mem_reads[slice_of(x)] == reads && cycle - t0 < 2000) tick();
        l2_req(i, REQ_READ_SHARED, x, rnd(2));
      end
      wait_stash(t);
      stash_busy.delete(x);
      if (i >= 2) begin
        l2_wait(i, d);
        expect_rsp(d, RSP_DATA, GNT_E, "core read behind a failed stash fill");
        check(mem_reads[slice_of(x)] == reads + 2, $sformatf(
              "core read behind the failed stash fill of %h did not read memory itself", x));
        l2_op(i, REQ_EVICT, x, d);
      end
      tick(10);
      check(irq === 1'b1, "no interrupt after DECERR on a stash fill");
      expect_status(6'h04, "after DECERR on a stash fill");
      check_log("memory read", REG_ERR_MEM_INFO, REG_ERR_MEM_ADDR, x, 0);
      reg_read(REG_ERR_MEM_INFO, v);
      check(v[26:24] == 3'd2, $sformatf("memory log KIND %0d after a read error", v[26:24]));
      check(v[9:8] == AXI_RESP_DECERR && int'(v[5:0]) < isl_llc_tb.P_MSHRS, $sformatf(
            "memory read log INFO %h, expected DECERR and an MSHR index", v[15:0]));

      // The line was not installed, so a read goes to memory again
      if (i < 2) begin
        reads = mem_reads[slice_of(x)];
        l2_op(7, REQ_READ_SHARED, x, d);
        expect_rsp(d, RSP_DATA, -1, "read after the failed stash");
        check(mem_reads[slice_of(x)] == reads + 1, $sformatf(
              "line %h was installed after DECERR on its first fill beat", x));
        l2_op(7, REQ_EVICT, x, d);
      end
      clear_errors();
    end

    // A write error on B shares the memory log
    begin
      addr_t x;
      bit [15:0] masks[8];
      l2_done_t d;
      foreach (masks[p]) masks[p] = 16'hFFFF;
      masks[1] = 16'h0002;
      commit_masks(masks, 16'h0000);
      x = err_line(630, 1 % P_SLICES);
      $display("[%0d] dirty line %h evicted to a memory that answers SLVERR on B", cycle, x);
      install_dirty(x, 0, 1);
      mem_b_err = 1;
      install_clean(err_line(set_of(x), slice_of(x)), 1, 1);
      wait_quiet();
      tick(50);
      check(mem_b_err == 0, "the eviction reached no memory write");
      mem_b_err = 0;
      check(irq === 1'b1, "no interrupt after a write error");
      expect_status(6'h08, "after a write error");
      check_log("memory write", REG_ERR_MEM_INFO, REG_ERR_MEM_ADDR, x, 0);
      reg_read(REG_ERR_MEM_INFO, v);
      check(v[26:24] == 3'd3, $sformatf("memory log KIND %0d after a write error", v[26:24]));
      check(v[9:8] == AXI_RESP_SLVERR && int'(v[7:0]) < isl_llc_tb.P_WATS, $sformatf(
            "memory write log INFO %h, expected SLVERR and a write-address table index", v[15:0]));
      foreach (masks[p]) masks[p] = 16'hFFFF;
      commit_masks(masks, 16'h0000);
      clear_errors();
    end
  endtask

  // Find the tag of a line in its set's tag word; returns the bit offset or -1
  function automatic int find_tag(addr_t x, output isl_ram_probe ram, output int unsigned index);
    int unsigned tag_bits;
    bit [63:0] tag;
    int found;
    int hits;
    tag_bits = tb_line_w - tb_set_w;
    tag = 64'(x >> tb_set_w);
    ram = slice_ram(slice_of(x), "u_tag_ram", set_of(x) % 4);
    index = 0;
    found = -1;
    hits = 0;
    if (ram == null) return -1;
    for (int unsigned idx = 0; idx < ram.depth; idx++) begin
      ram_word_t w;
      w = ram.peek(idx);
      for (int unsigned off = 0; off + tag_bits <= ram.width; off++) begin
        if ((64'(w[off+:64]) & ((64'd1 << tag_bits) - 1)) == tag) begin
          found = int'(off);
          index = idx;
          hits++;
        end
      end
    end
    check(hits == 1, $sformatf("tag of line %h found %0d times in the tag array", x, hits));
    return found;
  endfunction

  task automatic commit_masks(bit [15:0] masks[8], bit [15:0] pinned);
    for (int p = 0; p < PARTS; p++) reg_write(REG_SHADOW_MASK0 + 12'(4 * p), {16'h0, masks[p]});
    reg_write(REG_SHADOW_PINNED, {16'h0, pinned});
    reg_write(REG_COMMIT, 32'h1);
    tick(20);
  endtask

  // Tag and replacement parity errors with a one-way partition
  task automatic test_err_parity();
    l2_done_t d;
    bit [15:0] masks[8];
    bit [31:0] v;
    bit [31:0] a;
    bit err;
    addr_t x;
    addr_t y;
    isl_ram_probe ram;
    int unsigned index;
    int off;
    int unsigned reads;
    isl_stash_txn t;
    clear_errors();
    foreach (masks[p]) masks[p] = 16'hFFFF;
    masks[1] = 16'h0004;
    commit_masks(masks, 16'h0000);

    for (int i = 0; i < 2; i++) begin
      x = err_line(640 + i, i % P_SLICES);
      $display("[%0d] line %h in the only way of partition 1, then its %s fails parity", cycle, x,
               i ? "state" : "tag");
      install_clean(x, 0, 1);
      off = find_tag(x, ram, index);
      if (off < 0) return;

      // Way 2 holds the tag when the word is split into equal way fields; flip a state bit there
      if (i == 1) begin
        int field;
        int tag_bits;
        field = ram.width / P_WAYS;
        tag_bits = tb_line_w - tb_set_w;
        check(off / field == 2 && (off + tag_bits - 1) / field == 2, $sformatf(
              "tag of line %h at bit %0d is not inside way 2 of %0d-bit fields", x, off, field));
        off = (off % field != 0) ? off - 1 : off + tag_bits;
      end
      ram.flip(index, off);
      reads = mem_reads[slice_of(x)];
      l2_req(1, REQ_READ_SHARED, x, 0, 1);
      l2_wait(1, d, 5000);
      expect_rsp(d, RSP_ERROR, GNT_NONE, "read whose only candidate way failed parity");
      check(mem_reads[slice_of(x)] == reads, "refused read went to memory");
      tick(10);
      check(irq === 1'b1, "no interrupt after a tag parity error");
      expect_status(6'h10, "after a tag parity error");
      reg_read(REG_ERR_PARITY_INFO, v);
      reg_read(REG_ERR_PARITY_ADDR, a);
      check(v[31] && v[21:20] == 2'(slice_of(x)), $sformatf(
            "parity log reads %h for slice %0d", v, slice_of(x)));
      check(v[26:24] == 3'd4 && v[8:7] == 2'b01 && v[3:0] == 4'd2, $sformatf(
            "parity log reads %h, expected KIND 4 and a tag error in way 2", v));
      check(int'(a & ((32'd1 << tb_set_w) - 1)) == set_of(x), $sformatf(
            "parity log address %h is not in the set of line %h", a, x));

      // Other partitions still allocate in the set, and partition 1 stashes are refused
      y = err_line(set_of(x), slice_of(x));
      l2_op(2, REQ_READ_SHARED, y, d);
      expect_rsp(d, RSP_DATA, GNT_E, "partition 0 read in a set with a failed way");
      l2_op(2, REQ_EVICT, y, d);
      y = err_line(set_of(x), slice_of(x));
      t = full_stash(y, 1, 5, 0);
      t.user[3:1] = 3'd1;
      t.exp_resp = AXI_RESP_SLVERR;
      stash_q.push_back(t);
      wait_stash(t, 5000);
      stash_busy.delete(y);

      // A set-way invalidate returns the way to use
      $display("[%0d] set-way invalidate of way 2 of set %0d in slice %0d", cycle, set_of(x),
               slice_of(x));
      reg_write(REG_MNT_SET, (32'd2 << 16) | 32'(set_of(x)));
      apb_write(REG_MNT_CTRL, (32'(slice_of(x)) << 8) | (32'(MNT_INVALIDATE) << 1) | 32'h1, err);
      check(!err, "set-way INVALIDATE refused");
      for (int k = 0; k < 200; k++) begin
        reg_read(REG_MNT_STATUS, v);
        if (!v[0]) break;
        tick(10);
      end
      check(!v[0], "set-way INVALIDATE did not finish");
      l2_req(1, REQ_READ_SHARED, x, 0, 1);
      l2_wait(1, d, 5000);
      expect_rsp(d, RSP_DATA, -1, "read after the failed way was invalidated");
      l2_op(1, REQ_EVICT, x, d);
      clear_errors();
    end

    // Replacement word parity: lines are kept and hit
    x = err_line(660, 0);
    install_clean(x, 3);
    off = find_tag(x, ram, index);
    if (off < 0) return;
    ram = slice_ram(slice_of(x), "u_repl_ram", set_of(x) % 4);
    if (ram == null) return;
    $display("[%0d] replacement word of set %0d fails parity", cycle, set_of(x));
    ram.flip(index, rnd(ram.width));
    reads = mem_reads[slice_of(x)];
    l2_op(4, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, -1, "read of a set whose replacement word failed parity");
    l2_op(4, REQ_EVICT, x, d);
    y = err_line(set_of(x), slice_of(x));
    l2_op(5, REQ_READ_SHARED, y, d);
    l2_op(5, REQ_EVICT, y, d);
    l2_op(6, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, -1, "second read of the line");
    l2_op(6, REQ_EVICT, x, d);
    check(mem_reads[slice_of(x)] == reads + 1, $sformatf(
          "line %h not kept after a replacement parity error", x));
    tick(10);
    expect_status(6'h10, "after a replacement parity error");
    reg_read(REG_ERR_PARITY_INFO, v);
    check(v[31] && v[26:24] == 3'd4 && v[8:7] == 2'b10, $sformatf(
          "parity log reads %h, expected KIND 4 and a replacement error", v));
    foreach (masks[p]) masks[p] = 16'hFFFF;
    commit_masks(masks, 16'h0000);
    clear_errors();
  endtask

  // Occupancy counters against lines held, with disjoint partition masks
  bit [15:0] occ_masks[8];
  bit [15:0] occ_alloc_masks[8];
  bit [15:0] occ_pinned;
  addr_t occ_pool[8][$];
  addr_t occ_pin_pool[$];
  bit occ_retired[8];
  int occ_seen[string];
  bit occ_touched[addr_t];
  int unsigned occ_base[8];

  function automatic int unsigned ones(bit [15:0] m);
    int unsigned n;
    n = 0;
    for (int k = 0; k < 16; k++) n += m[k];
    return n;
  endfunction

  // A line is allocated at its first touch; a set keeps at most as many lines of a class as ways
  function automatic void occ_touch(addr_t x, int part, bit pin);
    string key;
    if (occ_touched.exists(x)) return;
    occ_touched[x] = 1;
    key = $sformatf("%0d %0d %0d %0d", part, pin, slice_of(x), set_of(x));
    occ_seen[key] = occ_seen.exists(key) ? occ_seen[key] + 1 : 1;
  endfunction

  function automatic int unsigned occ_expected(int part);
    int unsigned n;
    n = occ_base[part];
    foreach (occ_seen[key]) begin
      int p;
      int pin;
      int sl;
      int st;
      int unsigned ways;
      void'($sscanf(key, "%d %d %d %d", p, pin, sl, st));
      if (p != part) continue;
      ways = pin ? ones(occ_pinned) : ones(occ_alloc_masks[p] & ~occ_pinned);
      n += (occ_seen[key] < ways) ? occ_seen[key] : ways;
    end
    return n;
  endfunction

  task automatic occ_check(string when);
    bit [31:0] v;
    wait_quiet();
    tick(10);
    for (int p = 0; p < PARTS; p++) begin
      reg_read(REG_OCC0 + 12'(4 * p), v);
      check(v[17:0] == 18'(occ_expected(p)), $sformatf(
            "%s: OCC[%0d] reads %0d, expected %0d", when, p, v[17:0], occ_expected(p)));
    end
    $display("[%0d] %s: occupancy checked, partition 0 holds %0d lines", cycle, when, occ_expected(
             0));
  endtask

  // Odd entries of a pool take stashes
  function automatic bit occ_stash_line(int p, addr_t x);
    foreach (occ_pool[p][i]) if (occ_pool[p][i] == x) return i % 2;
    return 0;
  endfunction

  task automatic occ_core_traffic(int c, int ops);
    l2_done_t d;
    for (int n = 0; n < ops; n++) begin
      int p;
      addr_t x;
      int kind;
      do p = rnd(PARTS); while (occ_retired[p]);
      x = occ_pool[p][rnd(occ_pool[p].size())];
      occ_touch(x, p, 0);

      // The reference model cannot place a store between a stash's AW and its write, so lines
      // that take stashes are only read
      kind = occ_stash_line(p, x) ? 0 : rnd(3);
      case (kind)
        0: begin
          l2_req(c, REQ_READ_SHARED, x, rnd(2), p);
          l2_wait(c, d);
          l2_req(c, REQ_EVICT, x, 0, p);
          l2_wait(c, d);
        end
        1: begin
          l2_req(c, REQ_READ_UNIQUE, x, rnd(2), p);
          l2_wait(c, d);
          l2_req(c, CMD_STORE, x);
          l2_wait(c, d);
          l2_req(c, REQ_WRITE_BACK, x, 0, p);
          l2_wait(c, d);
        end
        default: begin
          l2_req(c, REQ_READ_SHARED, x, rnd(2), p);
          l2_wait(c, d);
          tick(rnd(20));
          l2_req(c, CMD_LOAD, x);
          l2_wait(c, d);
          l2_req(c, REQ_EVICT, x, 0, p);
          l2_wait(c, d);
        end
      endcase
    end
  endtask

  task automatic occ_stash_traffic(int count);
    for (int n = 0; n < count; n++) begin
      isl_stash_txn t;
      addr_t x;
      int p;
      bit pin;
      pin = (rnd(3) == 0);
      if (pin) begin
        p = 7;
        x = occ_pin_pool[rnd(occ_pin_pool.size())];
      end else begin
        do p = rnd(PARTS); while (occ_retired[p]);
        x = occ_pool[p][2*rnd(occ_pool[p].size()/2)+1];
      end
      if (stash_busy.exists(x)) continue;
      occ_touch(x, p, pin);
      t = (pin || rnd(2)) ? full_stash(x, 1, n % 16, pin) : partial_stash(x, n % 16);
      t.user[3:1] = 3'(p);
      stash_q.push_back(t);
      wait_stash(t);
      stash_busy.delete(x);
    end
  endtask

  int occ_running;

  task automatic occ_phase(int ops, int stashes);
    occ_running = C;
    for (int c = 0; c < C; c++) begin
      automatic int core = c;
      fork
        begin
          occ_core_traffic(core, ops);
          occ_running--;
        end
      join_none
    end
    occ_stash_traffic(stashes);
    while (occ_running != 0) tick();
  endtask

  task automatic test_err_occupancy();
    bit [31:0] v;

    // Every partition starts empty but for the lines of the warm-up reads
    for (int p = 0; p < PARTS; p++) begin
      reg_read(REG_OCC0 + 12'(4 * p), v);
      occ_base[p] = v[17:0];
      check(v[17:0] == 18'(p == 0 ? P_SLICES : 0), $sformatf(
            "OCC[%0d] reads %0d after warm-up", p, v[17:0]));
    end

    // Two ways each for partitions 0 to 5, one each for 6 and 7, two pinned ways
    for (int p = 0; p < 6; p++) occ_masks[p] = 16'h3 << (2 * p);
    occ_masks[6] = 16'h1000;
    occ_masks[7] = 16'h2000;
    occ_pinned   = 16'hC000;
    commit_masks(occ_masks, occ_pinned);

    // A partition stops allocating before its mask shrinks, so its lines stay where they were put
    occ_alloc_masks = occ_masks;

    // Three lines of each partition in each of three sets of every slice
    for (int p = 0; p < PARTS; p++)
      for (int sl = 0; sl < P_SLICES; sl++)
        for (int st = 0; st < 3; st++)
          for (int n = 0; n < 3; n++) occ_pool[p].push_back(err_line(700 + st, sl));
    for (int sl = 0; sl < P_SLICES; sl++)
      for (int n = 0; n < 3; n++) occ_pin_pool.push_back(err_line(703, sl));

    $display("[%0d] traffic in every partition", cycle);
    occ_phase(30, 60);
    occ_check("after traffic in every partition");

    $display("[%0d] partition 5 stops and its mask shrinks to one way", cycle);
    occ_retired[5] = 1;
    occ_masks[5]   = 16'h0400;
    commit_masks(occ_masks, occ_pinned);
    occ_check("after shrinking partition 5");

    $display("[%0d] traffic with commits of the same masks", cycle);
    fork
      occ_phase(30, 60);
      begin
        tick(500);
        commit_masks(occ_masks, occ_pinned);
        tick(500);
        commit_masks(occ_masks, occ_pinned);
      end
    join
    occ_check("after traffic with commits");
    flush_all();
    occ_check("after the cores flushed");
    foreach (occ_masks[p]) occ_masks[p] = 16'hFFFF;
    commit_masks(occ_masks, 16'h0000);
  endtask

  // Messages a core does not owe are dropped and logged, and the block keeps working
  localparam int ERR_HOME_W = ((P_SLICES > 1) ? $clog2(P_SLICES) : 1) + 8;
  logic [C-1:0] inj_valid;
  logic [C*SRSP_OP_W-1:0] inj_srsp_op;
  logic [C*ERR_HOME_W-1:0] inj_home;
  logic [C-1:0] inj_beat;

  // Drive one message on a core channel in place of its L2, which is idle
  task automatic send_srsp(int c, int op, bit [15:0] home);
    inj_valid = C'(1) << c;
    inj_srsp_op = (C * SRSP_OP_W)'(op) << (c * SRSP_OP_W);
    inj_home = (C * ERR_HOME_W)'(home) << (c * ERR_HOME_W);
    force isl_llc_tb.srsp_valid = inj_valid;
    force isl_llc_tb.srsp_op = inj_srsp_op;
    force isl_llc_tb.srsp_home = inj_home;
    tick();
    release isl_llc_tb.srsp_valid;
    release isl_llc_tb.srsp_op;
    release isl_llc_tb.srsp_home;
  endtask

  task automatic send_wdat(int c, bit [15:0] home, int beat);
    inj_valid = C'(1) << c;
    inj_home  = (C * ERR_HOME_W)'(home) << (c * ERR_HOME_W);
    inj_beat  = C'(beat) << c;
    force isl_llc_tb.wdat_valid = inj_valid;
    force isl_llc_tb.wdat_home = inj_home;
    force isl_llc_tb.wdat_beat = inj_beat;
    force isl_llc_tb.wdat_last = inj_beat;
    tick();
    release isl_llc_tb.wdat_valid;
    release isl_llc_tb.wdat_home;
    release isl_llc_tb.wdat_beat;
    release isl_llc_tb.wdat_last;
  endtask

  function automatic bit [15:0] home_tag(int slice, int kind, int index);
    return 16'((slice << 8) | (kind << 6) | index);
  endfunction

  task automatic proto_after(string what, int slice);
    bit [31:0] v;
    tick(10);
    check(irq === 1'b1, $sformatf("no interrupt after %s", what));
    expect_status(6'h20, what);
    reg_read(REG_ERR_PROTO_INFO, v);
    check(v[31] && v[21:20] == 2'(slice) && v[19:16] == 0, $sformatf(
          "ERR_PROTO_INFO reads %h after %s to slice %0d", v, what, slice));
    clear_errors();
    keeps_working(what);
  endtask

  // Every slice still serves a miss and a snooping read
  task automatic keeps_working(string what);
    l2_done_t d;
    for (int sl = 0; sl < P_SLICES; sl++) begin
      addr_t x;
      x = err_line(720, sl);
      l2_op(sl % C, REQ_READ_UNIQUE, x, d);
      expect_rsp(d, RSP_DATA, GNT_E, $sformatf("ReadUnique after %s", what));
      l2_op(sl % C, CMD_STORE, x, d);
      l2_op((sl + 1) % C, REQ_READ_SHARED, x, d);
      expect_rsp(d, RSP_DATA, GNT_S, $sformatf("ReadShared snooping the owner after %s", what));
    end
    flush_all();
  endtask

  task automatic test_err_proto();
    clear_errors();
    wait_quiet();
    for (int i = 0; i < 4; i++) begin
      int c;
      int sl;
      c  = (i * 3) % C;
      sl = i % P_SLICES;
      $display("[%0d] core %0d sends a CompAck that is not owed to slice %0d", cycle, c, sl);
      send_srsp(c, SRSP_COMP_ACK, home_tag(sl, HOME_GRANT, 5 + i));
      proto_after("an unowed CompAck", sl);
      $display("[%0d] core %0d answers a snoop that was never sent to slice %0d", cycle, c, sl);
      send_srsp(c, i % 2 ? SRSP_ACK_DATA : SRSP_ACK, home_tag(sl, HOME_SNOOP, 3 + i));
      if (i % 2) begin
        send_wdat(c, home_tag(sl, HOME_SNOOP, 3 + i), 0);
        send_wdat(c, home_tag(sl, HOME_SNOOP, 3 + i), 1);
      end
      proto_after("an unowed snoop answer", sl);
    end

    // A slice field that names no slice
    if (P_SLICES < (1 << tb_slice_w)) begin
      $display("[%0d] WDAT and SRSP naming slice %0d, which does not exist", cycle, P_SLICES);
      send_wdat(1, home_tag(P_SLICES, HOME_WBUF, 1), 0);
      send_wdat(1, home_tag(P_SLICES, HOME_WBUF, 1), 1);
      tick(10);
      check(irq === 1'b1, "no interrupt after WDAT to a missing slice");
      expect_status(6'h20, "after WDAT to a missing slice");
      clear_errors();
      send_srsp(2, SRSP_COMP_ACK, home_tag(P_SLICES, HOME_GRANT, 0));
      tick(10);
      check(irq === 1'b1, "no interrupt after SRSP to a missing slice");
      expect_status(6'h20, "after SRSP to a missing slice");
      clear_errors();
      keeps_working("messages to a missing slice");
    end
  endtask

  logic [C-1:0] inj_req_valid;
  logic [C*REQ_OP_W-1:0] inj_req_op;
  logic [C*(P_PA-6)-1:0] inj_req_addr;
  logic [C*TXID_W-1:0] inj_req_txid;

  // A request sent with no credit left is dropped and logged
  task automatic test_err_no_credit();
    l2_done_t d;
    addr_t extra;
    int sent[MAX_CORES];
    longint unsigned t0;
    addr_t kept[2];
    clear_errors();
    wait_quiet();
    give_evict_lines(1, kept);

    // Hold every fill so that slice 0 stops taking requests
    mem_hold = 1;
    for (int c = 1; c < C; c++) begin
      sent[c] = 16;
      for (int n = 0; n < 16; n++) l2_req(c, REQ_READ_SHARED, line_in_set(16 * c + n, 0, 0));
    end
    tick(300);
    sent[0] = 15;
    for (int n = 0; n < 15; n++) l2_req(0, REQ_READ_SHARED, line_in_set(200 + n, 0, 0));
    l2_req(0, REQ_EVICT, kept[0]);
    t0 = cycle;
    while ((l2_credits[0] != 0 || l2_cmd_q[0].size() != 0) && cycle - t0 < 3000) tick();
    tick(50);
    $display("[%0d] core 0 holds %0d request credits with %0d requests open", cycle, l2_credits[0],
             l2_open[0]);
    check(l2_credits[0] == 0, "core 0 never ran out of request credits");

    // Stop the port checks that this request breaks on purpose; their counts stay off by one
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[0].a_req_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[0].a_one_per_line);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[0].a_l2_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[0].a_slot_lost);

    // Send one more ReadShared from core 0, which has no credit
    extra = line_in_set(P_SETS - 3, 0, 0);
    $display("[%0d] core 0 sends a ReadShared of %h without a credit", cycle, extra);
    inj_req_valid = C'(1);
    inj_req_op = (C * REQ_OP_W)'(REQ_READ_SHARED);
    inj_req_addr = (C * (P_PA - 6))'(extra);
    inj_req_txid = '0;
    force isl_llc_tb.req_valid = inj_req_valid;
    force isl_llc_tb.req_op = inj_req_op;
    force isl_llc_tb.req_addr = inj_req_addr;
    force isl_llc_tb.req_txid = inj_req_txid;
    tick();
    release isl_llc_tb.req_valid;
    release isl_llc_tb.req_op;
    release isl_llc_tb.req_addr;
    release isl_llc_tb.req_txid;
    tick(10);
    check(irq === 1'b1, "no interrupt after a request without a credit");
    expect_status(6'h20, "after a request without a credit");
    check_proto_valid("a request without a credit");

    // Let the fills go and collect every answer
    mem_hold = 0;
    collect_held(sent, 1);
    wait_quiet();
    tick(100);
    check(!r_beat_cycle.exists(extra * 2) && !r_beat_cycle.exists(extra * 2 + 1), $sformatf(
          "request without a credit for %h was served", extra));
    flush_all();
    clear_errors();
    keeps_working("a request without a credit");
  endtask

  // Give each of the first cores a line of slice 0 to evict later on its last credit, which an
  // L2 keeps for WriteBack and Evict
  task automatic give_evict_lines(int cores, output addr_t kept[2]);
    l2_done_t d;
    for (int c = 0; c < cores; c++) begin
      kept[c] = line_in_set(198 - c, 0, 0);
      l2_op(c, REQ_READ_SHARED, kept[c], d);
      expect_rsp(d, RSP_DATA, -1, $sformatf("line for core %0d to evict", c));
    end
  endtask

  // Collect the held reads of every core, and the Evict that the first cores sent on their last
  // credit
  task automatic collect_held(int sent[MAX_CORES], int evicting);
    l2_done_t d;
    for (int c = 0; c < C; c++) begin
      int data;
      int acks;
      data = 0;
      acks = 0;
      for (int n = 0; n < sent[c] + (c < evicting ? 1 : 0); n++) begin
        l2_wait(c, d, 50000);
        if (d.op == REQ_EVICT) begin
          acks++;
          expect_rsp(d, RSP_EVICT_ACK, -1, $sformatf("Evict of core %0d on its last credit", c));
        end else begin
          data++;
          expect_rsp(d, RSP_DATA, -1, $sformatf("held read of core %0d", c));
        end
      end
      check(data == sent[c] && acks == (c < evicting ? 1 : 0), $sformatf(
            "core %0d: %0d reads and %0d Evicts answered", c, data, acks));
    end
  endtask

  task automatic check_proto_valid(string what);
    bit [31:0] v;
    reg_read(REG_ERR_PROTO_INFO, v);
    $display("[%0d] ERR_PROTO_INFO reads %h after %s", cycle, v, what);
    check(v[31], $sformatf("ERR_PROTO_INFO not valid after %s", what));
  endtask

  // Single-bit errors under random traffic; every reader must still get the right data
  bit ecc_inject_on;
  int unsigned ecc_injected;
  bit ecc_hit_word[string];

  task automatic ecc_injector();
    isl_rng g;
    g = new(rng_seed(600));
    while (ecc_inject_on) begin
      tick(40 + int'(g.next() % 60));
      if (all_lines.size() != 0) begin
        addr_t x;
        data_loc_t loc;
        bit held;
        x = all_lines[g.next()%all_lines.size()];
        held = stash_busy.exists(x);
        for (int c = 0; c < C; c++) if (ref_model.state_of(c, x) != ST_I) held = 1;
        if (!held && find_line_data(x, ref_model.cur(x), loc)) begin
          int word;
          string key;
          word = int'(g.next() % 8);
          key  = $sformatf("%s %0d %0d", loc.ram.path, loc.index, word);

          // One error per word, so a word never collects two
          if (!ecc_hit_word.exists(key)) begin
            ecc_hit_word[key] = 1;
            loc.ram.flip(loc.index, data_offs[word] + int'(g.next() % 64));
            ecc_injected++;
          end
        end
      end
    end
  endtask

  task automatic test_err_ecc_random();
    bit [31:0] v;
    addr_t x;
    data_loc_t loc;
    clear_errors();

    // Learn the data layout from one line first
    x = err_line(730, 0);
    install_clean(x, 0);
    check(find_line_data(x, ref_model.cur(x), loc), "first line not found in the data array");
    make_pools(64, 4);
    mem_ready_pct   = 70;
    stash_ready_pct = 80;
    ecc_inject_on   = 1;
    fork
      ecc_injector();
    join_none
    run_random(run_cycles);
    ecc_inject_on = 0;
    flush_all();
    read_back(all_lines);
    tick(20);
    reg_read(REG_ERR_STATUS, v);
    $display("[%0d] %0d single-bit errors injected, ERR_STATUS %h", cycle, ecc_injected, v);
    check(!v[ERR_UNCORR], "single-bit errors raised an uncorrectable error");
    check(ecc_injected != 0, "no error was injected");
    reg_read(REG_ERR_CORR_COUNT, v);
    $display("[%0d] %0d corrected errors counted", cycle, v[15:0]);
    check(v[15:0] != 0 && v[31], "no corrected error counted under random traffic");
    clear_errors();
  endtask

  // Protocol events from the ports: timing of ERR_STATUS and irq, enables and log priority
  int proto_irq_cycle;
  logic [C-1:0] inj_wdat_valid;
  bit [31:0] proto_status_early;
  bit [31:0] proto_status_late;

  // Watch irq and ERR_STATUS around a message driven in the current cycle (cycle 0). PROTO
  // reaches ERR_STATUS in cycle 4 and irq in cycle 5. A read set up in cycle 2 must miss it and
  // one set up in cycle 4 must see it.
  task automatic proto_watch();
    bit err;
    proto_irq_cycle = -1;
    fork
      begin
        for (int k = 1; k <= 16; k++) begin
          tick();
          if (irq === 1'b1 && proto_irq_cycle < 0) proto_irq_cycle = k;
        end
      end
      begin
        tick(2);
        apb_read(REG_ERR_STATUS, proto_status_early, err);
        apb_read(REG_ERR_STATUS, proto_status_late, err);
      end
    join
  endtask

  // Drive requests from a set of cores in the current cycle, in place of their L2s
  task automatic force_requests(bit [C-1:0] cores, addr_t line, int op, int txid);
    inj_req_valid = cores;
    inj_req_op = '0;
    inj_req_addr = '0;
    inj_req_txid = '0;
    for (int c = 0; c < C; c++) begin
      inj_req_op[c*REQ_OP_W+:REQ_OP_W] = REQ_OP_W'(op);
      inj_req_addr[c*(P_PA-6)+:(P_PA-6)] = (P_PA - 6)'(line + c);
      inj_req_txid[c*TXID_W+:TXID_W] = TXID_W'(txid);
    end
    force isl_llc_tb.req_valid = inj_req_valid;
    force isl_llc_tb.req_op = inj_req_op;
    force isl_llc_tb.req_addr = inj_req_addr;
    force isl_llc_tb.req_txid = inj_req_txid;
    tick();
    release isl_llc_tb.req_valid;
    release isl_llc_tb.req_op;
    release isl_llc_tb.req_addr;
    release isl_llc_tb.req_txid;
  endtask

  // Drive SRSP and WDAT messages from sets of cores in the current cycle, every one to a home
  task automatic force_srsp_wdat(bit [C-1:0] srsp_cores, int op, bit [C-1:0] wdat_cores,
                                 bit [15:0] home);
    inj_valid = srsp_cores;
    inj_srsp_op = '0;
    inj_home = '0;
    for (int c = 0; c < C; c++) begin
      inj_srsp_op[c*SRSP_OP_W+:SRSP_OP_W] = SRSP_OP_W'(op);
      inj_home[c*ERR_HOME_W+:ERR_HOME_W]  = ERR_HOME_W'(home);
    end
    force isl_llc_tb.srsp_valid = inj_valid;
    force isl_llc_tb.srsp_op = inj_srsp_op;
    force isl_llc_tb.srsp_home = inj_home;
    inj_wdat_valid = wdat_cores;
    force isl_llc_tb.wdat_valid = inj_wdat_valid;
    force isl_llc_tb.wdat_home = inj_home;
    force isl_llc_tb.wdat_beat = '0;
    force isl_llc_tb.wdat_last = '0;
    tick();
    release isl_llc_tb.srsp_valid;
    release isl_llc_tb.srsp_op;
    release isl_llc_tb.srsp_home;
    release isl_llc_tb.wdat_valid;
    release isl_llc_tb.wdat_home;
    release isl_llc_tb.wdat_beat;
    release isl_llc_tb.wdat_last;
  endtask

  // Check the timing seen by proto_watch
  function automatic void proto_timing_check(string what, bit enabled);
    check(!proto_status_early[ERR_PROTO], $sformatf(
          "%s: ERR_STATUS %h from a read set up in cycle 2", what, proto_status_early));
    check(proto_status_late[5:0] == 6'h20, $sformatf(
          "%s: ERR_STATUS %h from a read set up in cycle 4", what, proto_status_late));
    if (proto_irq_cycle < 0) $display("[%0d] %s: irq stayed low", cycle, what);
    else $display("[%0d] %s: irq rose %0d cycles after the message", cycle, what, proto_irq_cycle);
    if (enabled)
      check(proto_irq_cycle == 5, $sformatf(
            "%s: irq rose %0d cycles after the message, expected 5", what, proto_irq_cycle));
    else
      check(proto_irq_cycle < 0, $sformatf(
            "%s: irq rose %0d cycles after the message with PROTO clear", what, proto_irq_cycle));
  endfunction

  // Check ERR_PROTO_INFO field by field
  task automatic proto_log_check(string what, int kind, int slice, bit [15:0] info, bit overflow);
    bit [31:0] v;
    reg_read(REG_ERR_PROTO_INFO, v);
    $display("[%0d] ERR_PROTO_INFO reads %h after %s", cycle, v, what);
    check(v[31] && v[30] == overflow, $sformatf(
          "%s: log VALID %0b OVERFLOW %0b, expected 1 %0b", what, v[31], v[30], overflow));
    check(v[26:24] == 3'(kind), $sformatf("%s: log KIND %0d, expected %0d", what, v[26:24], kind));
    check(v[21:20] == 2'(slice) && v[19:16] == 4'd0, $sformatf(
          "%s: log SLICE %0d LINE_HI %0d, expected %0d and 0", what, v[21:20], v[19:16], slice));
    check(v[15:0] == info, $sformatf("%s: log INFO %h, expected %h", what, v[15:0], info));
  endtask

  // INFO of an SRSP or WDAT message whose home names no slice
  function automatic bit [15:0] home_info(int c, bit srsp, int op, bit [15:0] home);
    return {3'(c), srsp ? 3'(op) : 3'd0, !srsp, srsp, home[7:0]};
  endfunction

  task automatic set_enable(bit [31:0] v);
    reg_write(REG_ERR_ENABLE, v);
    tick(2);
  endtask

  // Messages to a slice that does not exist: timing, enable and same-cycle priority
  task automatic proto_missing_slice();
    bit [15:0] home;
    bit [15:0] info;
    home = home_tag(P_SLICES, HOME_WBUF, 9);

    $display("[%0d] WDAT beat from core 3 to slice %0d, PROTO enabled", cycle, P_SLICES);
    set_enable(32'h3F);
    fork
      force_srsp_wdat('0, 0, C'(1) << 3, home);
      proto_watch();
    join
    proto_timing_check("WDAT to a missing slice", 1);
    info = home_info(3, 0, 0, home);
    proto_log_check("WDAT to a missing slice", ERR_KIND_NO_SLICE, P_SLICES, info, 0);
    clear_errors();

    $display("[%0d] WDAT beat from core 5 to slice %0d, PROTO disabled", cycle, P_SLICES);
    set_enable(32'h1F);
    fork
      force_srsp_wdat('0, 0, C'(1) << 5, home);
      proto_watch();
    join
    proto_timing_check("WDAT to a missing slice with PROTO disabled", 0);
    tick(40);
    check(irq === 1'b0, "irq rose with ERR_ENABLE.PROTO clear");
    expect_status(6'h20, "PROTO kept with its enable clear");
    set_enable(32'h3F);
    tick(4);
    check(irq === 1'b1, "irq low after ERR_ENABLE.PROTO was set again");
    clear_errors();

    // SRSP comes before WDAT, and the lowest core first
    $display("[%0d] CompAcks from cores 6 and 4 and a WDAT beat from core 1, one cycle", cycle);
    home = home_tag(P_SLICES, HOME_GRANT, 17);
    force_srsp_wdat((C'(1) << 6) | (C'(1) << 4), SRSP_COMP_ACK, C'(1) << 1, home);
    tick(10);
    expect_status(6'h20, "SRSP and WDAT to a missing slice");
    proto_log_check("SRSP and WDAT in one cycle", ERR_KIND_NO_SLICE, P_SLICES, home_info(
                    4, 1, SRSP_COMP_ACK, home), 1);
    clear_errors();
    $display("[%0d] WDAT beats from cores 6 and 2, one cycle", cycle);
    home = home_tag(P_SLICES, HOME_SNOOP, 3);
    force_srsp_wdat('0, 0, (C'(1) << 6) | (C'(1) << 2), home);
    tick(10);
    proto_log_check("two WDAT beats in one cycle", ERR_KIND_NO_SLICE, P_SLICES, home_info(
                    2, 0, 0, home), 1);
    clear_errors();
  endtask

  // A request sent without a credit: timing and enable at every size, and priority over SRSP
  // and WDAT where a slice is missing
  task automatic test_err_proto_timing();
    l2_done_t d;
    addr_t extra;
    int sent[MAX_CORES];
    longint unsigned t0;
    bit missing;
    addr_t dropped[$];
    addr_t kept[2];
    clear_errors();
    wait_quiet();
    missing = P_SLICES < (1 << tb_slice_w);
    if (missing) proto_missing_slice();
    give_evict_lines(2, kept);

    // Hold every fill so that slice 0 stops taking requests, and leave cores 0 and 1 with no
    // credit
    mem_hold = 1;
    for (int c = 2; c < C; c++) begin
      sent[c] = 16;
      for (int n = 0; n < 16; n++) l2_req(c, REQ_READ_SHARED, line_in_set(16 * c + n, 0, 0));
    end
    tick(300);
    for (int c = 0; c < 2; c++) begin
      sent[c] = 15;
      for (int n = 0; n < 15; n++) l2_req(c, REQ_READ_SHARED, line_in_set(200 + 16 * c + n, 0, 0));
      l2_req(c, REQ_EVICT, kept[c]);
    end
    t0 = cycle;
    while ((l2_credits[0] != 0 || l2_credits[1] != 0 || l2_cmd_q[0].size() != 0 ||
            l2_cmd_q[1].size() != 0) && cycle - t0 < 3000)
      tick();
    tick(50);
    $display("[%0d] cores 0 and 1 hold %0d and %0d request credits", cycle, l2_credits[0],
             l2_credits[1]);
    check(l2_credits[0] == 0 && l2_credits[1] == 0, "cores 0 and 1 never ran out of credits");

    // Stop the port checks that these requests break on purpose, because their counts stay off
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[0].a_req_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[0].a_one_per_line);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[0].a_l2_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[0].a_slot_lost);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[1].a_req_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_isl_llc_ports_sva.g_core[1].a_one_per_line);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[1].a_l2_credits);
    $assertoff(0, isl_llc_tb.u_dut.u_xbar.u_req.u_isl_xbar_req_sva.g_core[1].a_slot_lost);

    // Use sets that no held request uses at any size
    extra = line_in_set(P_SETS - 2, 0, 0);
    $display("[%0d] core 0 sends a ReadUnique of %h without a credit, PROTO enabled", cycle, extra);
    set_enable(32'h3F);
    fork
      force_requests(C'(1), extra, REQ_READ_UNIQUE, 11);
      proto_watch();
    join
    proto_timing_check("a request without a credit", 1);
    proto_log_check("a request without a credit", ERR_KIND_NO_CREDIT, slice_of(extra), {
                    4'd0, 1'b0, 3'(REQ_READ_UNIQUE), 4'd0, 4'd11}, 0);
    clear_errors();

    $display("[%0d] core 1 sends a ReadShared without a credit, PROTO disabled", cycle);
    set_enable(32'h1F);
    fork
      force_requests(C'(2), extra + 16, REQ_READ_SHARED, 6);
      proto_watch();
    join
    proto_timing_check("a request without a credit with PROTO disabled", 0);
    tick(40);
    check(irq === 1'b0, "irq rose with ERR_ENABLE.PROTO clear");
    expect_status(6'h20, "PROTO kept with its enable clear");
    proto_log_check("a request without a credit", ERR_KIND_NO_CREDIT, slice_of(extra + 17), {
                    4'd1, 1'b0, 3'(REQ_READ_SHARED), 4'd0, 4'd6}, 0);
    set_enable(32'h3F);
    clear_errors();

    // Requests come first, from the lowest core
    $display("[%0d] requests from cores 1 and 0 without credits in one cycle", cycle);
    fork
      force_requests(C'(3), extra + 32, REQ_READ_SHARED, 2);
      if (missing)
        force_srsp_wdat(C'(1) << 2, SRSP_ACK, C'(1) << 3, home_tag(P_SLICES, HOME_SNOOP, 1));
    join
    tick(10);
    proto_log_check(missing ? "requests, SRSP and WDAT in one cycle" : "two requests in one cycle",
                    ERR_KIND_NO_CREDIT, slice_of(extra + 32), {
                    4'd0, 1'b0, 3'(REQ_READ_SHARED), 4'd0, 4'd2}, 1);
    clear_errors();
    dropped  = '{extra, extra + 17, extra + 32, extra + 33};

    // Let the fills go and collect every answer
    mem_hold = 0;
    collect_held(sent, 2);
    wait_quiet();
    tick(100);
    foreach (dropped[k])
      check(!r_beat_cycle.exists(dropped[k] * 2) && !r_beat_cycle.exists(dropped[k] * 2 + 1),
            $sformatf("request without a credit for %h was served", dropped[k]));
    flush_all();
    clear_errors();
    keeps_working("requests without a credit");
  endtask

  // Double-bit errors under random traffic, with every poisoned beat predicted by the model
  localparam int MON_LINE_W = P_PA - 6;
  int unsigned mon_open[addr_t];
  longint unsigned mon_touch[addr_t];
  addr_t mon_txn_line[C][16];
  longint unsigned psn_first[addr_t];
  int unsigned psn_responses;
  int unsigned psn_beats;
  int unsigned psn_w_beats;
  addr_t psn_first_line;
  longint unsigned psn_first_cycle;
  bit uncorr_mon_on;
  bit uncorr_inject_on;
  bit [1:0] uncorr_beats[addr_t];
  addr_t uncorr_order[$];
  bit uncorr_stale[addr_t];

  // Follow requests, responses, snoops and memory writes at the ports
  task automatic uncorr_monitor();
    addr_t aw_line[MAX_SLICES][$];
    int w_beat[MAX_SLICES];
    foreach (w_beat[s]) w_beat[s] = 0;
    psn_first_cycle = 0;
    while (uncorr_mon_on) begin
      tick();
      for (int c = 0; c < C; c++) begin
        if (isl_llc_tb.req_valid[c]) begin
          addr_t x;
          x = addr_t'(isl_llc_tb.req_addr[c*MON_LINE_W+:MON_LINE_W]);
          mon_txn_line[c][isl_llc_tb.req_txid[c*TXID_W+:TXID_W]] = x;
          mon_open[x] = mon_open.exists(x) ? mon_open[x] + 1 : 1;
          mon_touch[x] = cycle;
        end
        if (isl_llc_tb.snp_valid[c])
          mon_touch[addr_t'(isl_llc_tb.snp_addr[c*MON_LINE_W+:MON_LINE_W])] = cycle;
        if (isl_llc_tb.rdat_valid[c]) begin
          addr_t x;
          isl_line_rec rec;
          x = mon_txn_line[c][isl_llc_tb.rdat_txid[c*TXID_W+:TXID_W]];
          mon_touch[x] = cycle;
          if (isl_llc_tb.rdat_poison[c]) begin
            psn_beats++;
            if (!psn_first.exists(x)) begin
              psn_first[x] = cycle;
              $display("[%0d] core %0d receives line %h poisoned for the first time", cycle, c, x);
            end
            if (psn_first_cycle == 0) begin
              psn_first_cycle = cycle;
              psn_first_line  = x;
              fork
                begin
                  tick(4);
                  check(irq === 1'b1, "irq low four cycles after the first poisoned beat");
                end
              join_none
            end
          end
          if (isl_llc_tb.rdat_last[c]) begin
            if (mon_open.exists(x) && mon_open[x] != 0) mon_open[x]--;
            rec = ref_model.get(x);
            if (isl_llc_tb.rdat_op[c*RSP_OP_W+:RSP_OP_W] == RSP_DATA && rec.psn != 0)
              psn_responses++;
          end
        end
      end
      foreach (stash_busy[x]) mon_touch[x] = cycle;
      if (uncorr_order.size() == 0) check(irq !== 1'b1, "irq high before any error was injected");

      // Count poisoned memory write beats. The memory model checks each write's poison against
      // the reference model.
      for (int s = 0; s < P_SLICES; s++) begin
        if (isl_llc_tb.m_awvalid[s] && isl_llc_tb.m_awready[s])
          aw_line[s].push_back(addr_t'(isl_llc_tb.m_awaddr[s*P_PA+:P_PA]) >> 6);
        if (isl_llc_tb.m_wvalid[s] && isl_llc_tb.m_wready[s]) begin
          if (aw_line[s].size() == 0) begin
            fail($sformatf("memory %0d: W beat before its AW", s));
            continue;
          end
          if (isl_llc_tb.m_wuser[s]) psn_w_beats++;
          w_beat[s]++;
          if (isl_llc_tb.m_wlast[s]) begin
            void'(aw_line[s].pop_front());
            w_beat[s] = 0;
          end
        end
      end
    end
  endtask

  // Lines that stay resident: their set in their slice holds no more pool lines than ways
  function automatic void uncorr_candidates(addr_t extra[$], output addr_t safe[$]);
    int unsigned per_set[string];
    addr_t every[$];
    every = all_lines;
    foreach (extra[i]) every.push_back(extra[i]);
    foreach (every[i]) begin
      string key;
      key = $sformatf("%0d %0d", slice_of(every[i]), set_of(every[i]));
      per_set[key] = per_set.exists(key) ? per_set[key] + 1 : 1;
    end
    safe.delete();
    foreach (core_pool[i]) begin
      string key;
      key = $sformatf("%0d %0d", slice_of(core_pool[i]), set_of(core_pool[i]));
      if (per_set[key] <= P_WAYS) safe.push_back(core_pool[i]);
    end
  endfunction

  // Put a double-bit error into one or two words of a line that is in the data array and has
  // had no transaction at the ports for 50 cycles. The first error goes into a line that no
  // core holds and that is never evicted, and stays alone until a core has read it, so that
  // it is the one logged. Later errors go into any line.
  task automatic uncorr_injector(addr_t safe[$], int unsigned limit);
    isl_rng g;
    int unsigned wait_cycles;
    longint unsigned last_note;
    g = new(rng_seed(610));
    wait_cycles = 250;
    last_note = cycle;
    while (uncorr_order.size() < limit) begin
      int start;
      int held;
      int busy;
      int absent;
      tick(wait_cycles);
      wait_cycles = 20;
      if (!uncorr_inject_on) break;

      if (uncorr_order.size() == 1 && !psn_first.exists(uncorr_order[0])) continue;

      // Let the private caches grow once the first error has been read
      if (uncorr_order.size() == 1) begin
        l2_cap = 48;
        safe = all_lines;
      end
      start  = int'(g.next() % safe.size());
      held   = 0;
      busy   = 0;
      absent = 0;
      for (int tries = 0; tries < safe.size(); tries++) begin
        addr_t x;
        data_loc_t loc;
        bit idle;
        bit dirty_copy;
        bit [1:0] beats;
        int words[$];
        x = safe[(start+tries)%safe.size()];
        if (uncorr_beats.exists(x) || uncorr_stale.exists(x)) continue;
        idle = (!mon_open.exists(x) || mon_open[x] == 0) &&
            (!mon_touch.exists(x) || cycle - mon_touch[x] >= 50);
        if (!idle) begin
          busy++;
          continue;
        end
        dirty_copy = 0;
        for (int c = 0; c < C; c++) begin
          if (uncorr_order.size() == 0 && ref_model.state_of(c, x) != ST_I) idle = 0;
          if (ref_model.state_of(c, x) == ST_M) dirty_copy = 1;
        end
        if (!idle) begin
          held++;
          continue;
        end
        if (!find_line_data(x, ref_model.cur(x), loc)) begin
          absent++;
          continue;
        end
        words.push_back(int'(g.next() % 8));
        if (g.next() % 2) words.push_back((words[0] + 1 + int'(g.next() % 7)) % 8);
        beats = 0;
        foreach (words[k]) begin
          int b1;
          int b2;
          b1 = int'(g.next() % 64);
          b2 = (b1 + 1 + int'(g.next() % 63)) % 64;
          loc.ram.flip(loc.index, data_offs[words[k]] + b1);
          loc.ram.flip(loc.index, data_offs[words[k]] + b2);
          beats[words[k]/4] = 1;
        end

        // A core that holds the line modified has the only current copy, so the error hits
        // stale data that the core's write-back or snoop data replaces before anyone reads it
        if (dirty_copy) begin
          uncorr_stale[x] = 1;
          $display("[%0d] double-bit error in stale line %h, modified in a core", cycle, x);
        end else begin
          foreach (words[k]) ref_model.poison_beat(x, words[k] / 4);
          uncorr_beats[x] = beats;
          uncorr_order.push_back(x);
          $display("[%0d] double-bit error %0d in line %h, %0d words, poisoned beats %b, held by %0d cores",
                   cycle, uncorr_order.size(), x, words.size(), beats, holders(x));
        end
        wait_cycles = 250 + int'(g.next() % 400);
        break;
      end

      // Report now and then why no line could take an error
      if (wait_cycles == 20 && cycle - last_note >= 2000) begin
        $display("[%0d] no line to poison: %0d held or busy (%0d busy), %0d not in the data array",
                 cycle, held, busy, absent);
        last_note = cycle;
      end
    end
  endtask

  function automatic int holders(addr_t x);
    int n;
    n = 0;
    for (int c = 0; c < C; c++) if (ref_model.state_of(c, x) != ST_I) n++;
    return n;
  endfunction

  task automatic test_err_uncorr_random();
    bit [31:0] v;
    addr_t first;
    addr_t extra[$];
    addr_t safe[$];
    data_loc_t loc;
    bit first_ok;
    clear_errors();

    // Learn the data layout from one line first
    first = err_line(731, 0);
    install_clean(first, 0);
    check(find_line_data(first, ref_model.cur(first), loc),
          "first line not found in the data array");
    make_pools(64, 4);
    extra.push_back(first);
    for (int sl = 0; sl < P_SLICES; sl++) extra.push_back(line_in_set(P_SETS - 1, sl, 40));
    uncorr_candidates(extra, safe);
    $display("[%0d] %0d of %0d core lines stay resident and may take the first error", cycle,
             safe.size(), core_pool.size());
    check(safe.size() >= 16, "too few resident lines for the first error");
    mem_ready_pct = 70;
    stash_ready_pct = 80;

    // Small private caches leave lines that no core holds, for the first error
    l2_cap = 12;
    uncorr_mon_on = 1;
    uncorr_inject_on = 1;
    fork
      uncorr_monitor();
      uncorr_injector(safe, 20);
    join_none
    run_random(run_cycles);
    uncorr_inject_on = 0;
    flush_all();
    read_back(all_lines);
    tick(20);

    // Every poisoned line was read poisoned, and only UNCORR was raised
    $display("[%0d] %0d lines poisoned, %0d poisoned responses, %0d poisoned beats", cycle,
             uncorr_order.size(), psn_responses, psn_beats);
    check(uncorr_order.size() >= 6, $sformatf(
          "only %0d double-bit errors injected", uncorr_order.size()));

    // A line whose poison was never read must have lost it to a store, a stash or a refill
    // from memory, which the model follows. The read-back above reads every line.
    begin
      int unsigned read_poisoned;
      int unsigned replaced;
      read_poisoned = 0;
      replaced = 0;
      foreach (uncorr_order[i]) begin
        addr_t x;
        isl_line_rec rec;
        x = uncorr_order[i];
        rec = ref_model.get(x);
        if (psn_first.exists(x)) read_poisoned++;
        else begin
          replaced++;
          check(rec.psn == 0, $sformatf(
                "poisoned line %h never reached a core poisoned", x));
        end
      end
      $display("[%0d] %0d poisoned lines read poisoned, %0d replaced before a read, %0d errors in stale lines",
               cycle, read_poisoned, replaced, uncorr_stale.num());
      foreach (psn_cleared[cause])
        $display("[%0d] %0d poisoned beats cleared by %s", cycle, psn_cleared[cause], cause);
      check(read_poisoned >= 3, $sformatf(
            "only %0d of %0d poisoned lines reached a core poisoned", read_poisoned,
            uncorr_order.size()));
    end
    foreach (psn_first[x])
      check(uncorr_beats.exists(x), $sformatf(
            "line %h, never given an error, reached a core poisoned", x));
    expect_status(6'h02, "after double-bit errors under random traffic");
    check(irq === 1'b1, "irq low with UNCORR set");

    // The first line read poisoned is logged, unless another one came within a few cycles
    first_ok = 1;
    foreach (psn_first[x])
      if (x != psn_first_line && psn_first[x] < psn_first_cycle + 16) begin
        $display("[%0d] line %h was also read poisoned %0d cycles after the first", cycle, x,
                 psn_first[x] - psn_first_cycle);
        first_ok = 0;
      end
    reg_read(REG_ERR_UNCORR_INFO, v);
    $display("[%0d] ERR_UNCORR_INFO reads %h, first poisoned line %h", cycle, v, psn_first_line);
    check(v[26:24] == 3'(ERR_UNCORR), $sformatf("UNCORR log KIND %0d", v[26:24]));
    if (first_ok)
      check_log("uncorrectable", REG_ERR_UNCORR_INFO, REG_ERR_UNCORR_ADDR, psn_first_line, 1);
    else check(v[31] && v[30], "UNCORR log not valid with overflow");

    final_memory_check();
    uncorr_mon_on = 0;
    tick(2);
    $display("[%0d] %0d poisoned beats written to memory", cycle, psn_w_beats);
    clear_errors();
  endtask

  bit wdat_mon_on;
  int unsigned wdat_psn_beats[MAX_CORES];

  // Count poisoned WDAT beats per core
  task automatic wdat_poison_monitor();
    while (wdat_mon_on) begin
      tick();
      for (int c = 0; c < C; c++)
      if (isl_llc_tb.wdat_valid[c] === 1'b1 && isl_llc_tb.wdat_poison[c] === 1'b1)
        wdat_psn_beats[c]++;
    end
  endtask

  // Poisoned write data with no RAM probe
  // A fill with RUSER poison gives a core one poisoned beat. The core stores to the line and
  // then writes it back or answers a snoop with it, so the poison returns on WDAT.
  task automatic test_err_wdat_poison();
    l2_done_t d;
    addr_t lines[$];
    int bad_beat[$];
    int unsigned writes[$];
    clear_errors();
    foreach (wdat_psn_beats[c]) wdat_psn_beats[c] = 0;
    wdat_mon_on = 1;
    fork
      wdat_poison_monitor();
    join_none

    for (int i = 0; i < 4; i++) begin
      addr_t x;
      int beat;
      int owner;
      int reader;
      int unsigned seen;
      x = err_line(80 + i, i % P_SLICES);
      beat = rnd(2);
      owner = i % C;
      reader = (i + 1) % C;

      // Poison one beat in memory and take the line unique
      mem_psn[x*2+beat] = 1'b1;
      ref_model.poison_beat(x, beat);
      l2_op(owner, REQ_READ_UNIQUE, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique of a line poisoned in memory");
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "fill of line %h poison %b, expected beat %0d only", x, d.psn, beat));

      // Clear the poison in memory, so that only a poisoned memory write sets it again
      // The line cannot be filled again, because a core or the dirty cache line holds it
      // from here on.
      mem_psn[x*2+beat] = 1'b0;
      l2_op(owner, CMD_STORE, x, d);
      check(ref_model.state_of(owner, x) == ST_M, $sformatf(
            "core %0d does not hold line %h dirty after its store", owner, x));
      seen = wdat_psn_beats[owner];

      // Write the line back, or leave it for the snoop of the next read
      if (i % 2 == 0) begin
        $display("[%0d] core %0d writes back line %h with beat %0d poisoned", cycle, owner, x,
                 beat);
        l2_op(owner, REQ_WRITE_BACK, x, d);
        expect_rsp(d, RSP_WRITE_GO, -1, "WriteBack of a poisoned line");
      end else begin
        $display("[%0d] core %0d holds line %h dirty with beat %0d poisoned for a snoop", cycle,
                 owner, x, beat);
      end

      // Read the line from another core
      l2_op(reader, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "read of a line written with poisoned WDAT");
      check(d.psn[beat] && !d.psn[beat^1], $sformatf(
            "read of line %h poison %b after poisoned WDAT, expected beat %0d only", x, d.psn, beat
            ));
      l2_op(reader, REQ_EVICT, x, d);
      if (ref_model.state_of(owner, x) != ST_I) l2_op(owner, REQ_EVICT, x, d);
      wait_quiet();
      tick(10);
      check(wdat_psn_beats[owner] == seen + 1, $sformatf(
            "core %0d sent %0d poisoned WDAT beats for line %h, expected 1",
            owner,
            wdat_psn_beats[owner] - seen,
            x
            ));
      lines.push_back(x);
      bad_beat.push_back(beat);
      writes.push_back(mem_line_writes.exists(x) ? mem_line_writes[x] : 0);
    end
    wdat_mon_on = 0;
    tick(2);
    expect_status(6'h00, "after poisoned write data");

    // Write every line to memory with its poison
    final_memory_check();
    foreach (lines[i]) begin
      addr_t x;
      x = lines[i];
      check((mem_line_writes.exists(x) ? mem_line_writes[x] : 0) == writes[i] + 1, $sformatf(
            "line %h written to memory %0d times after poisoned WDAT, expected once",
            x,
            (mem_line_writes.exists(
                x
            ) ? mem_line_writes[x] : 0) - writes[i]
            ));
      check(mem_read_psn(x * 2 + bad_beat[i]) && !mem_read_psn(x * 2 + (bad_beat[i] ^ 1)),
            $sformatf("memory poison of line %h wrong for bad beat %0d", x, bad_beat[i]));
    end
    clear_errors();
  endtask

  // A partial stash that writes all 32 bytes of a poisoned beat clears its poison, and one that
  // writes all but one byte keeps it
  task automatic test_err_stash_beat_poison();
    l2_done_t d;
    clear_errors();
    for (int i = 0; i < 8; i++) begin
      addr_t x;
      int c;
      int beat;
      bit whole;
      bit both;
      bit [1:0] poisoned;
      bit [1:0] want;
      data_loc_t loc;
      bit ok;
      isl_stash_txn t;
      bit [511:0] data;
      bit [63:0] strb;
      c = i % C;
      beat = i % 2;
      whole = ((i / 2) % 2) == 0;
      both = (i >= 4);
      x = err_line(560 + i, i % P_SLICES);
      if (i % 3 == 0) install_dirty(x, c);
      else install_clean(x, c);

      // Flip two bits of a word in the chosen beat, and in the other beat too in the second half
      ok = find_line_data(x, ref_model.cur(x), loc);
      check(ok, $sformatf("line %h not found in the data array", x));
      if (!ok) continue;
      poisoned = 2'b00;
      for (int b = 0; b < 2; b++) begin
        int word;
        if (b != beat && !both) continue;
        word = b * 4 + rnd(4);
        loc.ram.flip(loc.index, data_offs[word] + 3);
        loc.ram.flip(loc.index, data_offs[word] + 40);
        ref_model.poison_beat(x, b);
        poisoned[b] = 1'b1;
      end
      l2_op((c + 1) % C, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "read of a line with a double-bit error");
      check(d.psn == poisoned, $sformatf("line %h read with poison %b, expected %b", x, d.psn,
                                         poisoned));
      l2_op((c + 1) % C, REQ_EVICT, x, d);

      // Send a partial stash over the beat and a few bytes of the other one
      strb = '0;
      strb[beat*32+:32] = whole ? 32'hFFFF_FFFF : ~(32'h1 << rnd(32));
      strb[(beat^1)*32+:32] = 32'h0000_0F00;
      for (int w = 0; w < 8; w++) data[w*64+:64] = rng.next();
      t = new();
      t.id = i;
      t.addr = x << 6;
      t.len = 0;
      t.size = 6;
      t.burst = AXI_BURST_INCR;
      t.user = 8'h0;
      t.data.push_back(data);
      t.strb.push_back(strb);
      t.exp_resp = AXI_RESP_OKAY;
      t.build();
      $display("[%0d] partial stash over %s of poisoned beat %0d of line %h, poison %b", cycle,
               whole ? "all 32 bytes" : "31 bytes", beat, x, poisoned);
      stash_q.push_back(t);
      wait_stash(t);

      // The whole write clears the beat, the part write keeps it, and the other beat keeps its own
      want = poisoned;
      if (whole) want[beat] = 1'b0;
      l2_op((c + 2) % C, REQ_READ_SHARED, x, d, rnd(2));
      expect_rsp(d, RSP_DATA, -1, "read after the partial stash");
      check(d.psn == want, $sformatf("line %h after the stash has poison %b, expected %b", x,
                                     d.psn, want));
      l2_op((c + 2) % C, REQ_EVICT, x, d);
    end
    tick(10);
    clear_errors();
  endtask

  // Stray messages of several cores to one slice
  localparam int PROTO_KIND_NOT_OWED = 5;

  typedef struct {
    int core;
    int op;
    bit [15:0] home;
  } stray_t;

  logic [C-1:0] stray_srsp_valid;
  logic [C*SRSP_OP_W-1:0] stray_srsp_op;
  logic [C*ERR_HOME_W-1:0] stray_srsp_home;
  logic [C-1:0] stray_wdat_valid;
  logic [C*ERR_HOME_W-1:0] stray_wdat_home;
  logic [C-1:0] stray_wdat_beat;
  logic [C*BEAT_BITS-1:0] stray_wdat_data;

  function automatic stray_t stray(int core, int op, bit [15:0] home);
    stray_t m;
    m.core = core;
    m.op   = op;
    m.home = home;
    return m;
  endfunction

  // Drive SRSP messages of several cores in the current cycle, each with its own opcode and home,
  // in place of their L2s, which are idle
  task automatic force_stray_srsp(stray_t msgs[$]);
    stray_srsp_valid = '0;
    stray_srsp_op = '0;
    stray_srsp_home = '0;
    foreach (msgs[i]) begin
      stray_srsp_valid[msgs[i].core] = 1'b1;
      stray_srsp_op[msgs[i].core*SRSP_OP_W+:SRSP_OP_W] = SRSP_OP_W'(msgs[i].op);
      stray_srsp_home[msgs[i].core*ERR_HOME_W+:ERR_HOME_W] = ERR_HOME_W'(msgs[i].home);
    end
    force isl_llc_tb.srsp_valid = stray_srsp_valid;
    force isl_llc_tb.srsp_op = stray_srsp_op;
    force isl_llc_tb.srsp_home = stray_srsp_home;
    tick();
    release isl_llc_tb.srsp_valid;
    release isl_llc_tb.srsp_op;
    release isl_llc_tb.srsp_home;
  endtask

  // Drive one WDAT beat of one core with its home and data
  task automatic force_stray_wdat(int c, bit [15:0] home, int beat, beat_t data);
    stray_wdat_valid = C'(1) << c;
    stray_wdat_home = (C * ERR_HOME_W)'(home) << (c * ERR_HOME_W);
    stray_wdat_beat = C'(beat) << c;
    stray_wdat_data = '0;
    stray_wdat_data[c*BEAT_BITS+:BEAT_BITS] = data;
    force isl_llc_tb.wdat_valid = stray_wdat_valid;
    force isl_llc_tb.wdat_home = stray_wdat_home;
    force isl_llc_tb.wdat_beat = stray_wdat_beat;
    force isl_llc_tb.wdat_last = stray_wdat_beat;
    force isl_llc_tb.wdat_poison = '0;
    force isl_llc_tb.wdat_data = stray_wdat_data;
    tick();
    release isl_llc_tb.wdat_valid;
    release isl_llc_tb.wdat_home;
    release isl_llc_tb.wdat_beat;
    release isl_llc_tb.wdat_last;
    release isl_llc_tb.wdat_poison;
    release isl_llc_tb.wdat_data;
  endtask

  // Send stray messages, all in one cycle (gap 0) or gap cycles apart in the listed order, and
  // check that one PROTO log names the lowest core of the cycle or the first message sent
  task automatic stray_case(stray_t msgs[$], int gap, int slice, string what);
    stray_t logged;
    $display("[%0d] %s: %0d messages to slice %0d, %0d cycles apart", cycle, what, msgs.size(),
             slice, gap);
    if (gap == 0) begin
      force_stray_srsp(msgs);
      logged = msgs[0];
      foreach (msgs[i]) if (msgs[i].core < logged.core) logged = msgs[i];
    end else begin
      foreach (msgs[i]) begin
        stray_t one[$];
        one.push_back(msgs[i]);
        force_stray_srsp(one);
        if (i + 1 < msgs.size()) tick(gap - 1);
      end
      logged = msgs[0];
    end
    tick(10);
    check(irq === 1'b1, $sformatf("%s: no interrupt", what));
    expect_status(6'h20, what);
    proto_log_check(what, PROTO_KIND_NOT_OWED, slice, home_info(logged.core, 1, logged.op,
                                                                 logged.home), msgs.size() > 1);
    clear_errors();
  endtask

  // Stray answers of several cores that one slice finds in one cycle, or in turn
  task automatic test_err_proto_two_lanes();
    stray_t msgs[$];
    int gaps[3] = '{1, 2, 6};
    clear_errors();
    wait_quiet();

    // Send pairs of answers in one cycle to every slice, the higher core first
    for (int sl = 0; sl < P_SLICES; sl++) begin
      int low;
      int high;
      low  = sl % C;
      high = (sl + 5) % C;
      if (high < low) begin
        int swap;
        swap = low;
        low  = high;
        high = swap;
      end
      msgs.delete();
      msgs.push_back(stray(high, SRSP_COMP_ACK, home_tag(sl, HOME_GRANT, 40 + sl)));
      msgs.push_back(stray(low, SRSP_COMP_ACK, home_tag(sl, HOME_GRANT, 9 + sl)));
      stray_case(msgs, 0, sl, "two CompAcks not owed in one cycle");

      msgs.delete();
      msgs.push_back(stray(high, SRSP_ACK, home_tag(sl, HOME_SNOOP, 11)));
      msgs.push_back(stray(low, SRSP_ACK, home_tag(sl, HOME_SNOOP, 2 + sl)));
      stray_case(msgs, 0, sl, "two snoop answers not owed in one cycle");

      msgs.delete();
      msgs.push_back(stray(high, SRSP_COMP_ACK, home_tag(sl, HOME_GRANT, 21)));
      msgs.push_back(stray(low, SRSP_ACK, home_tag(sl, HOME_SNOOP, 3 + sl)));
      stray_case(msgs, 0, sl, "a CompAck and a snoop answer not owed in one cycle");
    end

    // Two snoop answers in different cycles, the higher core first. Both go to one unit, so
    // the slice finds them in the order they were sent.
    foreach (gaps[g]) begin
      int sl;
      sl = g % P_SLICES;
      msgs.delete();
      msgs.push_back(stray(6, SRSP_ACK, home_tag(sl, HOME_SNOOP, 7)));
      msgs.push_back(stray(1, SRSP_ACK, home_tag(sl, HOME_SNOOP, 9)));
      stray_case(msgs, gaps[g], sl, "two snoop answers not owed in turn");
    end

    // Send three answers in one cycle, each for another unit of the slice
    for (int sl = 0; sl < P_SLICES; sl++) begin
      msgs.delete();
      msgs.push_back(stray(7, SRSP_COMP_ACK, home_tag(sl, HOME_GRANT, 12)));
      msgs.push_back(stray(4, SRSP_RANGE_ACK, home_tag(sl, HOME_RANGE, 1)));
      msgs.push_back(stray(2 + sl % 2, SRSP_ACK, home_tag(sl, HOME_SNOOP, 5)));
      stray_case(msgs, 0, sl, "three answers not owed in one cycle");
    end
    msgs.delete();
    msgs.push_back(stray(5, SRSP_COMP_ACK, home_tag(0, HOME_GRANT, 2)));
    msgs.push_back(stray(3, SRSP_COMP_ACK, home_tag(0, HOME_GRANT, 3)));
    msgs.push_back(stray(0, SRSP_COMP_ACK, home_tag(0, HOME_GRANT, 4)));
    stray_case(msgs, 0, 0, "three CompAcks not owed in one cycle");
    keeps_working("stray answers of several cores");
  endtask

  // WDAT beats with a grant or range home tag are dropped, logged and change no line
  task automatic test_err_proto_wdat_home();
    addr_t lines[$];
    line_t earlier[$];
    l2_done_t d;
    beat_t junk;
    int kinds[2] = '{HOME_GRANT, HOME_RANGE};
    clear_errors();
    wait_quiet();
    for (int w = 0; w < BEAT_BITS / 64; w++) junk[w*64+:64] = 64'hA5A5_0F0F_5A5A_F0F0 ^ 64'(w);

    // Install and read a clean and a dirty line in every slice
    for (int sl = 0; sl < P_SLICES; sl++) begin
      addr_t x;
      x = err_line(760 + sl, sl);
      install_clean(x, sl % C);
      lines.push_back(x);
      x = err_line(770 + sl, sl);
      install_dirty(x, (sl + 1) % C);
      lines.push_back(x);
    end
    foreach (lines[i]) begin
      l2_op(i % C, REQ_READ_SHARED, lines[i], d);
      expect_rsp(d, RSP_DATA, -1, "read before the stray beats");
      earlier.push_back(d.data);
      l2_op(i % C, REQ_EVICT, lines[i], d);
    end
    wait_quiet();
    clear_errors();

    // Send one beat of each kind to each slice
    for (int sl = 0; sl < P_SLICES; sl++)
      foreach (kinds[k]) begin
        bit [15:0] home;
        int c;
        int beat;
        string what;
        c = (2 * sl + k + 1) % C;
        beat = (sl + k) % 2;
        home = home_tag(sl, kinds[k], kinds[k] == HOME_GRANT ? 17 + sl : k);
        what = $sformatf("WDAT beat %0d from core %0d with home %h (kind %0d)", beat, c, home,
                         kinds[k]);
        $display("[%0d] %s", cycle, what);
        force_stray_wdat(c, home, beat, junk);
        tick(10);
        check(irq === 1'b1, $sformatf("no interrupt after a %s", what));
        expect_status(6'h20, what);
        proto_log_check(what, PROTO_KIND_NOT_OWED, sl, home_info(c, 0, 0, home), 0);
        clear_errors();
      end

    // Send a grant-kind beat, then a range-kind beat without a clear
    begin
      bit [15:0] first_home;
      bit [15:0] second_home;
      int sl;
      sl = (P_SLICES - 1);
      first_home = home_tag(sl, HOME_GRANT, 33);
      second_home = home_tag(sl, HOME_RANGE, 0);
      $display("[%0d] grant-kind beat from core 6, range-kind beat from core 1 three cycles later",
               cycle);
      force_stray_wdat(6, first_home, 0, junk);
      tick(2);
      force_stray_wdat(1, second_home, 1, ~junk);
      tick(10);
      expect_status(6'h20, "two stray WDAT beats");
      proto_log_check("two stray WDAT beats", PROTO_KIND_NOT_OWED, sl, home_info(6, 0, 0,
                                                                                 first_home), 1);
      clear_errors();
    end

    // Read every line again
    begin
      int unchanged;
      unchanged = 0;
      foreach (lines[i]) begin
        l2_op((i + 3) % C, REQ_READ_SHARED, lines[i], d);
        expect_rsp(d, RSP_DATA, -1, "read after the stray beats");
        check(d.data == earlier[i] && d.psn == 2'b00, $sformatf(
              "line %h changed after stray WDAT beats", lines[i]));
        if (d.data == earlier[i] && d.psn == 2'b00) unchanged++;
        l2_op((i + 3) % C, REQ_EVICT, lines[i], d);
      end
      $display("[%0d] %0d of %0d lines read as before the stray beats", cycle, unchanged,
               lines.size());
    end
    wait_quiet();
    expect_status(6'h00, "after the reads");
    keeps_working("stray WDAT beats");
  endtask

  // Dropped scrub log registers
  localparam bit [11:0] SCRUB_COUNT_REG = 12'h234;
  localparam bit [11:0] SCRUB_ADDR_REG = 12'h238;
  localparam int SCRUB_ERR_LINES = 16;
  localparam int SCRUB_FILL_LINES = 8;
  localparam int SCRUB_ROUNDS = 4;

  task automatic corr_count(output int unsigned n);
    bit [31:0] v;
    reg_read(REG_ERR_CORR_COUNT, v);
    n = v[15:0];
  endtask

  // Count the requests that reach one slice while the flag is set
  bit scrub_load_on;
  int unsigned scrub_load_reqs;
  int unsigned scrub_load_cycles;

  task automatic scrub_load_watch(int sl);
    scrub_load_reqs = 0;
    scrub_load_cycles = 0;
    while (scrub_load_on) begin
      tick();
      scrub_load_cycles++;
      for (int c = 0; c < C; c++)
        if (isl_llc_tb.req_valid[c] === 1'b1 &&
            slice_of(addr_t'(isl_llc_tb.req_addr[c*(P_PA-6)+:(P_PA-6)])) == sl)
          scrub_load_reqs++;
    end
  endtask

  // Queue rounds of misses that are stored to and written back, on fresh lines of one slice
  task automatic scrub_queue_load(int sl, int rounds);
    for (int c = 0; c < C; c++)
      for (int round = 0; round < rounds; round++) begin
        addr_t lines[$];
        for (int i = 0; i < SCRUB_FILL_LINES; i++) lines.push_back(err_line(820 + 10 * c + i, sl));
        foreach (lines[i]) l2_req(c, REQ_READ_UNIQUE, lines[i]);
        foreach (lines[i]) l2_req(c, CMD_STORE, lines[i]);
        foreach (lines[i]) l2_req(c, REQ_WRITE_BACK, lines[i]);
      end
  endtask

  task automatic test_err_scrub_drop();
    addr_t errs[$];
    addr_t dropped[$];
    longint unsigned first_beat[addr_t];
    int err_core[addr_t];
    data_loc_t loc;
    l2_done_t d;
    bit ok;
    bit [31:0] count_reg;
    bit [31:0] addr_reg;
    bit [31:0] v;
    int unsigned corr;
    int sl;
    int logged;
    int in_flight;
    int gaps[5] = '{0, 1, 2, 4, 7};
    clear_errors();
    wait_quiet();
    sl = 1 % P_SLICES;

    // Install error lines in one slice
    for (int i = 0; i < SCRUB_ERR_LINES; i++) begin
      errs.push_back(err_line(800 + i, sl));
      install_clean(errs[i], i % C);
    end
    foreach (errs[i]) begin
      inject_data(errs[i], rnd(8), rnd(64), -1, loc, ok);
      if (ok) $display("[%0d] single-bit error in line %h", cycle, errs[i]);
    end
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    clear_errors();

    // Load the slice with fills and WriteBacks from every core, then put the error reads at
    // the head of every queue. Installs and WriteBack data go ahead of scrubs, so the scrubs
    // of the error reads must pend while the fills of the first round land.
    $display("[%0d] every core sends misses and WriteBacks to slice %0d, then reads %0d error lines",
             cycle, sl, SCRUB_ERR_LINES);
    l2_req_gap = 0;
    scrub_load_on = 1;
    fork
      scrub_load_watch(sl);
    join_none
    scrub_queue_load(sl, SCRUB_ROUNDS);
    tick(60);
    foreach (errs[i]) begin
      l2_cmd_t x;
      x.op   = REQ_READ_SHARED;
      x.line = errs[i];
      x.beat = rnd(2);
      x.part = 0;
      err_core[errs[i]] = i % C;
      l2_cmd_q[i%C].push_front(x);
    end
    for (int c = 0; c < C; c++)
      for (int n = 0; n < 3 * SCRUB_ROUNDS * SCRUB_FILL_LINES + SCRUB_ERR_LINES / C; n++) begin
        l2_wait(c, d);
        if (d.op == REQ_READ_SHARED && err_core.exists(d.line)) begin
          check(d.data == ref_model.cur(d.line) && d.psn == 2'b00, $sformatf(
                "line %h not corrected under load", d.line));
          first_beat[d.line] = d.first;
        end
      end
    scrub_load_on = 0;
    check(first_beat.num() == SCRUB_ERR_LINES, $sformatf(
          "%0d of %0d error lines read under load", first_beat.num(), SCRUB_ERR_LINES));
    $display("[%0d] slice %0d was sent %0d requests in %0d cycles", cycle, sl, scrub_load_reqs,
             scrub_load_cycles);
    foreach (errs[i]) l2_req(i % C, REQ_EVICT, errs[i]);
    wait_quiet();
    for (int c = 0; c < C; c++) l2_done_q[c].delete();
    l2_req_gap = 2;
    tick(20);
    corr_count(corr);
    check(corr == SCRUB_ERR_LINES, $sformatf(
          "%0d corrected errors counted for %0d lines read once", corr, SCRUB_ERR_LINES));
    reg_read(SCRUB_COUNT_REG, count_reg);
    reg_read(SCRUB_ADDR_REG, addr_reg);
    $display("[%0d] ERR_SCRUB_COUNT %h, ERR_SCRUB_ADDR %h after the burst", cycle, count_reg,
             addr_reg);

    // Read each error line alone and note those corrected again
    foreach (errs[i]) begin
      int unsigned count_was;
      int unsigned count_now;
      corr_count(count_was);
      l2_op(i % C, REQ_READ_SHARED, errs[i], d);
      check(d.data == ref_model.cur(errs[i]), $sformatf("line %h read alone not corrected", errs[i]
            ));
      l2_op(i % C, REQ_EVICT, errs[i], d);
      tick(20);
      corr_count(count_now);
      if (count_now > count_was) dropped.push_back(errs[i]);
      $display("[%0d] line %h, first beat at %0d under load, %s", cycle, errs[i],
               first_beat[errs[i]], count_now > count_was ? "corrected again" : "scrubbed");
    end
    $display("[%0d] %0d of %0d scrubs dropped", cycle, dropped.size(), SCRUB_ERR_LINES);
    check(dropped.size() != 0, "no scrub was dropped, so the stimulus missed its case");

    // Check count, overflow and the logged line
    check(count_reg[31] == (dropped.size() != 0), $sformatf(
          "ERR_SCRUB_COUNT VALID %0d with %0d scrubs dropped", count_reg[31], dropped.size()));
    check(count_reg[15:0] == 16'(dropped.size()), $sformatf(
          "ERR_SCRUB_COUNT COUNT %0d, %0d lines kept their error", count_reg[15:0], dropped.size()));
    check(count_reg[30] == (dropped.size() > 1), $sformatf(
          "ERR_SCRUB_COUNT OVERFLOW %0d with %0d scrubs dropped", count_reg[30], dropped.size()));
    logged = -1;
    foreach (dropped[i]) if (32'(dropped[i]) == addr_reg) logged = i;
    check(logged >= 0, $sformatf("ERR_SCRUB_ADDR %h names no line whose scrub was dropped",
                                 addr_reg));
    if (logged >= 0) begin
      check(count_reg[21:20] == 2'(sl) && count_reg[19:16] == 4'(line_hi(dropped[logged])),
            $sformatf("ERR_SCRUB_COUNT SLICE %0d LINE_HI %h for line %h", count_reg[21:20],
                      count_reg[19:16], dropped[logged]));
      foreach (dropped[i])
        if (first_beat[dropped[i]] < first_beat[dropped[logged]])
          $display("[%0d] note: line %h, dropped too, reached its core %0d cycles earlier",
                   cycle, dropped[i], first_beat[dropped[logged]] - first_beat[dropped[i]]);
    end
    reg_read(SCRUB_COUNT_REG, v);
    check(v == count_reg, $sformatf("ERR_SCRUB_COUNT went from %h to %h on quiet reads",
                                    count_reg, v));

    $display("[%0d] clearing CORR clears the count and re-arms the log", cycle);
    reg_write(REG_ERR_STATUS, 32'h1 << ERR_CORR);
    tick(4);
    reg_read(SCRUB_COUNT_REG, v);
    check(v[15:0] == 0 && !v[30] && !v[31], $sformatf(
          "ERR_SCRUB_COUNT reads %h after CORR was cleared", v));
    clear_errors();

    // Race stashes with corrected reads of their lines
    in_flight = 0;
    for (int kind = 0; kind < 2; kind++)
      foreach (gaps[g]) begin
        addr_t x;
        isl_stash_txn t;
        int a;
        a = (kind + g) % C;
        x = err_line(860 + 8 * kind + g, (kind + g) % P_SLICES);
        install_clean(x, (a + 3) % C);
        inject_data(x, rnd(8), rnd(64), -1, loc, ok);
        if (!ok) continue;
        $display("[%0d] %s stash of %h, then a read %0d cycles later", cycle, kind == 0 ? "full" :
                 "partial", x, gaps[g]);
        dr8_watch_on = 1;
        fork
          dr8_watch(loc, ref_model.cur(x), a);
        join_none
        t = (kind == 0) ? full_stash(x, 1, g, 0) : partial_stash(x, g);
        stash_q.push_back(t);
        tick(gaps[g]);
        l2_req(a, REQ_READ_SHARED, x, rnd(2));
        l2_wait(a, d);
        expect_rsp(d, RSP_DATA, -1, "read racing a stash");
        wait_stash(t);
        stash_busy.delete(x);
        l2_op(a, REQ_EVICT, x, d);
        wait_quiet();
        tick(30);
        dr8_watch_on = 0;
        tick(2);
        corr_count(corr);
        reg_read(SCRUB_COUNT_REG, v);
        $display("[%0d] %0d corrected, stash sent at %0d, scrub at %0d, ERR_SCRUB_COUNT %h", cycle,
                 corr, t.t_last_w, dr8_scrub_at, v);
        if (corr != 0 && (dr8_scrub_at == 0 || t.t_last_w < dr8_scrub_at)) in_flight++;
        check(v[15:0] == 0 && !v[30] && !v[31], $sformatf(
              "ERR_SCRUB_COUNT reads %h after a scrub of line %h met a newer write", v, x));
        l2_op((a + 1) % C, REQ_READ_SHARED, x, d);
        check(d.data == ref_model.cur(x), $sformatf("read of line %h lost the newer write", x));
        l2_op((a + 1) % C, REQ_EVICT, x, d);
        clear_errors();
      end
    $display("[%0d] the stash was on its way while a scrub was pending in %0d cases", cycle,
             in_flight);
    check(in_flight != 0, "no stash was sent while a scrub was pending");
  endtask

  `ISL_TEST("err_ecc_corr", test_err_ecc_corr())
  `ISL_TEST("err_ecc_uncorr", test_err_ecc_uncorr())
  `ISL_TEST("err_ecc_random", test_err_ecc_random())
  `ISL_TEST("err_dr8", test_err_dr8())
  `ISL_TEST("err_dr1", test_err_dr1())
  `ISL_TEST("err_stash_decerr", test_err_stash_decerr())
  `ISL_TEST("err_parity", test_err_parity())
  `ISL_TEST("err_occupancy", test_err_occupancy())
  `ISL_TEST("err_proto", test_err_proto())
  `ISL_TEST("err_no_credit", test_err_no_credit())
  `ISL_TEST("err_proto_timing", test_err_proto_timing())
  `ISL_TEST("err_uncorr_random", test_err_uncorr_random())
  `ISL_TEST("err_wdat_poison", test_err_wdat_poison())
  `ISL_TEST("err_stash_beat_poison", test_err_stash_beat_poison())
  `ISL_TEST("err_proto_two_lanes", test_err_proto_two_lanes())
  `ISL_TEST("err_proto_wdat_home", test_err_proto_wdat_home())
  `ISL_TEST("err_scrub_drop", test_err_scrub_drop())

`endif




