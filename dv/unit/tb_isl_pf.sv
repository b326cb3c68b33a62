// Stream prefetcher unit test

module tb_isl_pf;

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;
  parameter P_PF_STREAMS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam int STREAMS = P_CORES * P_PF_STREAMS;
  localparam int PAGE_LINES = 1 << (PAGE_OFS_W - LINE_OFS_W);
  localparam longint PAGES = longint'(1) << PAGE_W;
  localparam int READERS = 3;
  localparam int RANDOM_CYCLES = 200000;
  localparam int REPORT_CYCLES = 25000;

  // Design ports
  logic clk;
  logic rst_n;
  logic [P_CORES-1:0] xb_tr_valid;
  logic [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  logic [P_CORES*LINE_W-1:0] xb_tr_addr;
  logic [P_CORES*PART_W-1:0] xb_tr_part;
  logic [GEN_W-1:0] cf_gen;
  logic [PF_REGIONS-1:0] cf_pf_en;
  logic [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  logic [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  logic [PF_DIST_W-1:0] cf_pf_dist;
  logic [P_SLICES*PARTS-1:0] bw_hold;
  logic [P_SLICES-1:0] fe_pq_ready;
  wire [P_SLICES-1:0] pf_pq_valid;
  wire [LINE_W-1:0] pf_pq_addr;
  wire [PART_W-1:0] pf_pq_part;
  wire pf_cnt_issue;

  isl_pf #(
      .P_CORES     (P_CORES),
      .P_SLICES    (P_SLICES),
      .P_SETS      (P_SETS),
      .P_WAYS      (P_WAYS),
      .P_MSHRS     (P_MSHRS),
      .P_WBS       (P_WBS),
      .P_WATS      (P_WATS),
      .P_SNPS      (P_SNPS),
      .P_WAITS     (P_WAITS),
      .P_GRANTS    (P_GRANTS),
      .P_PA        (P_PA),
      .P_PF_STREAMS(P_PF_STREAMS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .xb_tr_valid (xb_tr_valid),
      .xb_tr_op    (xb_tr_op),
      .xb_tr_addr  (xb_tr_addr),
      .xb_tr_part  (xb_tr_part),
      .cf_gen      (cf_gen),
      .cf_pf_en    (cf_pf_en),
      .cf_pf_base  (cf_pf_base),
      .cf_pf_limit (cf_pf_limit),
      .cf_pf_dist  (cf_pf_dist),
      .bw_hold     (bw_hold),
      .fe_pq_ready (fe_pq_ready),
      .pf_pq_valid (pf_pq_valid),
      .pf_pq_addr  (pf_pq_addr),
      .pf_pq_part  (pf_pq_part),
      .pf_cnt_issue(pf_cnt_issue)
  );

  // Committed settings as the model sees them
  typedef struct {
    logic [GEN_W-1:0] gen;
    logic en[PF_REGIONS];
    longint base[PF_REGIONS];
    longint limit[PF_REGIONS];
    int distance;
  } settings_t;

  // One stream entry
  typedef struct {
    logic valid;
    logic live;
    int region;
    longint expect_line;
    longint fetch;
    int count;
    int part;
    longint used;
  } stream_t;

  // One read at a port register
  typedef struct {
    logic valid;
    int op;
    longint line;
    int part;
  } read_t;

  // Reference model: settings registered and in use, the stream table, the reads of the last
  // cycle and the round-robin position
  settings_t m_cf;
  settings_t m_act;
  stream_t m_st[STREAMS];
  read_t m_read[P_CORES];
  int m_next_turn;
  longint m_time;

  // Expected outputs of the current cycle
  int e_grant;

  // Test readers, each walking a region line by line
  logic r_on[P_CORES][READERS];
  longint r_line[P_CORES][READERS];
  int r_part[P_CORES][READERS];

  int cycle;
  int errors;
  int checks;
  int issues;
  int advances;
  int creations;
  int replacements;
  int double_matches;
  int wraps;
  int room_waits;
  int hold_waits;
  int commits;
  int cleared_live;
  int both_regions;
  int overlap_reads;
  int at_distance;
  int takebacks;

  // Issue log of directed cases
  longint issued[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Home slice: exclusive OR of the line's slice-wide groups
  function automatic int home_of(input longint line);
    int home;
    home = 0;
    if (P_SLICES > 1) begin
      for (int b = 0; b < LINE_W; b++) begin
        if (line[b]) home = home ^ (1 << (b % SLICE_W));
      end
    end
    return home;
  endfunction

  function automatic longint random_below(input longint n);
    logic [62:0] value;
    value = {$urandom, $urandom};
    return longint'(value) % n;
  endfunction

  // Pages of the directed cases, kept clear of the top of the address space
  function automatic longint case_page(input int k);
    return (PAGES / 2 + k) % (PAGES - 4);
  endfunction

  function automatic longint first_line(input settings_t s, input int r);
    return s.base[r] * PAGE_LINES;
  endfunction

  function automatic longint last_line(input settings_t s, input int r);
    return s.limit[r] * PAGE_LINES + PAGE_LINES - 1;
  endfunction

  function automatic logic in_region(input settings_t s, input int r, input longint line);
    return s.en[r] && (line >= first_line(s, r)) && (line <= last_line(s, r));
  endfunction

  // The line after a line of a region, around the ring
  function automatic longint line_after(input settings_t s, input int r, input longint line);
    return (line == last_line(s, r)) ? first_line(s, r) : line + 1;
  endfunction

  function automatic logic is_read(input int op);
    return (op == int'(REQ_READ_SHARED)) || (op == int'(REQ_READ_UNIQUE));
  endfunction

  function automatic logic can_go(input int i);
    int home;
    if (!m_st[i].live || (m_st[i].count >= m_act.distance)) return 1'b0;
    home = home_of(m_st[i].fetch);
    return fe_pq_ready[home] && !bw_hold[home*PARTS+m_st[i].part];
  endfunction

  task automatic clear_table();
    for (int i = 0; i < STREAMS; i++) begin
      m_st[i] = '{1'b0, 1'b0, 0, 0, 0, 0, 0, 0};
      // Entry 0 of each core is the first to be replaced
      m_st[i].used = -longint'(P_PF_STREAMS - i % P_PF_STREAMS);
    end
  endtask

  task automatic clear_model();
    m_cf.gen = '0;
    m_cf.distance = PF_DIST_RESET;
    for (int r = 0; r < PF_REGIONS; r++) begin
      m_cf.en[r] = 1'b0;
      m_cf.base[r] = 0;
      m_cf.limit[r] = 0;
    end
    m_act = m_cf;
    for (int c = 0; c < P_CORES; c++) m_read[c] = '{1'b0, 0, 0, 0};
    clear_table();
    m_next_turn = 0;
    m_time = 0;
  endtask

  // Pick the stream that issues this cycle, searching from the one after the last winner
  task automatic expected_grant();
    e_grant = -1;
    for (int k = 0; k < STREAMS; k++) begin
      int i;
      i = (m_next_turn + k) % STREAMS;
      if (can_go(i)) begin
        e_grant = i;
        break;
      end
    end
  endtask

  // Compare the prefetch port with the model
  task automatic check_outputs();
    logic [P_SLICES-1:0] valid_expected;
    expected_grant();
    valid_expected = '0;
    if (e_grant >= 0) valid_expected[home_of(m_st[e_grant].fetch)] = 1'b1;
    checks++;
    if (pf_pq_valid !== valid_expected)
      fail($sformatf("valid %b, expected %b (stream %0d)", pf_pq_valid, valid_expected, e_grant));
    checks++;
    if (pf_cnt_issue !== (e_grant >= 0)) fail($sformatf("issue count %b", pf_cnt_issue));
    if (e_grant >= 0) begin
      checks++;
      if (longint'(pf_pq_addr) != m_st[e_grant].fetch)
        fail($sformatf(
             "stream %0d issued line %h, expected %h", e_grant, pf_pq_addr, m_st[e_grant].fetch));
      checks++;
      if (int'(pf_pq_part) != m_st[e_grant].part)
        fail(
            $sformatf(
            "stream %0d issued partition %0d, expected %0d", e_grant, pf_pq_part, m_st[e_grant].part
            ));
    end
  endtask

  // Count the waits and streams at DISTANCE the model sees this cycle
  task automatic count_waits();
    logic region_live  [PF_REGIONS];
    int   live_regions;
    for (int r = 0; r < PF_REGIONS; r++) region_live[r] = 1'b0;
    for (int i = 0; i < STREAMS; i++) begin
      int home;
      if (!m_st[i].live) continue;
      region_live[m_st[i].region] = 1'b1;
      if (m_st[i].count >= m_act.distance) begin
        at_distance++;
        continue;
      end
      home = home_of(m_st[i].fetch);
      if (!fe_pq_ready[home]) room_waits++;
      else if (bw_hold[home*PARTS+m_st[i].part]) hold_waits++;
    end
    live_regions = 0;
    for (int r = 0; r < PF_REGIONS; r++) live_regions += region_live[r];
    if (live_regions == PF_REGIONS) both_regions++;
  endtask

  // Train one core on the read registered last cycle
  task automatic train(input int core);
    read_t rd;
    int    region;
    int    hit;
    int    oldest;
    int    i;
    rd = m_read[core];
    if (!rd.valid || !is_read(rd.op)) return;
    region = -1;
    for (int r = PF_REGIONS - 1; r >= 0; r--) if (in_region(m_act, r, rd.line)) region = r;
    if (region < 0) return;
    if (in_region(m_act, 0, rd.line) && in_region(m_act, 1, rd.line)) overlap_reads++;

    // Advance a stream expecting the line, a live one before one still training
    hit = -1;
    for (int s = 0; s < P_PF_STREAMS; s++) begin
      i = core * P_PF_STREAMS + s;
      if (m_st[i].valid && (m_st[i].expect_line == rd.line)) begin
        if (hit < 0) hit = i;
        else begin
          double_matches++;
          if (m_st[i].live && !m_st[hit].live) hit = i;
        end
      end
    end
    if (hit >= 0) begin
      advances++;
      m_st[hit].live = 1'b1;
      m_st[hit].part = rd.part;
      m_st[hit].expect_line = line_after(m_act, m_st[hit].region, rd.line);
      if (m_st[hit].count > 0) m_st[hit].count--;
      else m_st[hit].fetch = m_st[hit].expect_line;
      m_st[hit].used = m_time;
      return;
    end

    // Replace the least recently used entry
    oldest = core * P_PF_STREAMS;
    for (int s = 1; s < P_PF_STREAMS; s++) begin
      i = core * P_PF_STREAMS + s;
      if (m_st[i].used < m_st[oldest].used) oldest = i;
    end
    creations++;
    if (m_st[oldest].live) replacements++;
    m_st[oldest] = '{
        1'b1,
        1'b0,
        region,
        line_after(m_act, region, rd.line),
        line_after(m_act, region, rd.line),
        0,
        rd.part,
        m_time
    };
  endtask

  // Advance the model by one clock edge
  // The issue of the cycle counts before the reads registered in the cycle before.
  task automatic model_edge();
    logic commit;
    commit = (m_cf.gen != m_act.gen);
    m_time++;
    if (commit) begin
      commits++;
      for (int i = 0; i < STREAMS; i++) if (m_st[i].live) cleared_live++;
      m_act = m_cf;
      clear_table();
    end else begin
      if (e_grant >= 0) begin
        issues++;
        if (m_st[e_grant].fetch == last_line(m_act, m_st[e_grant].region)) wraps++;
        if (m_st[e_grant].count == 0 && m_read[e_grant/P_PF_STREAMS].valid &&
            m_read[e_grant/P_PF_STREAMS].line == m_st[e_grant].fetch)
          takebacks++;
        m_st[e_grant].fetch = line_after(m_act, m_st[e_grant].region, m_st[e_grant].fetch);
        m_st[e_grant].count++;
      end
      for (int c = 0; c < P_CORES; c++) train(c);
    end
    if (e_grant >= 0) m_next_turn = (e_grant + 1) % STREAMS;

    // Register the reads, which a COMMIT seen this cycle throws away
    for (int c = 0; c < P_CORES; c++) begin
      m_read[c].valid = xb_tr_valid[c] && !commit;
      m_read[c].op = int'(xb_tr_op[c*REQ_OP_W+:REQ_OP_W]);
      m_read[c].line = longint'(xb_tr_addr[c*LINE_W+:LINE_W]);
      m_read[c].part = int'(xb_tr_part[c*PART_W+:PART_W]);
    end
    m_cf.gen = cf_gen;
    m_cf.distance = int'(cf_pf_dist);
    for (int r = 0; r < PF_REGIONS; r++) begin
      m_cf.en[r] = cf_pf_en[r];
      m_cf.base[r] = longint'(cf_pf_base[r*PAGE_W+:PAGE_W]);
      m_cf.limit[r] = longint'(cf_pf_limit[r*PAGE_W+:PAGE_W]);
    end
  endtask

  task automatic idle_ports();
    xb_tr_valid = '0;
    xb_tr_op = '0;
    xb_tr_addr = '0;
    xb_tr_part = '0;
  endtask

  // Check the outputs before the edge, then move the model over it
  task automatic tick();
    @(negedge clk);
    check_outputs();
    count_waits();
    if (e_grant >= 0) issued.push_back(m_st[e_grant].fetch);
    @(posedge clk);
    model_edge();
    #1 cycle++;
    idle_ports();
    if (cycle % REPORT_CYCLES == 0)
      $display(
          "tb_isl_pf: cycle %0d, %0d checks, %0d issues, %0d advances, %0d commits",
          cycle,
          checks,
          issues,
          advances,
          commits
      );
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_ports();
    clear_model();
    repeat (2) @(posedge clk);
    #1;
    checks++;
    if (pf_pq_valid != '0 || pf_cnt_issue) fail("prefetch valid in reset");
    rst_n = 1'b1;
  endtask

  // Drive one core's port register for the coming cycle
  task automatic drive_read(input int core, input int op, input longint line, input int part);
    xb_tr_valid[core] = 1'b1;
    xb_tr_op[core*REQ_OP_W+:REQ_OP_W] = REQ_OP_W'(op);
    xb_tr_addr[core*LINE_W+:LINE_W] = LINE_W'(line);
    xb_tr_part[core*PART_W+:PART_W] = PART_W'(part);
  endtask

  // Stage a region, then commit the staged set
  task automatic set_region(input int r, input logic en, input longint base, input longint limit);
    cf_pf_en[r] = en;
    cf_pf_base[r*PAGE_W+:PAGE_W] = PAGE_W'(base);
    cf_pf_limit[r*PAGE_W+:PAGE_W] = PAGE_W'(limit);
  endtask

  task automatic commit();
    cf_gen = cf_gen + 1'b1;
    ticks(3);
  endtask

  function automatic longint page_line(input longint page, input int offset);
    return page * PAGE_LINES + offset;
  endfunction

  // Expect the issue log to hold these lines in order, then empty it
  task automatic expect_issued(input longint lines[$], input string what);
    checks++;
    if (issued.size() != lines.size()) begin
      fail($sformatf("%s: %0d prefetches, expected %0d", what, issued.size(), lines.size()));
    end else begin
      foreach (lines[k]) begin
        if (issued[k] != lines[k]) begin
          fail($sformatf("%s: prefetch %0d of line %h, expected %h", what, k, issued[k], lines[k]));
          break;
        end
      end
    end
    issued.delete();
  endtask

  // A reader that starts at the region's first line gets DISTANCE lines ahead of it
  task automatic sequential_case();
    longint base;
    longint lines[$];
    $display("tb_isl_pf: one reader, DISTANCE 4");
    base = case_page(0);
    set_region(0, 1'b1, base, base + 1);
    cf_pf_dist = 4;
    commit();
    issued.delete();
    drive_read(0, REQ_READ_SHARED, page_line(base, 0), 3);
    tick();
    drive_read(0, REQ_READ_UNIQUE, page_line(base, 1), 3);
    ticks(12);
    for (int k = 2; k < 6; k++) lines.push_back(page_line(base, k));
    expect_issued(lines, "after two reads");
    lines.delete();

    // Each further read lets one more line go
    for (int k = 2; k < 6; k++) begin
      drive_read(0, REQ_READ_SHARED, page_line(base, k), 3);
      ticks(3);
      lines.push_back(page_line(base, k + 4));
    end
    expect_issued(lines, "after four more reads");
    lines.delete();

    // Pulls, writes and evictions do not train
    drive_read(0, REQ_WRITE_BACK, page_line(base, 6), 3);
    tick();
    drive_read(0, REQ_EVICT, page_line(base, 6), 3);
    tick();
    drive_read(0, REQ_CLEAN_UNIQUE, page_line(base, 6), 3);
    ticks(6);
    expect_issued(lines, "after requests that are not reads");
  endtask

  // A stream follows the ring from its last line to its first
  task automatic wrap_case();
    longint base;
    longint lines[$];
    $display("tb_isl_pf: one-page ring read across its end, DISTANCE 8");
    base = PAGES / 4 + 1;
    set_region(0, 1'b0, 0, 0);
    set_region(1, 1'b1, base, base);
    cf_pf_dist = 8;
    commit();
    issued.delete();
    drive_read(1, REQ_READ_SHARED, page_line(base, PAGE_LINES - 5), 5);
    tick();
    drive_read(1, REQ_READ_SHARED, page_line(base, PAGE_LINES - 4), 5);
    ticks(16);
    for (int k = PAGE_LINES - 3; k < PAGE_LINES; k++) lines.push_back(page_line(base, k));
    for (int k = 0; k < 5; k++) lines.push_back(page_line(base, k));
    expect_issued(lines, "across the end of the ring");
  endtask

  // A third read sequence replaces the least recently used of the core's streams
  task automatic lru_case();
    longint base;
    longint lines[$];
    $display("tb_isl_pf: streams of one core replaced least recently used first");
    base = case_page(4);
    set_region(0, 1'b1, base, base + 3);
    set_region(1, 1'b0, 0, 0);
    cf_pf_dist = 2;
    commit();
    issued.delete();
    for (int s = 0; s <= P_PF_STREAMS; s++) begin
      drive_read(2 % P_CORES, REQ_READ_SHARED, page_line(base + s, 10), 1);
      tick();
      drive_read(2 % P_CORES, REQ_READ_SHARED, page_line(base + s, 11), 1);
      ticks(6);
      lines.push_back(page_line(base + s, 12));
      lines.push_back(page_line(base + s, 13));
    end
    expect_issued(lines, "three streams in turn");

    // The newest stream goes on, and the oldest was replaced, so its next read starts again
    lines.delete();
    drive_read(2 % P_CORES, REQ_READ_SHARED, page_line(base + P_PF_STREAMS, 12), 1);
    ticks(6);
    lines.push_back(page_line(base + P_PF_STREAMS, 14));
    expect_issued(lines, "read of the newest stream");
    lines.delete();
    drive_read(2 % P_CORES, REQ_READ_SHARED, page_line(base, 12), 1);
    ticks(6);
    expect_issued(lines, "read of the replaced stream");
  endtask

  // A full queue and a held partition make a stream wait, and it goes once released
  task automatic wait_case();
    longint base;
    int home;
    longint lines[$];
    $display("tb_isl_pf: a stream waits on a full queue and on a held partition");
    base = case_page(8);
    set_region(0, 1'b1, base, base);
    cf_pf_dist = 1;
    commit();
    issued.delete();
    home = home_of(page_line(base, 2));
    fe_pq_ready[home] = 1'b0;
    drive_read(3 % P_CORES, REQ_READ_SHARED, page_line(base, 0), 6);
    tick();
    drive_read(3 % P_CORES, REQ_READ_SHARED, page_line(base, 1), 6);
    ticks(10);
    expect_issued(lines, "queue full");
    fe_pq_ready[home] = 1'b1;
    bw_hold[home*PARTS+6] = 1'b1;
    ticks(10);
    expect_issued(lines, "partition held");
    bw_hold[home*PARTS+5] = 1'b1;
    bw_hold[home*PARTS+6] = 1'b0;
    tick();
    lines.push_back(page_line(base, 2));
    expect_issued(lines, "released");
    bw_hold = '0;
  endtask

  // Every COMMIT clears the table, even one that changes nothing
  task automatic commit_case();
    longint base;
    longint lines[$];
    $display("tb_isl_pf: COMMIT clears the table");
    base = case_page(12);
    set_region(0, 1'b1, base, base + 1);
    cf_pf_dist = 32;
    commit();
    drive_read(4 % P_CORES, REQ_READ_SHARED, page_line(base, 0), 2);
    tick();
    drive_read(4 % P_CORES, REQ_READ_SHARED, page_line(base, 1), 2);
    ticks(4);
    cf_gen = cf_gen + 1'b1;
    ticks(40);
    issued.delete();
    drive_read(4 % P_CORES, REQ_READ_SHARED, page_line(base, 2), 2);
    ticks(8);
    expect_issued(lines, "read after the COMMIT");
  endtask

  // All streams of all cores can go, so each issues once in every round
  task automatic fairness_case();
    longint base;
    int per_stream[STREAMS];
    $display("tb_isl_pf: every stream of every core in turn");
    base = case_page(16);
    set_region(0, 1'b1, base, base + 2 * P_PF_STREAMS - 1);
    cf_pf_dist = 32;
    commit();
    for (int s = 0; s < P_PF_STREAMS; s++) begin
      for (int c = 0; c < P_CORES; c++)
      drive_read(c, REQ_READ_SHARED, page_line(base + 2 * s, c), 0);
      tick();
      for (int c = 0; c < P_CORES; c++)
      drive_read(c, REQ_READ_SHARED, page_line(base + 2 * s, c + 1), 0);
      tick();
    end
    ticks(2);
    issued.delete();
    for (int i = 0; i < STREAMS; i++) per_stream[i] = 0;
    for (int k = 0; k < 2 * STREAMS; k++) begin
      checks++;
      if (e_grant < 0) fail("a round without an issue");
      else per_stream[e_grant]++;
      tick();
    end
    for (int i = 0; i < STREAMS; i++) begin
      checks++;
      if (per_stream[i] != 2)
        fail($sformatf("stream %0d issued %0d times in two rounds", i, per_stream[i]));
    end
    issued.delete();
  endtask

  // Random settings
  task automatic random_settings();
    for (int r = 0; r < PF_REGIONS; r++) begin
      longint base;
      longint pages;
      base  = random_below(PAGES);
      pages = ($urandom_range(3) == 0) ? 1 : $urandom_range(1, 4);
      if (base + pages > PAGES) base = PAGES - pages;
      set_region(r, $urandom_range(9) != 0, base, base + pages - 1);
    end
    // Sometimes overlap the second region with the first
    if ($urandom_range(7) == 0) begin
      cf_pf_base[PAGE_W+:PAGE_W]  = cf_pf_base[0+:PAGE_W];
      cf_pf_limit[PAGE_W+:PAGE_W] = cf_pf_limit[0+:PAGE_W];
      if ((longint'(cf_pf_limit[0+:PAGE_W]) < PAGES - 1) && $urandom_range(1))
        cf_pf_limit[PAGE_W+:PAGE_W] = cf_pf_limit[0+:PAGE_W] + 1'b1;
    end
    case ($urandom_range(
        5
    ))
      0: cf_pf_dist = PF_DIST_MIN;
      1: cf_pf_dist = PF_DIST_MAX;
      default: cf_pf_dist = PF_DIST_W'($urandom_range(PF_DIST_MIN, PF_DIST_MAX));
    endcase
  endtask

  // Place each test reader in a region, often near its end
  task automatic place_readers();
    for (int c = 0; c < P_CORES; c++) begin
      for (int k = 0; k < READERS; k++) begin
        int r;
        longint first;
        longint size;
        r = $urandom_range(PF_REGIONS - 1);
        first = longint'(cf_pf_base[r*PAGE_W+:PAGE_W]) * PAGE_LINES;
        size = (longint'(cf_pf_limit[r*PAGE_W+:PAGE_W]) - longint'(cf_pf_base[r*PAGE_W+:PAGE_W]) +
                1) * PAGE_LINES;
        r_on[c][k] = ($urandom_range(3) != 0);
        r_part[c][k] = $urandom_range(PARTS - 1);
        if ($urandom_range(1)) r_line[c][k] = first + size - 1 - $urandom_range(8);
        else r_line[c][k] = first + random_below(size);
      end
    end
  endtask

  // Random reads, room, holds and commits
  task automatic random_case();
    int density;
    int room;
    int held;
    $display("tb_isl_pf: random reads, room, holds and commits over %0d cycles", RANDOM_CYCLES);
    random_settings();
    commit();
    place_readers();
    density = 50;
    room = 80;
    held = 5;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (n % 3000 == 0) begin
        density = $urandom_range(5, 100);
        room = $urandom_range(10, 100);
        held = $urandom_range(0, 40);
      end

      // Commit new settings now and then, and sometimes jump GEN or change nothing
      if ($urandom_range(4999) == 0) begin
        if ($urandom_range(3) != 0) random_settings();
        cf_gen = cf_gen + (($urandom_range(7) == 0) ? GEN_W'($urandom_range(2, 200)) : 1'b1);
        place_readers();
      end

      for (int s = 0; s < P_SLICES; s++) fe_pq_ready[s] = ($urandom_range(99) < room);
      for (int b = 0; b < P_SLICES * PARTS; b++) begin
        if ($urandom_range(99) < 10) bw_hold[b] = ($urandom_range(99) < held);
      end

      for (int c = 0; c < P_CORES; c++) begin
        int k;
        int pick;
        int op;
        if ($urandom_range(99) >= density) continue;
        k = $urandom_range(READERS - 1);
        pick = $urandom_range(99);
        op = ($urandom_range(9) < 8) ? $urandom_range(1) : $urandom_range(2, 4);
        if (pick < 4) begin
          drive_read(c, op, random_below(PAGES * PAGE_LINES), $urandom_range(PARTS - 1));
        end else if (r_on[c][k]) begin
          int r;
          drive_read(c, op, r_line[c][k], r_part[c][k]);
          r = -1;
          for (int q = PF_REGIONS - 1; q >= 0; q--) if (in_region(m_cf, q, r_line[c][k])) r = q;
          if (pick < 8) r_line[c][k] = r_line[c][k];
          else if (pick < 11) r_line[c][k] = r_line[c][k] + $urandom_range(2, 40);
          else if (r >= 0) r_line[c][k] = line_after(m_cf, r, r_line[c][k]);
          else r_line[c][k] = r_line[c][k] + 1;
          if (pick < 12) r_part[c][k] = $urandom_range(PARTS - 1);
        end
      end
      tick();
      if ($urandom_range(999) == 0) place_readers();
      issued.delete();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    issues = 0;
    advances = 0;
    creations = 0;
    replacements = 0;
    double_matches = 0;
    wraps = 0;
    room_waits = 0;
    hold_waits = 0;
    commits = 0;
    cleared_live = 0;
    both_regions = 0;
    overlap_reads = 0;
    at_distance = 0;
    takebacks = 0;
    cf_gen = '0;
    cf_pf_en = '0;
    cf_pf_base = '0;
    cf_pf_limit = '0;
    cf_pf_dist = PF_DIST_RESET;
    fe_pq_ready = '1;
    bw_hold = '0;
    do_reset();
    $display("tb_isl_pf: %0d cores, %0d streams each, %0d slices, %0d-bit lines", P_CORES,
             P_PF_STREAMS, P_SLICES, LINE_W);

    sequential_case();
    wrap_case();
    lru_case();
    wait_case();
    commit_case();
    fairness_case();
    random_case();

    // The run must have reached every case the checks are for
    checks++;
    if (issues == 0 || wraps == 0 || replacements == 0 || room_waits == 0 || hold_waits == 0 ||
        both_regions == 0 || cleared_live == 0 || at_distance == 0 || overlap_reads == 0 ||
        (P_PF_STREAMS > 1 && double_matches == 0))
      fail("a case of the stream rules was never reached");
    $display("tb_isl_pf: %0d issues, %0d advances, %0d streams started, %0d live ones replaced",
             issues, advances, creations, replacements);
    $display("tb_isl_pf: %0d wraps, %0d reads matching two streams, %0d reads in both regions",
             wraps, double_matches, overlap_reads);
    $display("tb_isl_pf: %0d stream-cycles waiting for room, %0d for a hold, %0d at DISTANCE",
             room_waits, hold_waits, at_distance);
    $display("tb_isl_pf: %0d issues in the cycle a read of the same line advanced the stream",
             takebacks);
    $display("tb_isl_pf: %0d commits clearing %0d live streams, %0d cycles with both regions live",
             commits, cleared_live, both_regions);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_pf: FAIL");
    $display("tb_isl_pf: PASS");
    $finish;
  end

endmodule
