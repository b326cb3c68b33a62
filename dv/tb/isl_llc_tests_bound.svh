// Reply bound tests

`ifndef ISL_TB_SELFTEST

  // Hang bound, because the block states no reply bound under load
  localparam int REPLY_BOUND = 2000;
  localparam int BOUND_OPEN_MAX = 2;
  localparam int BOUND_QUIET_CYCLES = 16;
  localparam int BOUND_SETS = 4;
  localparam int BOUND_LINES_PER_SET = 6;

  // Latency of every request at the ports, from req_valid to its last response message
  bit bound_watch;
  longint unsigned bound_issued[MAX_CORES][16];
  int unsigned bound_op[MAX_CORES][16];
  addr_t bound_addr[MAX_CORES][16];
  longint unsigned bound_order[MAX_CORES][16];
  int unsigned bound_overtaken[MAX_CORES][16];
  longint unsigned bound_count;
  bit [15:0] bound_open[MAX_CORES];
  int unsigned bound_samples;
  int unsigned bound_over;
  int unsigned bound_max;
  int unsigned bound_last;
  int unsigned bound_passed;
  string bound_max_what;
  int unsigned bound_hist[8];

  always @(posedge clk) begin
    if (bound_watch) begin
      for (int c = 0; c < C; c++) begin
        int unsigned req_id;
        int unsigned rsp_id;
        req_id = isl_llc_tb.req_txid[c*TXID_W+:TXID_W];
        rsp_id = isl_llc_tb.rdat_txid[c*TXID_W+:TXID_W];

        // Close a request at its last response message
        if (isl_llc_tb.rdat_valid[c] && isl_llc_tb.rdat_last[c] && bound_open[c][rsp_id]) begin
          bound_open[c][rsp_id] = 1'b0;
          bound_passed = bound_overtaken[c][rsp_id];
          for (int o = 0; o < C; o++)
            for (int t = 0; t < 16; t++)
              if (bound_open[o][t] && bound_order[o][t] < bound_order[c][rsp_id])
                bound_overtaken[o][t]++;
          bound_last = int'(cycle - bound_issued[c][rsp_id]);
          bound_samples++;
          if (bound_last > REPLY_BOUND) bound_over++;
          if (bound_last > bound_max) begin
            bound_max = bound_last;
            bound_max_what = $sformatf(
                "core %0d op %0d line %h issued at %0d, %0d later requests answered before it", c,
                bound_op[c][rsp_id], bound_addr[c][rsp_id], bound_issued[c][rsp_id], bound_passed);
          end
          bound_hist[(bound_last >= 70) ? 7 : bound_last / 10]++;
        end

        // Open a request, and check the count that the conditions allow
        if (isl_llc_tb.req_valid[c]) begin
          bound_open[c][req_id] = 1'b1;
          bound_issued[c][req_id] = cycle;
          bound_op[c][req_id] = int'(isl_llc_tb.req_op[c*REQ_OP_W+:REQ_OP_W]);
          bound_addr[c][req_id] = addr_t'(isl_llc_tb.req_addr[c*(P_PA-6)+:(P_PA-6)]);
          bound_order[c][req_id] = bound_count++;
          bound_overtaken[c][req_id] = 0;
          check($countones(bound_open[c]) <= BOUND_OPEN_MAX, $sformatf(
                "core %0d: %0d requests outstanding", c, $countones(bound_open[c])));
        end
      end
    end
  end

  // Give the L2s and the memory the timing of the bound's conditions
  task automatic bound_agents(int unsigned mem_wait_min, int unsigned mem_wait_max,
                              int unsigned b_wait);
    l2_srsp_delay   = 0;
    l2_srsp_min     = 0;
    l2_wdat_delay   = 1;
    l2_credit_delay = 0;
    l2_ro_pct       = 0;
    l2_req_gap      = 0;
    mem_lat_min     = mem_wait_min;
    mem_lat_max     = mem_wait_max;
    mem_b_lat       = b_wait;
    mem_ready_pct   = 100;
    mem_reorder     = 0;
    mem_interleave  = 0;
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
  endtask

  function automatic addr_t bound_line(int set, int n);
    return line_in_set(set, 0, n);
  endfunction

  // Pool of six lines per set, more than the ways, so that misses evict held and dirty lines
  function automatic void bound_pool();
    core_pool.delete();
    ro_pool.delete();
    for (int s = 0; s < BOUND_SETS; s++)
      for (int n = 0; n < BOUND_LINES_PER_SET; n++) core_pool.push_back(bound_line(s, n));
    all_lines = core_pool;
  endfunction

  // True when no request, snoop answer, CompAck, WDAT or memory transfer is open at the ports
  function automatic bit bound_idle();
    bit idle;
    idle = (isl_llc_tb.g_mem[0].u_mem.rd_q.size() == 0) &&
        (isl_llc_tb.g_mem[0].u_mem.aw_q.size() == 0) && (isl_llc_tb.g_mem[0].u_mem.b_q.size() == 0) &&
        !isl_llc_tb.m_arvalid[0] && !isl_llc_tb.m_awvalid[0] && !isl_llc_tb.m_wvalid[0] &&
        !isl_llc_tb.m_rvalid[0] && !isl_llc_tb.m_bvalid[0];
    for (int c = 0; c < C; c++) idle &= (l2_busy[c] == 0) && (bound_open[c] == 0);
    return idle;
  endfunction

  // Wait until the ports have been idle for BOUND_QUIET_CYCLES cycles
  task automatic bound_settle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < BOUND_QUIET_CYCLES) begin
      tick();
      quiet = bound_idle() ? quiet + 1 : 0;
    end
  endtask

  // Run one directed request and return its latency at the ports
  task automatic bound_timed(int c, int op, addr_t x, int rsp, int gnt, string what,
                             output int unsigned took);
    l2_done_t d;
    l2_op(c, op, x, d);
    expect_rsp(d, rsp, gnt, what);
    took = bound_last;
    $display("[%0d] %s: %0d cycles", cycle, what, took);
  endtask

  // Directed cases: a snoop of an E, M or S holder, and a miss whose victim is held M
  task automatic test_bound_cases();
    l2_done_t d;
    int unsigned took;
    int unsigned worst;
    addr_t x;
    bound_agents(4, 4, 4);
    bound_watch = 1;
    worst = 0;

    // ReadShared of a line that core 0 holds E
    x = bound_line(0, 0);
    l2_op(0, REQ_READ_UNIQUE, x, d);
    expect_rsp(d, RSP_DATA, GNT_E, "ReadUnique miss");
    bound_settle();
    bound_timed(1, REQ_READ_SHARED, x, RSP_DATA, GNT_S, "ReadShared, other core holds E", took);
    worst = (took > worst) ? took : worst;

    // ReadUnique of a line that core 0 holds M
    x = bound_line(1, 0);
    l2_op(0, REQ_READ_UNIQUE, x, d);
    l2_req(0, CMD_STORE, x);
    l2_wait(0, d);
    bound_settle();
    bound_timed(1, REQ_READ_UNIQUE, x, RSP_DATA, GNT_E, "ReadUnique, other core holds M", took);
    worst = (took > worst) ? took : worst;

    // CleanUnique with core 0 holding S
    x = bound_line(2, 0);
    l2_op(0, REQ_READ_SHARED, x, d);
    wait_quiet();
    l2_op(1, REQ_READ_SHARED, x, d);
    expect_rsp(d, RSP_DATA, GNT_S, "second ReadShared");
    bound_settle();
    bound_timed(1, REQ_CLEAN_UNIQUE, x, RSP_GRANT, GNT_E, "CleanUnique, other core holds S",
                took);
    worst = (took > worst) ? took : worst;

    // Miss in a set whose every way core 0 holds M, so the victim is recalled and written back
    for (int n = 0; n < P_WAYS; n++) begin
      x = bound_line(3, n);
      l2_op(0, REQ_READ_UNIQUE, x, d);
      l2_req(0, CMD_STORE, x);
      l2_wait(0, d);
    end
    bound_settle();
    bound_timed(1, REQ_READ_SHARED, bound_line(3, P_WAYS), RSP_DATA, GNT_E,
                "ReadShared miss, victim held M by the other core", took);
    worst = (took > worst) ? took : worst;

    wait_quiet();
    bound_watch = 0;
    measure("reply bound, directed cases", worst, REPLY_BOUND, 4);
  endtask

  // Random requests one at a time, each after 16 idle cycles at the ports
  task automatic test_bound_serial();
    longint unsigned t0;
    int unsigned last_samples;
    bound_agents(1, 1 + rnd(4), 1 + rnd(4));
    l2_rate = 100;
    bound_pool();
    $display("[%0d] serial requests: memory reads in 1 to %0d cycles, B in %0d", cycle,
             mem_lat_max, mem_b_lat);
    bound_watch = 1;

    // Let one core act at a time until it sends a request, once the ports have been idle
    t0 = cycle;
    last_samples = 0;
    while (cycle - t0 < run_cycles) begin
      longint unsigned sent;
      bound_settle();
      sent = bound_count;
      while (bound_count == sent && cycle - t0 < run_cycles) begin
        l2_rand_on[rnd(2)] = 1;
        tick();
        for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
        tick();
      end
      if (bound_samples / 500 != last_samples / 500)
        $display("[%0d] serial requests: %0d answered, longest %0d cycles", cycle,
                 bound_samples, bound_max);
      last_samples = bound_samples;
    end
    wait_quiet();
    bound_watch = 0;
    bound_report("serial requests");
    measure("reply bound, serial requests", bound_max, REPLY_BOUND, bound_samples);

    // Drain and check memory outside the conditions, without the bound
    reply_bound_stop();
    flush_all();
    read_back(all_lines);
    final_memory_check();
  endtask

  function automatic void bound_report(string name);
    $display("%s: latency by tens of cycles %0d %0d %0d %0d %0d %0d %0d, 70 or more %0d", name,
             bound_hist[0], bound_hist[1], bound_hist[2], bound_hist[3], bound_hist[4],
             bound_hist[5], bound_hist[6], bound_hist[7]);
    $display("%s: %0d of %0d requests over %0d cycles, longest %s", name, bound_over,
             bound_samples, REPLY_BOUND, bound_max_what);
  endfunction

  // Random traffic from two cores, at most two requests open per core
  task automatic test_bound_random();
    longint unsigned t0;
    bound_agents(1, 1 + rnd(4), 1 + rnd(4));
    l2_rate = 40 + rnd(61);
    bound_pool();
    $display("[%0d] bound traffic: memory reads in 1 to %0d cycles, B in %0d, request rate %0d%%",
             cycle, mem_lat_max, mem_b_lat, l2_rate);
    bound_watch = 1;

    // Let a core issue only while it has fewer than two requests open
    t0 = cycle;
    while (cycle - t0 < run_cycles) begin
      for (int c = 0; c < 2; c++) l2_rand_on[c] = (l2_open[c] < BOUND_OPEN_MAX);
      tick();
      if ((cycle - t0) % 2000 == 0)
        $display("[%0d] bound traffic: %0d requests answered, longest %0d cycles", cycle,
                 bound_samples, bound_max);
    end
    for (int c = 0; c < C; c++) l2_rand_on[c] = 0;
    wait_quiet();
    bound_watch = 0;

    bound_report("bound traffic");
    $display("MEASURE reply time, two requests per core: longest %0d cycles (%0d requests)",
             bound_max, bound_samples);
    check(bound_samples != 0, "no request answered");

    flush_all();
    read_back(all_lines);
    final_memory_check();
  endtask

  `ISL_TEST("bound_cases", test_bound_cases())
  `ISL_TEST("bound_serial", test_bound_serial())
  `ISL_TEST("bound_random", test_bound_random())

`endif
