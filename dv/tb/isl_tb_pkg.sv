// Isotherm LLC testbench package

package isl_tb_pkg;

  `include "isl_defs.vh"

  typedef bit [LINE_BITS-1:0] line_t;
  typedef bit [BEAT_BITS-1:0] beat_t;
  typedef longint unsigned addr_t;

  // Line states held by an L2 model
  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_E = 2;
  localparam int ST_M = 3;
  localparam int ST_RO = 4;

  // Directed L2 commands beyond the raw REQ opcodes
  localparam int CMD_STORE = 8;
  localparam int CMD_LOAD = 9;
  localparam int CMD_FLUSH = 10;

  localparam int MAX_CORES = 8;
  localparam int MAX_SLICES = 4;

  // Sizes of the design under test
  int unsigned tb_cores = 8;
  int unsigned tb_offers = 8;
  int unsigned tb_slices = 4;
  int unsigned tb_line_w = 34;
  int unsigned tb_slice_w = 2;
  int unsigned tb_set_w = 11;

  // Run state
  longint unsigned cycle;
  bit [63:0] seed_base = 64'h1234_5678_9ABC_DEF1;
  int unsigned pass_count;
  int unsigned fail_count;
  int unsigned print_limit = 40;
  longint unsigned last_progress;
  bit dump_state;

  // Report one failed check
  function automatic void fail(string msg);
    fail_count++;
    if (fail_count <= print_limit) $display("[%0d] ERROR %s", cycle, msg);
    if (fail_count == print_limit) $display("[%0d] further failures not printed", cycle);
  endfunction

  // Report one passed check
  function automatic void pass();
    pass_count++;
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) pass_count++;
    else fail(msg);
  endfunction

  // Xorshift generator, one object per model so the streams do not depend on scheduling
  class isl_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = (seed == 0) ? 64'h1 : seed;
    endfunction

    function bit [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      bit [63:0] x;
      x = next();
      if (n == 0) return 0;
      return int'(x % n);
    endfunction
  endclass

  function automatic bit [63:0] rng_seed(int unsigned salt);
    isl_rng g;
    bit [63:0] x;
    g = new(seed_base ^ (64'h9E37_79B9_7F4A_7C15 * (salt + 1)));
    x = g.next();
    x = g.next();
    return x;
  endfunction

  // Mix a 64-bit value
  function automatic bit [63:0] mix64(bit [63:0] x);
    x ^= x >> 33;
    x *= 64'hFF51_AFD7_ED55_8CCD;
    x ^= x >> 33;
    x *= 64'hC4CE_B9FE_1A85_EC53;
    x ^= x >> 33;
    return x;
  endfunction

  // Memory contents before any write
  function automatic line_t init_line(addr_t line);
    line_t v;
    for (int w = 0; w < 8; w++) v[w*64+:64] = mix64({line[55:0], w[7:0]});
    return v;
  endfunction

  function automatic beat_t init_beat(addr_t beat_addr);
    line_t v;
    v = init_line(beat_addr >> 1);
    return beat_addr[0] ? v[511:256] : v[255:0];
  endfunction

  // Slice of a line address
  function automatic int unsigned slice_of(addr_t line);
    int unsigned s;
    addr_t rest;
    if (tb_slices <= 1) return 0;
    s = 0;
    rest = line & ((64'd1 << tb_line_w) - 1);
    while (rest != 0) begin
      s ^= int'(rest & ((64'd1 << tb_slice_w) - 1));
      rest >>= tb_slice_w;
    end
    return s;
  endfunction

  function automatic int unsigned set_of(addr_t line);
    return int'(line & ((64'd1 << tb_set_w) - 1));
  endfunction

  // Line with a chosen set and slice, the n-th such line
  function automatic addr_t line_in_set(int unsigned set, int unsigned slice, int unsigned n);
    addr_t line;
    int unsigned found;
    found = 0;

    // Refuse a set past the array, whose bits would fall into the tag and repeat a line
    if (set >= (1 << tb_set_w)) begin
      $fatal(1, "line_in_set: set %0d is past the %0d sets", set, 1 << tb_set_w);
    end
    for (addr_t tag = 1; tag < 64'd1 << 20; tag++) begin
      line = (tag << tb_set_w) | set;
      if (slice_of(line) == slice) begin
        if (found == n) return line;
        found++;
      end
    end
    return 0;
  endfunction

  // Memory image shared by the memory models
  beat_t mem_img[addr_t];
  bit mem_psn[addr_t];

  function automatic beat_t mem_read(addr_t beat_addr);
    if (mem_img.exists(beat_addr)) return mem_img[beat_addr];
    return init_beat(beat_addr);
  endfunction

  function automatic bit mem_read_psn(addr_t beat_addr);
    if (mem_psn.exists(beat_addr)) return mem_psn[beat_addr];
    return 0;
  endfunction

  // Poisoned beats cleared, by cause
  int unsigned psn_cleared[string];

  function automatic void count_cleared(string cause, bit [1:0] old_psn, bit [1:0] new_psn);
    for (int b = 0; b < 2; b++)
    if (old_psn[b] && !new_psn[b])
      psn_cleared[cause] = psn_cleared.exists(cause) ? psn_cleared[cause] + 1 : 1;
  endfunction

  // Per-line record of the reference model
  class isl_line_rec;
    line_t value;
    bit pend;
    line_t pend_val;
    line_t pend_bytes;
    bit [63:0] pend_mask;
    bit [1:0] pend_psn;
    bit [1:0] psn;
    bit [1:0] copy_psn[MAX_CORES];
    int psn_ver;
    longint unsigned psn_cycle;
    line_t hist[$];
    bit [1:0] hist_psn[$];
    int hist_base;
    int mem_ver;
    int st[MAX_CORES];
    bit [MAX_CORES-1:0] stash_holders;
  endclass

  // Transaction-level reference model of line contents and ownership
  class isl_ref;
    isl_line_rec rec[addr_t];
    int unsigned hist_limit = 64;

    function isl_line_rec get(addr_t line);
      isl_line_rec r;
      if (!rec.exists(line)) begin
        r = new();
        r.value = from_memory(line);
        r.psn = {mem_read_psn(line * 2 + 1), mem_read_psn(line * 2)};
        r.psn_ver = -1;
        r.hist.push_back(r.value);
        r.hist_psn.push_back(r.psn);
        r.hist_base = 0;
        r.mem_ver   = 0;
        rec[line]   = r;
      end
      return rec[line];
    endfunction

    function line_t from_memory(addr_t line);
      return {mem_read(line * 2 + 1), mem_read(line * 2)};
    endfunction

    function line_t cur(addr_t line);
      return get(line).value;
    endfunction

    function void push_version(isl_line_rec r, line_t v, bit [1:0] psn);
      r.hist.push_back(v);
      r.hist_psn.push_back(psn);
      if (r.hist.size() > hist_limit) begin
        void'(r.hist.pop_front());
        void'(r.hist_psn.pop_front());
        r.hist_base++;
      end
    endfunction

    // Poison of a line after a stash write. A stash carries no poison, so every beat whose 32
    // bytes it writes is clear, and a beat it writes in part keeps its poison.
    function void stash_poison(isl_line_rec r);
      r.pend_psn = r.psn;
      for (int b = 0; b < 2; b++) if (r.pend_mask[b*32+:32] == '1) r.pend_psn[b] = 0;
    endfunction

    // Record a store by the owning core. The line takes the poison of the core's copy, because
    // the store is made over that copy and replaces the cache's data when it comes back.
    function void store(int core, addr_t line, line_t v);
      isl_line_rec r;
      r = get(line);
      if (r.st[core] != ST_M && r.st[core] != ST_E)
        fail($sformatf("core %0d stores line %h without ownership", core, line));
      for (int c = 0; c < MAX_CORES; c++)
      if (c != core && r.st[c] != ST_I)
        fail($sformatf(
             "core %0d writes line %h while core %0d holds state %0d", core, line, c, r.st[c]));
      r.value = v;
      count_cleared("store", r.psn, r.copy_psn[core]);
      r.psn = r.copy_psn[core];
      push_version(r, v, r.psn);

      // A stash still on its way is merged over the newest value, because the stash recalls
      // the owner and writes its bytes over the returned data
      if (r.pend) begin
        for (int b = 0; b < 64; b++) if (r.pend_mask[b]) v[b*8+:8] = r.pend_bytes[b*8+:8];
        r.pend_val = v;
        stash_poison(r);
        push_version(r, v, r.pend_psn);
      end
    endfunction

    function void set_state(int core, addr_t line, int st);
      isl_line_rec r;
      r = get(line);
      r.st[core] = st;
      if (st == ST_I) r.stash_holders[core] = 0;
    endfunction

    function int state_of(int core, addr_t line);
      isl_line_rec r;
      r = get(line);
      return r.st[core];
    endfunction

    // Promote a pending stash once a reader has seen its data
    function void promote(isl_line_rec r);
      r.value = r.pend_val;
      count_cleared(r.pend_mask == '1 ? "full stash" : "partial stash", r.psn, r.pend_psn);
      r.psn  = r.pend_psn;
      r.pend = 0;
    endfunction

    // Index of the newest version of a line
    function int version(addr_t line);
      isl_line_rec r;
      r = get(line);
      return r.hist_base + r.hist.size() - 1;
    endfunction

    // An RO beat may carry any version the line had since its request was issued, because
    // a window can close and the line be written while an RO grant is still on its way
    function bit beat_since(addr_t line, int beat, beat_t data, int since);
      isl_line_rec r;
      int first;
      r = get(line);
      first = since - r.hist_base;
      if (first < 0) first = 0;
      for (int i = r.hist.size() - 1; i >= first; i--)
      if (r.hist[i][beat*BEAT_BITS+:BEAT_BITS] == data) return 1;
      return 0;
    endfunction

    // Whether a beat fits one value of a line: poisoned where the value is poisoned, and its
    // data where it is not
    function bit beat_fits(line_t v, bit [1:0] vpsn, int beat, beat_t data, bit psn);
      if (psn != vpsn[beat]) return 0;
      return psn || data == v[beat*BEAT_BITS+:BEAT_BITS];
    endfunction

    // Check one RDAT beat
    function void check_beat(int core, addr_t line, int beat, beat_t data, bit psn,
                             int ro_since = -1);
      isl_line_rec r;
      r = get(line);
      r.copy_psn[core][beat] = psn;
      if (beat_fits(r.value, r.psn, beat, data, psn)) begin
        pass();
      end else if (r.pend && beat_fits(r.pend_val, r.pend_psn, beat, data, psn)) begin
        promote(r);
        pass();
      end else if (ro_since >= 0 && !psn && !r.psn[beat] && beat_since(
              line, beat, data, ro_since
          )) begin
        pass();
      end else if (psn != r.psn[beat]) begin
        fail($sformatf(
             "core %0d line %h beat %0d: %s",
             core,
             line,
             beat,
             psn ? "unexpected poison" : "expected poison"
             ));
      end else begin
        fail($sformatf(
             "core %0d line %h beat %0d: data %h expected %h",
             core,
             line,
             beat,
             data,
             r.value[beat*BEAT_BITS+:BEAT_BITS]
             ));
      end
    endfunction

    // Check a held copy on a load, but for the beats the copy holds poisoned
    function void check_copy(int core, addr_t line, line_t v, bit [1:0] psn);
      isl_line_rec r;
      line_t mask;
      r = get(line);
      mask = {{256{~psn[1]}}, {256{~psn[0]}}};
      if ((v & mask) == (r.value & mask)) pass();
      else if (r.pend && (v & mask) == (r.pend_val & mask)) begin
        promote(r);
        pass();
      end else begin
        fail($sformatf("core %0d holds a stale copy of line %h", core, line));
      end
    endfunction

    // Check a grant against every other holder
    function void check_grant(int core, addr_t line, int gnt);
      isl_line_rec r;
      r = get(line);
      for (int c = 0; c < MAX_CORES; c++) begin
        if (c == core) continue;
        if (gnt == GNT_E && r.st[c] != ST_I)
          fail(
              $sformatf(
              "core %0d granted E on line %h while core %0d holds state %0d", core, line, c, r.st[c]
              ));
        else if ((gnt == GNT_S || gnt == GNT_RO) && (r.st[c] == ST_E || r.st[c] == ST_M))
          fail($sformatf(
               "core %0d granted %0d on line %h while core %0d owns it", core, gnt, line, c));
        else pass();
      end
    endfunction

    // Start and end a stash write of one line
    function void stash_begin(addr_t line, line_t bytes, bit [63:0] mask);
      isl_line_rec r;
      line_t v;
      bit second;
      r = get(line);
      second = r.pend;
      v = r.value;
      for (int b = 0; b < 64; b++) if (mask[b]) v[b*8+:8] = bytes[b*8+:8];
      r.pend = 1;
      r.pend_val = v;
      r.pend_bytes = bytes;
      r.pend_mask = mask;
      stash_poison(r);
      push_version(r, v, r.pend_psn);

      // Note the tracked holders of a full line, which must all lose their copies before B.
      // A second stash to a line that already has one outstanding notes none.
      r.stash_holders = 0;
      if (mask == '1 && !second)
        for (int c = 0; c < MAX_CORES; c++)
        if (r.st[c] == ST_S || r.st[c] == ST_E || r.st[c] == ST_M) r.stash_holders[c] = 1;
    endfunction

    function void stash_end(addr_t line, bit done);
      isl_line_rec r;
      r = get(line);
      if (r.pend && done && r.pend_mask == '1)
        check(r.stash_holders == 0, $sformatf(
              "cores %b kept line %h through a full-line stash", r.stash_holders, line));
      r.stash_holders = 0;
      if (r.pend && done) promote(r);
      r.pend = 0;
    endfunction

    // Check a line written to memory, data and poison, against the versions the line has had.
    // A write that starts shortly after a data array error may still carry the data read
    // before it, so the version before the error counts for 200 cycles.
    function void mem_write(addr_t line, line_t v, bit [1:0] psn);
      isl_line_rec r;
      int first;
      bit [1:0] vpsn;
      bit fits;
      r = get(line);
      first = r.mem_ver - r.hist_base;
      if (first < 0) first = 0;
      if (r.psn_ver >= 0 && cycle > r.psn_cycle + 200 && r.psn_ver + 1 - r.hist_base > first)
        first = r.psn_ver + 1 - r.hist_base;
      for (int i = r.hist.size() - 1; i >= first; i--) begin
        vpsn = r.hist_psn[i];
        fits = 1;
        for (int b = 0; b < 2; b++)
        if (!beat_fits(r.hist[i], vpsn, b, v[b*BEAT_BITS+:BEAT_BITS], psn[b])) fits = 0;
        if (fits) begin
          r.mem_ver = r.hist_base + i;
          pass();
          return;
        end
      end
      fail($sformatf(
           "memory write of line %h with poison %b holds a value the line never had or an older one",
           line,
           psn
           ));
    endfunction

    // Record a data array error that poisons a beat of the line
    function void poison_beat(addr_t line, int beat);
      isl_line_rec r;
      r = get(line);
      r.psn_ver = r.hist_base + r.hist.size() - 1;
      r.psn_cycle = cycle;
      r.psn[beat] = 1;
      push_version(r, r.value, r.psn);
    endfunction

    // Record a fill beat from memory, which replaces the line's poison by its own
    function void fill_beat(addr_t line, int beat, bit psn);
      isl_line_rec r;
      r = get(line);
      if (r.psn[beat] == psn) return;
      count_cleared("refill", 2'(r.psn[beat]), 2'(psn));
      r.psn[beat] = psn;
      if (r.pend) begin
        stash_poison(r);
        r.hist_psn[r.hist_psn.size()-1] = r.pend_psn;
        if (r.hist_psn.size() > 1) r.hist_psn[r.hist_psn.size()-2] = r.psn;
      end else begin
        r.hist_psn[r.hist_psn.size()-1] = r.psn;
      end
    endfunction

    // Count private copies of lines in [lo, hi] held in a state
    function int copies_in(addr_t lo, addr_t hi, int want);
      int n;
      n = 0;
      foreach (rec[l]) begin
        if (l < lo || l > hi) continue;
        for (int c = 0; c < MAX_CORES; c++) if (rec[l].st[c] == want) n++;
      end
      return n;
    endfunction

    // Compare memory with every line the model knows, and every other written line with
    // its initial contents; poisoned beats are skipped
    function int compare_memory(int unsigned report = 10);
      int wrong;
      wrong = 0;
      foreach (rec[l]) begin
        line_t m;
        line_t mask;
        bit [1:0] skip;
        skip = rec[l].psn;
        mask = {{256{~skip[1]}}, {256{~skip[0]}}};
        m = from_memory(l);
        if (rec[l].pend) begin
          wrong++;
          if (wrong <= report) fail($sformatf("line %h still has a stash outstanding", l));
        end else if ((m & mask) != (rec[l].value & mask)) begin
          wrong++;
          if (wrong <= report) fail($sformatf("memory holds a stale value of line %h", l));
        end else pass();
      end
      foreach (mem_img[b]) begin
        if (rec.exists(b >> 1)) continue;
        if (mem_img[b] != init_beat(b)) begin
          wrong++;
          if (wrong <= report) fail($sformatf("memory beat %h written with no line behind it", b));
        end
      end
      return wrong;
    endfunction

    // Restart from memory after a reset of the block, keeping every known line so that the
    // final memory compare still covers it
    function void reset_from_memory();
      foreach (rec[l]) begin
        rec[l].value = from_memory(l);
        rec[l].psn = {mem_read_psn(l * 2 + 1), mem_read_psn(l * 2)};
        rec[l].psn_ver = -1;
        rec[l].pend = 0;
        rec[l].hist.delete();
        rec[l].hist_psn.delete();
        rec[l].hist.push_back(rec[l].value);
        rec[l].hist_psn.push_back(rec[l].psn);
        rec[l].hist_base = 0;
        rec[l].mem_ver   = 0;
        for (int c = 0; c < MAX_CORES; c++) rec[l].st[c] = ST_I;
      end
    endfunction
  endclass

  isl_ref ref_model;

  // Directed L2 commands and their completions
  typedef struct {
    int op;
    addr_t line;
    int beat;
    int part;
  } l2_cmd_t;

  typedef struct {
    int op;
    addr_t line;
    int rsp;
    int gnt;
    bit [1:0] psn;
    line_t data;
    longint issued;
    longint first;
    longint done;
  } l2_done_t;

  l2_cmd_t l2_cmd_q[MAX_CORES][$];
  l2_done_t l2_done_q[MAX_CORES][$];

  // L2 model settings
  bit l2_rand_on[MAX_CORES];
  int unsigned l2_rate = 20;
  int unsigned l2_ro_pct = 20;
  int unsigned l2_cap = 48;
  int unsigned l2_srsp_delay = 4;
  int unsigned l2_srsp_min = 0;
  int unsigned l2_wdat_delay = 4;
  int unsigned l2_credit_delay = 6;

  // Answer every line snoop and offer within 4 cycles, ahead of CompAcks, and return its SNP
  // credit in the cycle of the answer
  bit l2_prompt_snoops;
  int unsigned l2_req_gap = 2;
  bit l2_read_evict;
  bit l2_no_evict;
  bit l2_private;

  // Fixed-size L2: send an Evict in every cycle with more than l2_cap copies held, else a
  // ReadShared of a random line of the core's own table with probability l2_rate_milli / 1000
  bit l2_evict_over;
  int unsigned l2_rate_milli;
  addr_t core_pool[$];
  addr_t ro_pool[$];

  // Ring that random traffic walks line by line, and the share of random actions spent on it
  addr_t seq_pool[$];
  int unsigned l2_seq_pct;
  int fixed_part[addr_t];
  int unsigned l2_busy[MAX_CORES];
  int unsigned l2_credits[MAX_CORES];
  int unsigned l2_open[MAX_CORES];
  longint unsigned l2_completed;
  int unsigned rsp_seen[8];
  int unsigned snp_seen[8];
  int unsigned range_acks_sent;
  longint unsigned range_recall_first;

  int unsigned snp_data_seen;

  // L2 stash answers: accept when the L2 rules allow, decline every offer, or accept at random
  localparam int L2S_ACCEPT = 0;
  localparam int L2S_DECLINE = 1;
  localparam int L2S_RANDOM = 2;

  int l2s_policy[MAX_CORES];
  int unsigned l2s_accept_pct = 50;
  int unsigned l2s_decline_pct;
  int unsigned l2s_answer_delay;
  int unsigned l2s_answer_wait[MAX_CORES];
  bit l2_snp_credit_hold[MAX_CORES];
  bit l2s_answer_hold[MAX_CORES];

  // Why an L2 declined an offer
  localparam int L2S_WHY_NONE = 0;
  localparam int L2S_WHY_COPY = 1;
  localparam int L2S_WHY_BUSY = 2;
  localparam int L2S_WHY_COMPACK = 3;
  localparam int L2S_WHY_IDS = 4;
  localparam int L2S_WHY_POLICY = 5;
  localparam int L2S_WHY_RECALL = 6;

  // One offer as the named L2 saw it, and its pull
  typedef struct {
    addr_t line;
    int home;
    int answer;
    int why;
    int txid;
    longint seen;
    longint answered;
    longint done;
    int rsp;
    int gnt;
    bit [1:0] psn;
    line_t data;
  } l2s_rec_t;

  l2s_rec_t l2s_log[MAX_CORES][$];
  bit l2s_log_on;
  int unsigned l2s_offers_seen;
  int unsigned l2s_accepts;
  int unsigned l2s_declines;
  int unsigned l2s_pulls_done;

  // Hinted line writes by core and line, counted from AW, taken off by their SNP_STASH
  int unsigned l2s_hinted[addr_t];
  int unsigned l2s_hinted_lines;
  int unsigned l2s_hinted_ok;

  function automatic addr_t l2s_key(int core, addr_t line);
    return (addr_t'(core) << 56) | line;
  endfunction

  // AWUSER of a stash: pin, partition, L2 stash and its core
  function automatic bit [7:0] stash_user(bit pin, int part, bit l2, int core);
    return {3'(core), l2, 3'(part), pin};
  endfunction

  // Latency samples
  int unsigned lat_read[$];
  int unsigned lat_crit[$];
  int unsigned lat_stash_b[$];
  longint unsigned r_first_cycle[addr_t];
  longint unsigned r_beat_cycle[addr_t];
  longint unsigned ar_cycle[addr_t];

  // Memory model settings
  int unsigned mem_lat_min = 20;
  int unsigned mem_lat_max = 80;
  int unsigned mem_ready_pct = 80;
  int unsigned mem_b_lat = 10;
  bit mem_reorder = 1;
  bit mem_interleave = 1;
  bit mem_hold;
  bit mem_pause[MAX_SLICES];
  int unsigned mem_b_err;
  int unsigned mem_reads[MAX_SLICES];
  int unsigned mem_writes[MAX_SLICES];
  int unsigned mem_line_writes[addr_t];
  int unsigned mem_r_beats[MAX_SLICES];
  longint unsigned mem_open_sum[MAX_SLICES];

  typedef struct {
    addr_t line;
    int r_beat;
    bit [1:0] resp;
  } mem_inj_t;
  mem_inj_t mem_inj_q[$];

  // Address handshakes at the memory ports, as the bandwidth monitors charge them. The beat
  // count restarts at reset and at a clear of the monitors. Holding the addresses stops every
  // AR and AW handshake, so that the monitors settle while a test reads or clears them.
  typedef struct {
    longint unsigned at;
    int slice;
    bit write;
    addr_t line;
  } mem_addr_t;

  bit mem_addr_hold;
  longint unsigned mem_port_beats;

  // Hold only the AW channels, so that victims stay in their writeback entries while reads go
  bit mem_aw_hold;
  longint unsigned mem_port_ars[MAX_SLICES];
  longint unsigned mem_port_aws[MAX_SLICES];
  bit mem_addr_log_on;
  mem_addr_t mem_addr_log[$];

  // Identification value of the release with the stream prefetcher
  localparam bit [31:0] TB_ID_VALUE = 32'h4953_4C04;

  // Prefetch settings as the APB port took them: base, limit (pages) and PF_CTRL, index 0 to 3
  // for PF0_BASE to PF1_LIMIT and 4 for PF_CTRL
  localparam int PF_SETTINGS = 2 * PF_REGIONS + 1;
  localparam int PF_CTRL_INDEX = 2 * PF_REGIONS;
  localparam int TB_PF_EN_LSB = 0;
  localparam int TB_PF_DIST_LSB = 8;
  localparam bit [31:0] PF_CTRL_RESET = 32'(PF_DIST_RESET) << TB_PF_DIST_LSB;

  typedef struct {
    bit [31:0] base;
    bit [31:0] limit;
  } pf_region_t;

  bit [31:0] pf_shadow[PF_SETTINGS];
  bit [31:0] pf_committed[PF_SETTINGS];

  // Regions of earlier commits, whose queued prefetches may still reach memory
  pf_region_t pf_retired[$];

  // Reads at the memory ports with no demand behind them, since reset or the last clear of
  // PF_READS, and the log of them
  longint unsigned pf_reads_seen;
  mem_addr_t pf_read_log[$];

  // Open demand reads per line: core reads and pulls from REQ or SRSP to their last RDAT, and
  // stash line writes from AW to B
  int unsigned demand_lines[addr_t];
  int unsigned stash_lines[addr_t];

  function automatic bit [31:0] pf_field_mask(int k);
    if (k == PF_CTRL_INDEX) return 32'h0000_3F03;
    return 32'((64'd1 << (tb_line_w - 6)) - 1);
  endfunction

  function automatic void pf_reset_settings();
    foreach (pf_shadow[k]) pf_shadow[k] = (k == PF_CTRL_INDEX) ? PF_CTRL_RESET : 0;
    pf_committed = pf_shadow;
    pf_retired.delete();
    pf_reads_seen = 0;
  endfunction

  // Take an APB write of a shadow setting, byte by byte
  function automatic void pf_shadow_write(int k, bit [31:0] d, bit [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) pf_shadow[k][b*8+:8] = d[b*8+:8];
    pf_shadow[k] &= pf_field_mask(k);
  endfunction

  function automatic bit pf_enabled(bit [31:0] set[PF_SETTINGS], int r);
    return set[PF_CTRL_INDEX][TB_PF_EN_LSB+r];
  endfunction

  function automatic int pf_distance(bit [31:0] set[PF_SETTINGS]);
    return int'(set[PF_CTRL_INDEX][TB_PF_DIST_LSB+:PF_DIST_W]);
  endfunction

  // A COMMIT of these settings must be refused
  function automatic bit pf_illegal(bit [31:0] set[PF_SETTINGS]);
    bit any;
    any = 0;
    for (int r = 0; r < PF_REGIONS; r++) begin
      if (!pf_enabled(set, r)) continue;
      any = 1;
      if (set[2*r] > set[2*r+1]) return 1;
    end
    return any && (pf_distance(set) < int'(PF_DIST_MIN) || pf_distance(set) > int'(PF_DIST_MAX));
  endfunction

  // Copy the shadow settings at an accepted COMMIT, keeping every region that was enabled
  function automatic void pf_commit();
    for (int r = 0; r < PF_REGIONS; r++)
    if (pf_enabled(pf_committed, r))
      pf_retired.push_back('{base: pf_committed[2*r], limit: pf_committed[2*r+1]});
    pf_committed = pf_shadow;
  endfunction

  // Forget the retired regions once every prefetch issued has been dropped or read
  function automatic void pf_settled();
    pf_retired.delete();
  endfunction

  function automatic bit pf_in_region(addr_t line);
    bit [31:0] page;
    page = 32'(line >> 6);
    for (int r = 0; r < PF_REGIONS; r++)
    if (pf_enabled(pf_committed, r) && page >= pf_committed[2*r] && page <= pf_committed[2*r+1])
      return 1;
    foreach (pf_retired[i]) if (page >= pf_retired[i].base && page <= pf_retired[i].limit) return 1;
    return 0;
  endfunction

  function automatic void count_open(ref int unsigned counts[addr_t], input addr_t line);
    counts[line] = counts.exists(line) ? counts[line] + 1 : 1;
  endfunction

  function automatic void count_close(ref int unsigned counts[addr_t], input addr_t line);
    if (!counts.exists(line)) return;
    if (counts[line] <= 1) counts.delete(line);
    else counts[line]--;
  endfunction

  // Check one read at a memory port: a demand miss, or a line inside an enabled region. A
  // line of a region that no core has read may be fetched, because a stream runs ahead of its
  // reader and wraps from the region's last line to its first.
  function automatic void pf_check_read(int slice, addr_t line, bit beat);
    mem_addr_t a;
    if (demand_lines.exists(line) || stash_lines.exists(line)) return;
    pf_reads_seen++;
    check(beat == 0, $sformatf("memory %0d: prefetch read of line %h starts at beat 1", slice, line));
    a = '{at: cycle, slice: slice, write: 1'b0, line: line};
    pf_read_log.push_back(a);
    check(pf_in_region(line), $sformatf(
          "memory %0d: read of line %h with no demand miss and outside every enabled prefetch region",
          slice, line));
  endfunction

  // Stash transaction
  class isl_stash_txn;
    int id;
    bit [63:0] addr;
    int len;
    int size;
    int burst;
    bit [7:0] user;
    bit [511:0] data[$];
    bit [63:0] strb[$];
    addr_t lines[$];
    line_t line_bytes[addr_t];
    bit [63:0] line_mask[addr_t];
    int line_last_beat[addr_t];
    longint beat_at[$];
    bit [1:0] exp_resp;
    bit full_line;
    longint t_aw;
    longint t_last_w;
    longint t_b;
    bit done;
    bit [1:0] resp;

    // Work out which bytes every beat writes
    function void build();
      bit [63:0] a;
      bit [63:0] aligned;
      bit [63:0] wrap_lo;
      int n;
      int total;
      lines.delete();
      line_bytes.delete();
      line_mask.delete();
      line_last_beat.delete();
      n = 1 << size;
      total = n * (len + 1);
      aligned = addr & ~64'(n - 1);
      wrap_lo = (addr / total) * total;
      for (int i = 0; i <= len; i++) begin
        int lo;
        int hi;
        if (burst == AXI_BURST_FIXED) a = addr;
        else if (i == 0) a = addr;
        else begin
          a = aligned + i * n;
          if (burst == AXI_BURST_WRAP && a >= wrap_lo + total) a = a - total;
        end
        lo = int'(a % 64);
        hi = int'(((a & ~64'(n - 1)) % 64)) + n - 1;
        for (int b = lo; b <= hi; b++) begin
          if (strb[i][b]) begin
            addr_t l;
            l = ((a & ~64'd63) >> 6);
            if (!line_mask.exists(l)) begin
              line_mask[l]  = 0;
              line_bytes[l] = 0;
              lines.push_back(l);
            end
            line_mask[l][b] = 1;
            line_bytes[l][b*8+:8] = data[i][b*8+:8];
            line_last_beat[l] = i;
          end
        end
      end
      full_line = (lines.size() == 1) && (line_mask[lines[0]] == '1);
    endfunction
  endclass

  isl_stash_txn stash_q[$];
  int unsigned stash_ready_pct = 100;
  int unsigned stash_w_gap_pct = 0;
  bit stash_w_early;
  int unsigned stash_outstanding;
  int unsigned stash_done_count;
  int unsigned stash_w_beats;
  int unsigned stash_w_stalls;
  longint unsigned stash_first_w;
  longint unsigned stash_last_w;
  bit stash_busy[addr_t];

  // Make a random stash transaction inside the given lines
  function automatic isl_stash_txn random_stash(isl_rng g, addr_t base_line, int lines,
                                                bit allow_partial);
    isl_stash_txn t;
    int kind;
    int n;
    t = new();
    t.id = int'(g.next() % 16);
    t.user = {4'b0, 3'(g.next() % 8), 1'(g.next() % 2)};
    kind = int'(g.next() % 6);
    if (!allow_partial) kind = 0;
    case (kind)
      0: begin
        t.burst = AXI_BURST_INCR;
        t.size  = 6;
        t.len   = int'(g.next() % lines);
        t.addr  = base_line << 6;
      end
      1: begin
        t.burst = AXI_BURST_INCR;
        t.size  = int'(g.next() % 7);
        t.len   = int'(g.next() % 8);
        t.addr  = (base_line << 6) + (g.next() % 64);
      end
      2: begin
        t.burst = AXI_BURST_WRAP;
        t.size  = int'(g.next() % 6);
        t.len   = (1 << (1 + g.next() % 4)) - 1;
        while (((t.len + 1) << t.size) > 64) t.len = (t.len - 1) / 2;
        n = 1 << t.size;
        t.addr = ((base_line << 6) + (g.next() % 64)) & ~64'(n - 1);
      end
      3: begin
        t.burst = AXI_BURST_FIXED;
        t.size  = int'(g.next() % 7);
        t.len   = int'(g.next() % 4);
        t.addr  = (base_line << 6) + (g.next() % 64);
      end
      default: begin
        t.burst = AXI_BURST_INCR;
        t.size  = 6;
        t.len   = 0;
        t.addr  = base_line << 6;
      end
    endcase
    n = 1 << t.size;

    // Keep INCR inside the given lines
    if (t.burst == AXI_BURST_INCR) begin
      while (((t.addr & ~64'(n - 1)) + n * (t.len + 1)) > ((base_line + lines) << 6) && t.len > 0)
      t.len = t.len - 1;
    end
    for (int i = 0; i <= t.len; i++) begin
      bit [511:0] d;
      bit [ 63:0] s;
      for (int w = 0; w < 8; w++) d[w*64+:64] = g.next();
      s = g.next();
      if (kind == 0 || kind > 3 || s[40]) s = '1;
      t.data.push_back(d);
      t.strb.push_back(s);
    end
    t.exp_resp = AXI_RESP_OKAY;
    t.build();
    return t;
  endfunction

  // Sort helper for percentiles
  function automatic int unsigned percentile(int unsigned samples[$], int pct);
    int unsigned s[$];
    int idx;
    if (samples.size() == 0) return 0;
    s = samples;
    s.sort();
    idx = (s.size() * pct + 99) / 100 - 1;
    if (idx < 0) idx = 0;
    return s[idx];
  endfunction

  function automatic int unsigned maximum(int unsigned samples[$]);
    int unsigned m;
    m = 0;
    foreach (samples[i]) if (samples[i] > m) m = samples[i];
    return m;
  endfunction

  function automatic int unsigned minimum(int unsigned samples[$]);
    int unsigned m;
    m = '1;
    foreach (samples[i]) if (samples[i] < m) m = samples[i];
    return samples.size() ? m : 0;
  endfunction

  // Maximum and mean to one decimal, the decimal cut off
  function automatic string max_and_mean(int unsigned samples[$]);
    longint unsigned sum;
    longint unsigned tenths;
    sum = 0;
    foreach (samples[i]) sum += samples[i];
    tenths = samples.size() ? sum * 10 / samples.size() : 0;
    return $sformatf(
        "maximum %0d, mean %0d.%0d cycles", maximum(samples), tenths / 10, tenths % 10
    );
  endfunction

  // Check that a ring of lines spreads evenly over the sets of every slice
  function automatic void check_ring_spread(addr_t base, int unsigned ring, int unsigned sets,
                                            int unsigned slices);
    int unsigned counts  [int unsigned];
    int unsigned per_set;
    per_set = ring / (sets * slices);
    for (int unsigned i = 0; i < ring; i++) begin
      int unsigned k;
      k = slice_of(base + i) * sets + set_of(base + i);
      counts[k] = counts.exists(k) ? counts[k] + 1 : 1;
    end
    check(counts.num() == sets * slices, $sformatf(
          "ring of %0d lines touches %0d of %0d sets", ring, counts.num(), sets * slices));
    foreach (counts[k]) begin
      check(counts[k] == per_set, $sformatf("ring puts %0d lines in set %0d", counts[k], k));
    end
  endfunction

endpackage
