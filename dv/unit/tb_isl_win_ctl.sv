// Window controller unit test

module tb_isl_win_ctl;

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

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;
  localparam ENTRIES = P_MSHRS + P_SNPS + P_GRANTS;

  // The snapshot is taken once OPENING has lasted 4 cycles. An entry taken up to cycle 2 of
  // OPENING must be waited for, and one taken from cycle 8 on must not be.
  localparam SETTLE = 4;
  localparam MIDDLE_CYCLE = 3;
  localparam AFTER_CYCLE = 5;
  localparam MUST_BY = 2;
  localparam MAY_BY = 7;
  localparam READY_SLACK = 3;
  localparam RANDOM_CYCLES = 30000;
  localparam TRANSITION_LIMIT = 2000;

  // Design ports
  logic clk;
  logic rst_n;
  logic [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  logic [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  logic [WINDOWS-1:0] tp_act_win_en;
  logic [WINDOWS-1:0] en_next;
  logic [P_MSHRS-1:0] ms_free;
  logic [P_SNPS-1:0] sn_free;
  logic [P_GRANTS-1:0] tp_gt_free;
  logic [WINDOWS-1:0] mt_open_go;
  logic [WINDOWS-1:0] mt_sweep_done;
  wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  wire [WINDOWS-1:0] wc_win_recalled;
  wire [WINDOWS-1:0] wc_open_ready;
  wire [WINDOWS-1:0] wc_sweep_req;
  wire wc_rs_valid;
  logic sn_rs_ready;
  wire [SNP_OP_W-1:0] wc_rs_op;
  wire [WIN_IDX_W-1:0] wc_rs_win;
  wire [PAGE_W-1:0] wc_rs_base;
  wire [PAGE_W-1:0] wc_rs_limit;
  logic sn_rs_done;
  logic [WIN_IDX_W-1:0] sn_rs_win;
  wire wc_win_wake;

  isl_win_ctl #(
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
      .clk             (clk),
      .rst_n           (rst_n),
      .tp_act_win_base (tp_act_win_base),
      .tp_act_win_limit(tp_act_win_limit),
      .tp_act_win_en   (tp_act_win_en),
      .ms_free         (ms_free),
      .sn_free         (sn_free),
      .tp_gt_free      (tp_gt_free),
      .mt_open_go      (mt_open_go),
      .mt_sweep_done   (mt_sweep_done),
      .wc_win_state    (wc_win_state),
      .wc_win_recalled (wc_win_recalled),
      .wc_open_ready   (wc_open_ready),
      .wc_sweep_req    (wc_sweep_req),
      .wc_rs_valid     (wc_rs_valid),
      .sn_rs_ready     (sn_rs_ready),
      .wc_rs_op        (wc_rs_op),
      .wc_rs_win       (wc_rs_win),
      .wc_rs_base      (wc_rs_base),
      .wc_rs_limit     (wc_rs_limit),
      .sn_rs_done      (sn_rs_done),
      .sn_rs_win       (sn_rs_win),
      .wc_win_wake     (wc_win_wake)
  );

  // Reference state of one window
  typedef struct {
    logic [WIN_ST_W-1:0] state;
    int age;
    logic go_seen;
    logic sent;
    logic acked;
    logic recalled;
    logic closed_now;
    logic [ENTRIES-1:0] must_wait;
    logic [ENTRIES-1:0] may_wait;
    int may_clear_at;
    int moves;
  } win_t;

  win_t win[WINDOWS];

  // Entries in use, with the cycle each was taken
  logic [ENTRIES-1:0] busy;
  int taken_at[ENTRIES];

  // Environment settings
  logic auto_go;
  logic auto_sweep;
  int go_delay;
  int sweep_delay;
  int done_delay;
  int ready_pct;
  int busy_pct;

  // Engine and snoop engine stand-ins
  int go_timer[WINDOWS];
  int sweep_timer[WINDOWS];
  logic rs_open;
  logic [WIN_IDX_W-1:0] rs_win;
  logic [SNP_OP_W-1:0] rs_op;
  int rs_timer;
  logic rs_held;
  logic [SNP_OP_W-1:0] held_op;
  logic [WIN_IDX_W-1:0] held_win;
  logic [PAGE_W-1:0] held_base;
  logic [PAGE_W-1:0] held_limit;

  int cycle;
  int errors;
  int checks;
  int recalls;
  int invalidates;
  int wakes;
  int both_moving;
  int drain_waits;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [WIN_ST_W-1:0] shown(input int w);
    return wc_win_state[w*WIN_ST_W+:WIN_ST_W];
  endfunction

  function automatic string state_name(input logic [WIN_ST_W-1:0] s);
    case (s)
      WIN_CLOSED: return "CLOSED";
      WIN_OPENING: return "OPENING";
      WIN_OPEN: return "OPEN";
      default: return "CLOSING";
    endcase
  endfunction

  // Put the entries in use on the free vectors
  task automatic drive_free();
    ms_free = ~busy[0+:P_MSHRS];
    sn_free = ~busy[P_MSHRS+:P_SNPS];
    tp_gt_free = ~busy[P_MSHRS+P_SNPS+:P_GRANTS];
  endtask

  // Entries change between cycles and show from the next one
  task automatic take_entry(input int e);
    if (!busy[e]) begin
      busy[e] = 1'b1;
      taken_at[e] = cycle + 1;
    end
  endtask

  task automatic clear_model();
    for (int w = 0; w < WINDOWS; w++) begin
      win[w].state = WIN_CLOSED;
      win[w].age = 0;
      win[w].go_seen = 1'b0;
      win[w].sent = 1'b0;
      win[w].acked = 1'b0;
      win[w].recalled = 1'b0;
      win[w].closed_now = 1'b0;
      win[w].must_wait = '0;
      win[w].may_wait = '0;
      win[w].may_clear_at = 0;
      go_timer[w] = -1;
      sweep_timer[w] = -1;
    end
    rs_open  = 1'b0;
    rs_held  = 1'b0;
    rs_timer = -1;
  endtask

  // Start transitions the way the active enables ask
  task automatic model_start();
    for (int w = 0; w < WINDOWS; w++) begin
      if (win[w].state == WIN_CLOSED && tp_act_win_en[w]) begin
        win[w].state = WIN_OPENING;
        win[w].age = 0;
        win[w].go_seen = 1'b0;
        win[w].sent = 1'b0;
        win[w].acked = 1'b0;
        win[w].must_wait = '0;
        win[w].may_wait = '0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (busy[e]) begin
            win[w].must_wait[e] = 1'b1;
            win[w].may_wait[e]  = 1'b1;
          end
        end
      end else if (win[w].state == WIN_OPEN && !tp_act_win_en[w]) begin
        win[w].state = WIN_CLOSING;
        win[w].age   = 0;
        win[w].sent  = 1'b0;
      end
    end
  endtask

  // Compare every output with the reference at the end of a cycle
  task automatic check_outputs();
    for (int w = 0; w < WINDOWS; w++) begin
      checks++;
      if (shown(w) != win[w].state)
        fail($sformatf(
             "window %0d shows %s, expected %s", w, state_name(shown(w)), state_name(win[w].state)
             ));

      // Step 2 of opening
      if (wc_open_ready[w]) begin
        if (win[w].state != WIN_OPENING || win[w].go_seen || win[w].age < SETTLE)
          fail($sformatf(
               "window %0d ready at age %0d, state %s, go seen %b",
               w,
               win[w].age,
               state_name(
                   win[w].state
               ),
               win[w].go_seen
               ));
        if (win[w].must_wait != '0)
          fail($sformatf("window %0d ready with entries from before OPENING still in use", w));
      end else if (win[w].state == WIN_OPENING && !win[w].go_seen && win[w].may_wait == '0 &&
                   win[w].age >= MAY_BY + 1 && cycle >= win[w].may_clear_at + READY_SLACK) begin
        fail($sformatf(
             "window %0d not ready %0d cycles after its entries freed",
             w,
             cycle - win[w].may_clear_at
             ));
      end

      // Sweep request and recall flag
      checks++;
      if (wc_sweep_req[w] != (win[w].state == WIN_OPENING && win[w].acked))
        fail($sformatf(
             "window %0d sweep request %b, recall acknowledged %b", w, wc_sweep_req[w], win[w].acked
             ));
      if (wc_win_recalled[w] != win[w].recalled &&
          !(win[w].state == WIN_CLOSING && win[w].age == 0))
        fail($sformatf("window %0d recalled %b, expected %b", w, wc_win_recalled[w], win[w].recalled
             ));
    end

    // Wake exactly in the first cycle of CLOSED
    checks++;
    if (wc_win_wake != (win[0].closed_now || win[WINDOWS-1].closed_now))
      fail($sformatf(
           "wake %b, expected %b", wc_win_wake, win[0].closed_now || win[WINDOWS-1].closed_now));

    // Range snoop request
    if (wc_rs_valid) begin
      int w = wc_rs_win;
      checks++;
      if (rs_open) fail("range snoop requested while another is in progress");
      if (wc_rs_base != tp_act_win_base[w*PAGE_W+:PAGE_W] ||
          wc_rs_limit != tp_act_win_limit[w*PAGE_W+:PAGE_W])
        fail($sformatf("window %0d range snoop over %h..%h", w, wc_rs_base, wc_rs_limit));
      if (wc_rs_op == SNP_RANGE_RECALL) begin
        if (win[w].state != WIN_OPENING || !win[w].go_seen || win[w].sent)
          fail($sformatf(
               "window %0d range recall in %s, go seen %b",
               w,
               state_name(
                   win[w].state
               ),
               win[w].go_seen
               ));
      end else if (wc_rs_op == SNP_RANGE_INV) begin
        if (win[w].state != WIN_CLOSING || win[w].sent)
          fail($sformatf("window %0d range invalidate in %s", w, state_name(win[w].state)));
      end else begin
        fail($sformatf("range snoop opcode %0d", wc_rs_op));
      end
      if (rs_held && (wc_rs_op != held_op || wc_rs_win != held_win || wc_rs_base != held_base ||
                      wc_rs_limit != held_limit))
        fail("range snoop request changed before it was taken");
    end else if (rs_held) begin
      fail("range snoop request withdrawn");
    end
  endtask

  // Advance the reference and the stand-ins over the coming edge
  task automatic model_edge();
    rs_held = wc_rs_valid && !sn_rs_ready;
    held_op = wc_rs_op;
    held_win = wc_rs_win;
    held_base = wc_rs_base;
    held_limit = wc_rs_limit;
    for (int w = 0; w < WINDOWS; w++) win[w].closed_now = 1'b0;

    for (int w = 0; w < WINDOWS; w++) begin
      if (mt_open_go[w]) begin
        if (!wc_open_ready[w]) fail($sformatf("window %0d given go while not ready", w));
        win[w].go_seen = 1'b1;
      end
      if (mt_sweep_done[w]) begin
        win[w].state = WIN_OPEN;
        win[w].moves++;
      end
      if (win[w].state == WIN_OPENING || win[w].state == WIN_CLOSING) win[w].age++;
    end

    if (wc_rs_valid && sn_rs_ready) begin
      int w = wc_rs_win;
      win[w].sent = 1'b1;
      rs_open = 1'b1;
      rs_win = wc_rs_win;
      rs_op = wc_rs_op;
      rs_timer = done_delay == 0 ? 0 : $urandom_range(done_delay);
      if (wc_rs_op == SNP_RANGE_RECALL) recalls++;
      else invalidates++;
    end

    if (sn_rs_done) begin
      int w = sn_rs_win;
      if (win[w].state == WIN_OPENING) begin
        win[w].acked = 1'b1;
        win[w].recalled = 1'b1;
      end else begin
        win[w].state = WIN_CLOSED;
        win[w].closed_now = 1'b1;
        win[w].recalled = 1'b0;
        win[w].moves++;
        wakes++;
      end
    end
    for (int w = 0; w < WINDOWS; w++) if (win[w].state == WIN_CLOSING) win[w].recalled = 1'b0;

    // Entries stop counting once seen free
    for (int w = 0; w < WINDOWS; w++) begin
      logic [ENTRIES-1:0] was = win[w].may_wait;
      win[w].must_wait &= busy;
      win[w].may_wait &= busy;
      if (was != '0 && win[w].may_wait == '0) win[w].may_clear_at = cycle;
    end
  endtask

  // Play the maintenance engine and the snoop engine
  task automatic drive_environment();
    mt_open_go = '0;
    mt_sweep_done = '0;
    sn_rs_done = 1'b0;
    sn_rs_ready = !rs_open && ($urandom % 100 < ready_pct);

    for (int w = 0; w < WINDOWS; w++) begin
      if (wc_open_ready[w] && go_timer[w] < 0 && auto_go) go_timer[w] = $urandom_range(go_delay);
      if (go_timer[w] == 0) begin
        mt_open_go[w] = 1'b1;
        go_timer[w]   = -1;
      end else if (go_timer[w] > 0) begin
        go_timer[w]--;
      end
      if (wc_sweep_req[w] && sweep_timer[w] < 0 && auto_sweep)
        sweep_timer[w] = $urandom_range(sweep_delay);
      if (sweep_timer[w] == 0) begin
        mt_sweep_done[w] = 1'b1;
        sweep_timer[w]   = -1;
      end else if (sweep_timer[w] > 0) begin
        sweep_timer[w]--;
      end
    end

    if (rs_open && rs_timer == 0) begin
      sn_rs_done = 1'b1;
      sn_rs_win  = rs_win;
      rs_open    = 1'b0;
      rs_timer   = -1;
    end else if (rs_open) begin
      rs_timer--;
    end
  endtask

  // Take and free entries at random
  task automatic churn_entries();
    for (int e = 0; e < ENTRIES; e++) begin
      if (busy[e] && $urandom % 100 < 4) busy[e] = 1'b0;
      else if (!busy[e] && $urandom % 1000 < busy_pct) take_entry(e);
    end
  endtask

  // Record entries taken early in OPENING, which the snapshot must also catch
  task automatic note_new_entries();
    for (int w = 0; w < WINDOWS; w++) begin
      if (win[w].state == WIN_OPENING && win[w].age <= MAY_BY) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (busy[e] && taken_at[e] == cycle) begin
            win[w].may_wait[e] = 1'b1;
            if (win[w].age <= MUST_BY) win[w].must_wait[e] = 1'b1;
          end
        end
      end
    end
  endtask

  // One clock cycle: drive, check, then let the edge happen
  task automatic tick();
    @(posedge clk);
    #1 cycle++;
    tp_act_win_en = en_next;
    drive_environment();
    drive_free();
    #1 model_start();
    note_new_entries();
    #1 check_outputs();
    model_edge();
  endtask

  task automatic wait_states(input logic [WIN_ST_W-1:0] s0, input logic [WIN_ST_W-1:0] s1,
                             input string what);
    int start = cycle;
    while ((shown(0) != s0 || shown(WINDOWS - 1) != s1) && cycle - start < TRANSITION_LIMIT) tick();
    checks++;
    if (shown(0) != s0 || shown(WINDOWS - 1) != s1) fail($sformatf("%s did not finish", what));
    else $display("tb_isl_win_ctl: %s done in %0d cycles", what, cycle - start);
  endtask

  task automatic set_window(input int w, input logic [PAGE_W-1:0] base,
                            input logic [PAGE_W-1:0] limit);
    tp_act_win_base[w*PAGE_W+:PAGE_W]  = base;
    tp_act_win_limit[w*PAGE_W+:PAGE_W] = limit;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tp_act_win_en = '0;
    en_next = '0;
    busy = '0;
    mt_open_go = '0;
    mt_sweep_done = '0;
    sn_rs_done = 1'b0;
    sn_rs_ready = 1'b0;
    drive_free();
    clear_model();
    repeat (2) @(posedge clk);
    #1;
    checks++;
    if (wc_win_state != '0 || wc_open_ready != '0 || wc_sweep_req != '0 || wc_win_recalled != '0 ||
        wc_rs_valid || wc_win_wake)
      fail("outputs not idle in reset");
    rst_n = 1'b1;
  endtask

  // Hold an entry in use across the snapshot and free it late
  task automatic snapshot_case();
    int early;
    int late;
    int held;
    $display("tb_isl_win_ctl: snapshot wait");
    auto_go = 1'b1;
    held = $urandom_range(P_MSHRS - 1);
    take_entry(held);
    tick();
    en_next[0] = 1'b1;
    early = P_MSHRS + $urandom_range(P_SNPS - 1);
    late = P_MSHRS + P_SNPS + $urandom_range(P_GRANTS - 1);

    // Take one entry in cycle 1 of OPENING and one long after the snapshot
    for (int i = 0; i < 40; i++) begin
      if (i == 1) take_entry(early);
      if (i == 12) take_entry(late);
      if (i == 20) busy[held] = 1'b0;
      tick();
      checks++;
      if (wc_open_ready[0] && busy[early]) fail("ready while an early entry is in use");
    end
    checks++;
    if (!busy[early] || wc_open_ready[0] || win[0].go_seen)
      fail("window ready before the early entry freed");
    drain_waits++;

    // Free the early entry for one cycle only, then take it again
    busy[early] = 1'b0;
    tick();
    take_entry(early);
    wait_states(WIN_OPEN, WIN_CLOSED, "opening past an entry taken after the snapshot");
    checks++;
    if (!busy[late]) fail("entry taken after the snapshot freed too early for the check");
    busy = '0;
    en_next[0] = 1'b0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing");
  endtask

  // Take an entry late in the settle time and check that opening waits for it
  // It stands for an op decided under the old state that allocates after OPENING began.
  task automatic settle_case();
    int middle;
    int after;
    int ready_at;
    $display("tb_isl_win_ctl: entries taken around the snapshot");
    auto_go = 1'b1;
    busy = '0;
    middle = $urandom_range(P_MSHRS - 1);
    after = P_MSHRS + $urandom_range(P_SNPS - 1);
    en_next[0] = 1'b1;
    ready_at = -1;
    for (int i = 0; i < 50; i++) begin
      if (i == MIDDLE_CYCLE) take_entry(middle);
      if (i == AFTER_CYCLE) take_entry(after);
      if (i == 30) busy[middle] = 1'b0;
      if (i == 45) busy[after] = 1'b0;
      tick();
      if (ready_at < 0 && (wc_open_ready[0] || win[0].go_seen)) ready_at = i;
    end

    // Wait for the entry of the settle time, and not for the one taken after the snapshot
    checks++;
    if (ready_at < 30) fail($sformatf("ready in cycle %0d, before the settle-time entry freed", ready_at));
    checks++;
    if (ready_at < 0 || ready_at >= 45)
      fail($sformatf("ready in cycle %0d, held by an entry taken after the snapshot", ready_at));
    wait_states(WIN_OPEN, WIN_CLOSED, "opening after the settle-time entry");
    en_next[0] = 1'b0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing");
  endtask

  // Withhold go and check that no recall leaves
  task automatic barrier_case();
    int recalls_before = recalls;
    $display("tb_isl_win_ctl: barrier");
    auto_go = 1'b0;
    en_next = '1;
    repeat (300) tick();
    checks++;
    if (wc_open_ready != '1 || recalls != recalls_before || shown(0) != WIN_OPENING)
      fail($sformatf("barrier: ready %b, %0d recalls", wc_open_ready, recalls - recalls_before));

    // Release one window, then the other
    go_timer[WINDOWS-1] = 0;
    repeat (50) tick();
    checks++;
    if (wc_open_ready[0] != 1'b1 || win[0].sent) fail("window 0 moved without its go");
    go_timer[0] = 0;
    wait_states(WIN_OPEN, WIN_OPEN, "opening both windows through the barrier");
    auto_go = 1'b1;
  endtask

  // Reset in each step of opening and closing
  task automatic reset_case(input int step);
    $display("tb_isl_win_ctl: reset in step %0d", step);
    auto_go = 1'b1;
    auto_sweep = (step != 3);
    if (step >= 4) begin
      en_next = '1;
      wait_states(WIN_OPEN, WIN_OPEN, "opening before a reset in closing");
      en_next = '0;
    end else begin
      en_next = '1;
      if (step == 1) take_entry(3);
    end
    case (step)
      0: repeat (2) tick();
      1: repeat (12) tick();
      2: while (!win[0].sent && cycle < 100000) tick();
      3: while (!wc_sweep_req[0] && cycle < 100000) tick();
      4: tick();
      default: while (!win[0].sent && cycle < 100000) tick();
    endcase
    do_reset();

    // Open again in the first cycle after reset
    tp_act_win_en[0] = 1'b1;
    en_next[0] = 1'b1;
    auto_sweep = 1'b1;
    #1;
    checks++;
    if (shown(0) != WIN_OPENING) fail("enable in the first cycle after reset not shown");
    tick();
    checks++;
    if (shown(0) != WIN_OPENING || shown(WINDOWS - 1) != WIN_CLOSED)
      fail("no opening in the first cycle after reset");
    wait_states(WIN_OPEN, WIN_CLOSED, "opening after reset");
    en_next = '0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing after reset");
  endtask

  // Toggle both enables at random and keep entries busy
  task automatic random_case();
    int toggles;
    $display("tb_isl_win_ctl: random toggles over %0d cycles", RANDOM_CYCLES);
    toggles = 0;
    go_delay = 20;
    sweep_delay = 60;
    done_delay = 40;
    ready_pct = 50;
    busy_pct = 3;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      churn_entries();
      for (int w = 0; w < WINDOWS; w++) begin
        if ((win[w].state == WIN_CLOSED || win[w].state == WIN_OPEN) && $urandom % 100 == 0) begin
          if (win[w].state == WIN_CLOSED) set_window(w, PAGE_W'($urandom), PAGE_W'($urandom));
          en_next[w] = !en_next[w];
          toggles++;
        end
      end
      if ((win[0].state == WIN_OPENING || win[0].state == WIN_CLOSING) &&
          (win[WINDOWS-1].state == WIN_OPENING || win[WINDOWS-1].state == WIN_CLOSING))
        both_moving++;
      tick();
    end
    busy = '0;
    en_next = '0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing after random toggles");
    $display("tb_isl_win_ctl: %0d toggles, %0d cycles with both windows moving", toggles,
             both_moving);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    recalls = 0;
    invalidates = 0;
    wakes = 0;
    both_moving = 0;
    drain_waits = 0;
    auto_go = 1'b1;
    auto_sweep = 1'b1;
    go_delay = 6;
    sweep_delay = 10;
    done_delay = 8;
    ready_pct = 70;
    busy_pct = 0;
    tp_act_win_base = '0;
    tp_act_win_limit = '0;
    set_window(0, PAGE_W'(28'h0001_000), PAGE_W'(28'h0001_003));
    set_window(WINDOWS - 1, PAGE_W'(28'h0A00_010), PAGE_W'(28'h0A00_01F));
    sn_rs_win = '0;
    for (int w = 0; w < WINDOWS; w++) win[w].moves = 0;
    do_reset();
    $display("tb_isl_win_ctl: %0d windows, %0d MSHRs, %0d snoop entries, %0d grant entries",
             WINDOWS, P_MSHRS, P_SNPS, P_GRANTS);

    // Open and close one window, then both at once
    $display("tb_isl_win_ctl: single window");
    en_next[0] = 1'b1;
    wait_states(WIN_OPEN, WIN_CLOSED, "opening window 0");
    en_next[0] = 1'b0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing window 0");
    $display("tb_isl_win_ctl: both windows at once");
    en_next = '1;
    wait_states(WIN_OPEN, WIN_OPEN, "opening both windows");
    en_next = '0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing both windows");

    // Open one window while the other closes
    en_next[WINDOWS-1] = 1'b1;
    wait_states(WIN_CLOSED, WIN_OPEN, "opening window 1");
    en_next = 2'b01;
    wait_states(WIN_OPEN, WIN_CLOSED, "opening window 0 while window 1 closes");
    en_next = '0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing window 0");

    snapshot_case();
    settle_case();
    barrier_case();
    en_next = '0;
    wait_states(WIN_CLOSED, WIN_CLOSED, "closing both windows");
    for (int step = 0; step < 6; step++) reset_case(step);
    random_case();

    checks++;
    if (wakes != invalidates || recalls == 0 || drain_waits == 0)
      fail($sformatf("%0d wakes for %0d range invalidates, %0d recalls", wakes, invalidates, recalls
           ));
    $display("tb_isl_win_ctl: %0d range recalls, %0d range invalidates, %0d wakes", recalls,
             invalidates, wakes);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_win_ctl: FAIL");
    $display("tb_isl_win_ctl: PASS");
    $finish;
  end

endmodule
