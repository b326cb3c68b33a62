// Slice error merge unit test

module tb_isl_slice_err;

  localparam P_PA = 40;
  localparam LINE_W = P_PA - 6;
  localparam UNITS = 6;
  localparam KINDS = 8;
  localparam SEQ_W = 20;
  localparam RANDOM_CYCLES = 4000;
  localparam DRAIN_CYCLES = 40;
  localparam WATCHDOG_CYCLES = 20000;

  // Units in the order of their addresses' unit field
  localparam UNIT_TP = 0;
  localparam UNIT_MS = 1;
  localparam UNIT_SN = 2;
  localparam UNIT_DC = 3;
  localparam UNIT_WB = 4;
  localparam UNIT_OF = 5;

  // Event kinds as the configuration block decodes them
  localparam [2:0] KIND_CORR = 3'd0;
  localparam [2:0] KIND_UNCORR = 3'd1;
  localparam [2:0] KIND_MEM_READ = 3'd2;
  localparam [2:0] KIND_MEM_WRITE = 3'd3;
  localparam [2:0] KIND_PARITY = 3'd4;
  localparam [2:0] KIND_PROTO = 3'd5;

  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  localparam MORE_W = 5;

  reg               in_valid     [UNITS];
  reg  [       2:0] in_kind      [UNITS];
  reg  [LINE_W-1:0] in_addr      [UNITS];
  reg  [      15:0] in_info      [UNITS];
  reg               in_more      [UNITS];

  wire              sl_err_valid;
  wire [       2:0] sl_err_kind;
  wire [LINE_W-1:0] sl_err_addr;
  wire [      15:0] sl_err_info;
  wire [MORE_W-1:0] sl_err_more;
  wire [MORE_W-1:0] sl_err_drops;

  isl_slice_err #(
      .P_PA(P_PA)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tp_err_valid(in_valid[UNIT_TP]),
      .tp_err_kind (in_kind[UNIT_TP]),
      .tp_err_addr (in_addr[UNIT_TP]),
      .tp_err_info (in_info[UNIT_TP]),
      .tp_err_more (in_more[UNIT_TP]),
      .ms_err_valid(in_valid[UNIT_MS]),
      .ms_err_kind (in_kind[UNIT_MS]),
      .ms_err_addr (in_addr[UNIT_MS]),
      .ms_err_info (in_info[UNIT_MS]),
      .sn_err_valid(in_valid[UNIT_SN]),
      .sn_err_kind (in_kind[UNIT_SN]),
      .sn_err_addr (in_addr[UNIT_SN]),
      .sn_err_info (in_info[UNIT_SN]),
      .sn_err_more (in_more[UNIT_SN]),
      .dc_err_valid(in_valid[UNIT_DC]),
      .dc_err_kind (in_kind[UNIT_DC]),
      .dc_err_addr (in_addr[UNIT_DC]),
      .dc_err_info (in_info[UNIT_DC]),
      .wb_err_valid(in_valid[UNIT_WB]),
      .wb_err_kind (in_kind[UNIT_WB]),
      .wb_err_addr (in_addr[UNIT_WB]),
      .wb_err_info (in_info[UNIT_WB]),
      .of_err_valid(in_valid[UNIT_OF]),
      .of_err_kind (in_kind[UNIT_OF]),
      .of_err_addr (in_addr[UNIT_OF]),
      .of_err_info (in_info[UNIT_OF]),
      .of_err_more (in_more[UNIT_OF]),
      .sl_err_valid(sl_err_valid),
      .sl_err_kind (sl_err_kind),
      .sl_err_addr (sl_err_addr),
      .sl_err_info (sl_err_info),
      .sl_err_more (sl_err_more),
      .sl_err_drops(sl_err_drops)
  );

  int passed;
  int failed;
  int cycle;

  // Reference model: events not yet passed on, per unit and kind, oldest first
  // An entry marked further stands for a message dropped beside the one reported in its cycle,
  // which is counted but never logged itself.
  typedef struct {
    bit [LINE_W-1:0] addr;
    bit [15:0] info;
    bit further;
  } event_t;

  event_t waiting[UNITS][KINDS][$];
  int in_count[KINDS];
  int out_count[KINDS];
  bit [LINE_W-1:0] first_in_addr[UNITS][KINDS];
  bit [LINE_W-1:0] first_out_addr[UNITS][KINDS];
  bit first_in_seen[UNITS][KINDS];
  bit first_out_seen[UNITS][KINDS];
  int seq[UNITS];
  int drop_in;
  int drop_out;
  event_t proto_now[UNITS];
  bit proto_now_valid[UNITS];
  event_t proto_late[UNITS];
  bit proto_late_valid[UNITS];

  task automatic check(input bit ok, input string msg);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $error("%s", msg);
    end
  endtask

  // Put the unit in the top address bits so the model can tell units apart
  function automatic bit [LINE_W-1:0] unit_addr(input int unit, input int number);
    return {unit[2:0], {(LINE_W - 3 - SEQ_W) {1'b0}}, number[SEQ_W-1:0]};
  endfunction

  function automatic int addr_unit(input bit [LINE_W-1:0] addr);
    return addr[LINE_W-1-:3];
  endfunction

  task automatic clear_model();
    for (int u = 0; u < UNITS; u++) begin
      seq[u] = 0;
      for (int k = 0; k < KINDS; k++) waiting[u][k].delete();
    end
    drop_in  = 0;
    drop_out = 0;
    for (int u = 0; u < UNITS; u++) begin
      proto_now_valid[u]  = 1'b0;
      proto_late_valid[u] = 1'b0;
    end
    for (int k = 0; k < KINDS; k++) begin
      in_count[k]  = 0;
      out_count[k] = 0;
      for (int u = 0; u < UNITS; u++) begin
        first_in_seen[u][k]  = 1'b0;
        first_out_seen[u][k] = 1'b0;
      end
    end
  endtask

  task automatic idle_inputs();
    for (int u = 0; u < UNITS; u++) begin
      in_valid[u] = 1'b0;
      in_kind[u]  = 3'd0;
      in_addr[u]  = '0;
      in_info[u]  = '0;
      in_more[u]  = 1'b0;
    end
  endtask

  // Drive one event of a unit in this cycle and note it in the model
  task automatic report(input int unit, input bit [2:0] kind, input bit [LINE_W-1:0] addr);
    report_more(unit, kind, addr, 1'b0, 1'b0);
  endtask

  // Drive an event with the flag for further messages and, for the data array, bit 15 of its
  // INFO (its scrub dropped)
  task automatic report_more(input int unit, input bit [2:0] kind, input bit [LINE_W-1:0] addr,
                             input bit more, input bit drop);
    bit [15:0] info;
    info = addr[15:0] ^ 16'hA5C3;
    if (unit == UNIT_DC) info[15] = drop;
    report_info(unit, kind, addr, info, more);
  endtask

  // Drive an event with the INFO given
  task automatic report_info(input int unit, input bit [2:0] kind, input bit [LINE_W-1:0] addr,
                             input bit [15:0] info, input bit more);
    event_t entry;
    in_valid[unit] = 1'b1;
    in_kind[unit] = kind;
    in_addr[unit] = addr;
    in_info[unit] = info;
    in_more[unit] = more && (unit == UNIT_TP || unit == UNIT_SN || unit == UNIT_OF) &&
        (kind == KIND_PROTO);
    entry.addr = addr;
    entry.info = info;
    entry.further = in_more[unit];
    if (kind == KIND_PROTO && (unit == UNIT_TP || unit == UNIT_SN || unit == UNIT_OF)) begin
      proto_now[unit] = entry;
      proto_now_valid[unit] = 1'b1;
    end else begin
      note_event(unit, kind, entry, 1'b0);
    end
  endtask

  // Enter an event into the model, followed by one further event when it stands for more
  task automatic note_event(input int unit, input bit [2:0] kind, input event_t entry,
                            input bit more);
    bit further;
    further = entry.further || more;
    entry.further = 1'b0;
    waiting[unit][kind].push_back(entry);
    in_count[kind]++;
    if (unit == UNIT_DC && entry.info[15]) drop_in++;
    if (further) begin
      entry.further = 1'b1;
      entry.info = 16'h0;
      waiting[unit][kind].push_back(entry);
      in_count[kind]++;
    end
    if (!first_in_seen[unit][kind]) begin
      first_in_seen[unit][kind] = 1'b1;
      first_in_addr[unit][kind] = entry.addr;
    end
  endtask

  // Protocol events of the tag pipeline meet those that the snoop engine and the offer table
  // reported one cycle earlier. The one of the lowest core, an SRSP message ahead of a WDAT
  // beat, is passed on, and the others only add a further event to it.
  function automatic int proto_key(input bit [15:0] info);
    return {info[15:13], info[9]};
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      event_t cand[3];
      int cand_unit[3];
      int count;
      int first;
      count = 0;
      if (proto_now_valid[UNIT_TP]) begin
        cand[count] = proto_now[UNIT_TP];
        cand_unit[count++] = UNIT_TP;
      end
      if (proto_late_valid[UNIT_SN]) begin
        cand[count] = proto_late[UNIT_SN];
        cand_unit[count++] = UNIT_SN;
      end
      if (proto_late_valid[UNIT_OF]) begin
        cand[count] = proto_late[UNIT_OF];
        cand_unit[count++] = UNIT_OF;
      end
      first = 0;
      for (int n = 1; n < count; n++)
      if (proto_key(cand[n].info) < proto_key(cand[first].info)) first = n;
      if (count > 0) note_event(cand_unit[first], KIND_PROTO, cand[first], count > 1);
      for (int u = 0; u < UNITS; u++) begin
        proto_late[u] = proto_now[u];
        proto_late_valid[u] = proto_now_valid[u] && (u == UNIT_SN || u == UNIT_OF);
        proto_now_valid[u] = 1'b0;
      end
    end
  end

  // Check each passed event against the oldest waiting one of its unit and kind
  always @(posedge clk) begin
    if (rst_n && sl_err_valid) begin
      int unit;
      int kind;
      int taken;
      unit  = addr_unit(sl_err_addr);
      kind  = sl_err_kind;
      taken = 1 + sl_err_more;
      if (unit >= UNITS || waiting[unit][kind].size() == 0) begin
        check(1'b0, $sformatf(
              "cycle %0d: event kind %0d line %h passed with none waiting", cycle, kind, sl_err_addr
              ));
      end else begin
        check(
            !waiting[unit][kind][0].further && waiting[unit][kind][0].addr == sl_err_addr &&
                waiting[unit][kind][0].info == sl_err_info,
            $sformatf(
            "cycle %0d: unit %0d kind %0d passed line %h info %h, oldest is line %h info %h",
            cycle,
            unit,
            kind,
            sl_err_addr,
            sl_err_info,
            waiting[unit][kind][0].addr,
            waiting[unit][kind][0].info
            ));
        check(taken <= waiting[unit][kind].size(), $sformatf(
              "cycle %0d: unit %0d kind %0d counted %0d events, %0d waiting",
              cycle,
              unit,
              kind,
              taken,
              waiting[unit][kind].size()
              ));
        begin
          int drops_taken;
          drops_taken = 0;
          for (int n = 0; n < taken && waiting[unit][kind].size() != 0; n++) begin
            if (unit == UNIT_DC && !waiting[unit][kind][0].further &&
                waiting[unit][kind][0].info[15])
              drops_taken++;
            void'(waiting[unit][kind].pop_front());
          end
          check(drops_taken == int'(sl_err_info[15] && unit == UNIT_DC) + int'(sl_err_drops),
                $sformatf(
                "cycle %0d: unit %0d kind %0d passed %0d dropped scrubs, %0d were taken",
                cycle,
                unit,
                kind,
                int'(sl_err_info[15] && unit == UNIT_DC) + int'(sl_err_drops),
                drops_taken
                ));
          drop_out += drops_taken;
        end
      end
      out_count[kind] += taken;
      if (unit < UNITS && !first_out_seen[unit][kind]) begin
        first_out_seen[unit][kind] = 1'b1;
        first_out_addr[unit][kind] = sl_err_addr;
      end
    end
  end

  // Compare counts and first addresses of every kind once all is passed on
  task automatic check_totals(input string what);
    for (int k = 0; k < KINDS; k++) begin
      check(in_count[k] == out_count[k], $sformatf(
            "%s: kind %0d, %0d events in, %0d passed on", what, k, in_count[k], out_count[k]));
      for (int u = 0; u < UNITS; u++) begin
        check(
            first_in_seen[u][k] == first_out_seen[u][k] &&
                  (!first_in_seen[u][k] || first_in_addr[u][k] == first_out_addr[u][k]),
            $sformatf(
            "%s: unit %0d kind %0d, first line in %h, first passed %h",
            what,
            u,
            k,
            first_in_addr[u][k],
            first_out_addr[u][k]
            ));
        check(waiting[u][k].size() == 0, $sformatf(
              "%s: unit %0d kind %0d, %0d events lost", what, u, k, waiting[u][k].size()));
      end
    end
    check(drop_in == drop_out, $sformatf(
          "%s: %0d dropped scrubs in, %0d passed on", what, drop_in, drop_out));
    $display(
        "tb_isl_slice_err: %s, corrected %0d/%0d, parity %0d/%0d, protocol %0d/%0d, drops %0d/%0d in/out",
        what, in_count[KIND_CORR], out_count[KIND_CORR], in_count[KIND_PARITY],
        out_count[KIND_PARITY], in_count[KIND_PROTO], out_count[KIND_PROTO], drop_in, drop_out);
  endtask

  task automatic drain();
    idle_inputs();
    repeat (DRAIN_CYCLES) @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    clear_model();
    @(posedge clk);
    #1;
  endtask

  // Pick a kind that the unit can report
  function automatic bit [2:0] unit_kind(input int unit);
    case (unit)
      UNIT_TP: return ($urandom_range(0, 1) != 0) ? KIND_PARITY : KIND_PROTO;
      UNIT_MS: return KIND_MEM_READ;
      UNIT_SN: return KIND_PROTO;
      UNIT_OF: return KIND_PROTO;
      UNIT_DC: return ($urandom_range(0, 3) != 0) ? KIND_CORR : KIND_UNCORR;
      default: return KIND_MEM_WRITE;
    endcase
  endfunction

  // Report a random event of the unit, with further messages or a dropped scrub at times
  task automatic random_report(input int unit);
    bit [LINE_W-1:0] addr;
    addr = unit_addr(unit, seq[unit]++);
    report_more(unit, unit_kind(unit), addr, $urandom_range(0, 3) == 0, $urandom_range(0, 1) != 0);
  endtask

  // Record what leaves for the directed cases
  bit [LINE_W-1:0] passed_addr [$];
  bit [MORE_W-1:0] passed_more [$];
  bit [MORE_W-1:0] passed_drops[$];

  always @(posedge clk) begin
    if (rst_n && sl_err_valid) begin
      passed_addr.push_back(sl_err_addr);
      passed_more.push_back(sl_err_more);
      passed_drops.push_back(sl_err_drops);
    end
  end

  function automatic int find_passed(input bit [LINE_W-1:0] addr);
    foreach (passed_addr[n]) if (passed_addr[n] == addr) return n;
    return -1;
  endfunction

  // A protocol event that stands for messages of several cores is passed on with its count
  task automatic several_cores(input int unit);
    bit [LINE_W-1:0] addr;
    int n;
    do_reset();
    passed_addr.delete();
    passed_more.delete();
    passed_drops.delete();
    addr = unit_addr(unit, 'h70);
    report_more(unit, KIND_PROTO, addr, 1'b1, 1'b0);
    @(posedge clk);
    #1;
    drain();
    n = find_passed(addr);
    check(n >= 0 && passed_more[n] == 1, $sformatf(
          "unit %0d: messages of two cores passed on with count %0d, expected 1",
          unit,
          n >= 0 ? passed_more[n] : 0
          ));
    check_totals($sformatf("several cores at unit %0d", unit));
  endtask

  // Protocol INFO of an SRSP message or WDAT beat of a core
  function automatic bit [15:0] proto_info(input int core, input bit wdat, input int index);
    return {3'(core), 3'd1, wdat, !wdat, 2'd1, 6'(index)};
  endfunction

  // Stray messages that three units found in one slice edge cycle: the snoop engine and the
  // offer table report one cycle ahead of the grant table. Only the lowest core is passed on.
  task automatic several_units(input int tp_core, input int sn_core, input bit sn_wdat,
                               input int of_core, input int want_unit);
    bit [LINE_W-1:0] addr[UNITS];
    int n;
    do_reset();
    passed_addr.delete();
    passed_more.delete();
    passed_drops.delete();
    addr[UNIT_TP] = unit_addr(UNIT_TP, 'h90);
    addr[UNIT_SN] = unit_addr(UNIT_SN, 'h90);
    addr[UNIT_OF] = unit_addr(UNIT_OF, 'h90);
    report_info(UNIT_SN, KIND_PROTO, addr[UNIT_SN], proto_info(sn_core, sn_wdat, 1), 1'b0);
    report_info(UNIT_OF, KIND_PROTO, addr[UNIT_OF], proto_info(of_core, 1'b0, 2), 1'b0);
    @(posedge clk);
    #1;
    idle_inputs();
    report_info(UNIT_TP, KIND_PROTO, addr[UNIT_TP], proto_info(tp_core, 1'b0, 3), 1'b0);
    @(posedge clk);
    #1;
    drain();
    n = find_passed(addr[want_unit]);
    check(passed_addr.size() == 1 && n == 0 && passed_more[0] == 1, $sformatf(
          "cores %0d, %0d and %0d found together: %0d events, unit %0d passed %0b with count %0d",
          tp_core,
          sn_core,
          of_core,
          passed_addr.size(),
          want_unit,
          n == 0,
          (passed_more.size() != 0) ? passed_more[0] : 0
          ));
    check_totals($sformatf("several units, unit %0d first", want_unit));
  endtask

  // Make the corrected holder wait behind four other units, then report a second corrected error.
  // The second error carries a dropped scrub, so it must be passed on itself when the first has
  // none, and counted behind it when the first has one.
  task automatic drop_behind(input bit first_drop);
    bit [LINE_W-1:0] first;
    bit [LINE_W-1:0] second;
    int n;
    do_reset();
    passed_addr.delete();
    passed_more.delete();
    passed_drops.delete();
    first  = unit_addr(UNIT_DC, 'h80);
    second = unit_addr(UNIT_DC, 'h81);
    report(UNIT_TP, KIND_PARITY, unit_addr(UNIT_TP, 'h80));
    report(UNIT_MS, KIND_MEM_READ, unit_addr(UNIT_MS, 'h80));
    report(UNIT_SN, KIND_PROTO, unit_addr(UNIT_SN, 'h80));
    report(UNIT_WB, KIND_MEM_WRITE, unit_addr(UNIT_WB, 'h80));
    report_more(UNIT_DC, KIND_CORR, first, 1'b0, first_drop);
    @(posedge clk);
    #1;
    idle_inputs();
    report_more(UNIT_DC, KIND_CORR, second, 1'b0, 1'b1);
    @(posedge clk);
    #1;
    drain();
    n = find_passed(first);
    check(n >= 0, "drop behind a held error: first corrected error passed on");
    if (first_drop) begin
      check(n >= 0 && passed_drops[n] == 1 && find_passed(second) < 0, $sformatf(
            "drop behind a held drop: counted with it (drops %0d)", n >= 0 ? passed_drops[n] : 0));
    end else begin
      check(find_passed(second) >= 0 && (n < 0 || passed_drops[n] == 0),
            "drop behind a held error without one: passed on itself");
    end
    check_totals(first_drop ? "drop behind a drop" : "drop behind an error without one");
  endtask

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_isl_slice_err: FAIL, watchdog at cycle %0d", cycle);
  end

  initial begin
    int level;
    passed = 0;
    failed = 0;
    cycle  = 0;
    void'($urandom(32'h51CE));
    clear_model();
    do_reset();

    // Replay parity with a corrected error, then a second corrected error
    $display("tb_isl_slice_err: corrected error behind a waiting one");
    report(UNIT_TP, KIND_PARITY, unit_addr(UNIT_TP, 'h40));
    report(UNIT_DC, KIND_CORR, unit_addr(UNIT_DC, 1));
    @(posedge clk);
    #1;
    idle_inputs();
    report(UNIT_DC, KIND_CORR, unit_addr(UNIT_DC, 2));
    @(posedge clk);
    #1;
    drain();
    check(out_count[KIND_PARITY] == 1, $sformatf(
          "parity events passed on: %0d, expected 1", out_count[KIND_PARITY]));
    check(out_count[KIND_CORR] == 2, $sformatf(
          "corrected events passed on: %0d, expected 2", out_count[KIND_CORR]));
    check(first_out_addr[UNIT_DC][KIND_CORR] == unit_addr(UNIT_DC, 1), $sformatf(
          "first corrected line %h, expected %h",
          first_out_addr[UNIT_DC][KIND_CORR],
          unit_addr(
              UNIT_DC, 1
          )
          ));
    check_totals("directed case");

    // Messages of several cores dropped in one cycle
    $display("tb_isl_slice_err: messages of several cores in one cycle");
    several_cores(UNIT_TP);
    several_cores(UNIT_SN);
    several_cores(UNIT_OF);

    // Messages of several cores found by different units in one cycle
    $display("tb_isl_slice_err: messages of several cores found by different units");
    several_units(1, 5, 1'b0, 3, UNIT_TP);
    several_units(6, 2, 1'b0, 4, UNIT_SN);
    several_units(7, 5, 1'b1, 0, UNIT_OF);
    several_units(3, 3, 1'b1, 6, UNIT_TP);

    // Dropped scrubs behind a waiting corrected error
    $display("tb_isl_slice_err: dropped scrubs behind a waiting error");
    drop_behind(1'b0);
    drop_behind(1'b1);

    // Report from every unit in every cycle
    $display("tb_isl_slice_err: all units every cycle");
    do_reset();
    for (int c = 0; c < RANDOM_CYCLES / 4; c++) begin
      idle_inputs();
      for (int u = 0; u < UNITS; u++) random_report(u);
      @(posedge clk);
      #1;
    end
    drain();
    check_totals("all units every cycle");

    // Report in random bursts of random density
    $display("tb_isl_slice_err: random bursts");
    do_reset();
    level = 50;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if ($urandom_range(0, 63) == 0) level = $urandom_range(0, 4) * 25;
      idle_inputs();
      for (int u = 0; u < UNITS; u++) if ($urandom_range(1, 100) <= level) random_report(u);
      @(posedge clk);
      #1;
    end
    drain();
    check_totals("random bursts");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_slice_err: FAIL");
    $display("tb_isl_slice_err: PASS");
    $finish;
  end

endmodule
