// Data array controller and response buffer testbench

`timescale 1ns / 1ps

module tb_isl_data_ctl #(
    parameter P_SETS = 16,
    parameter P_WAYS = 4
);

  localparam P_CORES = 4;
  localparam P_SLICES = 1;
  localparam P_MSHRS = 4;
  localparam P_WBS = 4;
  localparam P_WATS = 4;
  localparam P_SNPS = 2;
  localparam P_WAITS = 2;
  localparam P_GRANTS = 4;
  localparam P_PA = 16;

  localparam LINE_W = P_PA - 6;
  localparam SET_W = $clog2(P_SETS);
  localparam WAY_W = $clog2(P_WAYS);
  localparam CORE_W = 2;
  localparam WB_W = 2;
  localparam HOME_LOCAL_W = 8;
  localparam RAM_W = 578;

  localparam [2:0] DC_RD = 3'd0;
  localparam [2:0] DC_RD_WB = 3'd1;
  localparam [2:0] DC_WR = 3'd2;
  localparam [2:0] DC_RD_WB_WR = 3'd3;
  localparam [2:0] DC_MERGE = 3'd4;
  localparam [2:0] RSP_DATA = 3'd0;
  localparam [2:0] RSP_WRITE_GO = 3'd2;
  localparam [2:0] ERR_CORR = 3'd0;
  localparam [2:0] ERR_UNCORR = 3'd1;

  logic clk;
  logic rst_n;

  // Command port
  logic tp_dc_valid;
  logic [2:0] tp_dc_op;
  logic [SET_W-1:0] tp_dc_set;
  logic [WAY_W-1:0] tp_dc_way;
  logic [LINE_W-1:0] tp_dc_addr;
  logic [511:0] tp_dc_wdata;
  logic [1:0] tp_dc_wpoison;
  logic [63:0] tp_dc_wmask;
  logic [WB_W-1:0] tp_dc_wb_idx;
  logic [CORE_W-1:0] tp_dc_core;
  logic [3:0] tp_dc_txid;
  logic [1:0] tp_dc_grant;
  logic [HOME_LOCAL_W-1:0] tp_dc_home;
  logic tp_dc_beat;

  // Response path
  logic dc_rs_valid;
  logic [CORE_W-1:0] dc_rs_core;
  logic [3:0] dc_rs_txid;
  logic [1:0] dc_rs_grant;
  logic [HOME_LOCAL_W-1:0] dc_rs_home;
  logic dc_rs_beat;
  logic [511:0] dc_rs_data;
  logic [1:0] dc_rs_poison;
  logic fe_rs_resv;
  logic [1:0] tp_rs_unresv;
  logic [5:0] rs_room;

  // Response room after reset, the response unit's queue depth
  localparam logic [5:0] ROOM_FULL = 6'd32;
  logic [5:0] room_floor = 6'd4;

  logic tp_rs_valid;
  logic [CORE_W-1:0] tp_rs_core;
  logic [2:0] tp_rs_op;
  logic [3:0] tp_rs_txid;
  logic [1:0] tp_rs_grant;
  logic [HOME_LOCAL_W-1:0] tp_rs_home;
  logic [P_CORES-1:0] rs_ro_tgt;
  logic [P_CORES-1:0] xb_ro_acc;
  logic [2:0] rs_ro_op;
  logic [P_CORES*4-1:0] rs_ro_txid;
  logic [1:0] rs_ro_grant;
  logic rs_ro_beat;
  logic rs_ro_last;
  logic rs_ro_poison;
  logic [HOME_LOCAL_W-1:0] rs_ro_home;
  logic [255:0] rs_ro_data;
  logic [P_CORES-1:0] rs_alt_tgt;
  logic [P_CORES-1:0] xb_alt_acc;
  logic [2:0] rs_alt_op;
  logic [P_CORES*4-1:0] rs_alt_txid;
  logic [1:0] rs_alt_grant;
  logic rs_alt_beat;
  logic rs_alt_last;
  logic rs_alt_poison;
  logic [HOME_LOCAL_W-1:0] rs_alt_home;
  logic [255:0] rs_alt_data;

  // Writeback, scrub, lookup and error outputs
  logic dc_wb_valid;
  logic [WB_W-1:0] dc_wb_idx;
  logic [511:0] dc_wb_data;
  logic [1:0] dc_wb_poison;
  logic dc_sc_valid;
  logic fe_sc_ready;
  logic [LINE_W-1:0] dc_sc_addr;
  logic [511:0] dc_sc_data;
  logic [1:0] dc_sc_poison;
  logic [LINE_W-1:0] tp_lk_addr_p1;
  logic dc_lk_block_p2;
  logic [P_WAYS-1:0] dc_lk_wmask_p2;
  logic dc_rel_valid;
  logic [LINE_W-1:0] dc_rel_addr;
  logic dc_err_valid;
  logic [2:0] dc_err_kind;
  logic [LINE_W-1:0] dc_err_addr;
  logic [15:0] dc_err_info;

  isl_data_ctl #(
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
  ) u_dc (
      .clk           (clk),
      .rst_n         (rst_n),
      .tp_dc_valid   (tp_dc_valid),
      .tp_dc_op      (tp_dc_op),
      .tp_dc_set     (tp_dc_set),
      .tp_dc_way     (tp_dc_way),
      .tp_dc_addr    (tp_dc_addr),
      .tp_dc_wdata   (tp_dc_wdata),
      .tp_dc_wpoison (tp_dc_wpoison),
      .tp_dc_wmask   (tp_dc_wmask),
      .tp_dc_wb_idx  (tp_dc_wb_idx),
      .tp_dc_core    (tp_dc_core),
      .tp_dc_txid    (tp_dc_txid),
      .tp_dc_grant   (tp_dc_grant),
      .tp_dc_home    (tp_dc_home),
      .tp_dc_beat    (tp_dc_beat),
      .dc_rs_valid   (dc_rs_valid),
      .dc_rs_core    (dc_rs_core),
      .dc_rs_txid    (dc_rs_txid),
      .dc_rs_grant   (dc_rs_grant),
      .dc_rs_home    (dc_rs_home),
      .dc_rs_beat    (dc_rs_beat),
      .dc_rs_data    (dc_rs_data),
      .dc_rs_poison  (dc_rs_poison),
      .dc_wb_valid   (dc_wb_valid),
      .dc_wb_idx     (dc_wb_idx),
      .dc_wb_data    (dc_wb_data),
      .dc_wb_poison  (dc_wb_poison),
      .dc_sc_valid   (dc_sc_valid),
      .fe_sc_ready   (fe_sc_ready),
      .dc_sc_addr    (dc_sc_addr),
      .dc_sc_data    (dc_sc_data),
      .dc_sc_poison  (dc_sc_poison),
      .tp_lk_addr_p1 (tp_lk_addr_p1),
      .dc_lk_block_p2(dc_lk_block_p2),
      .dc_lk_wmask_p2(dc_lk_wmask_p2),
      .dc_rel_valid  (dc_rel_valid),
      .dc_rel_addr   (dc_rel_addr),
      .dc_err_valid  (dc_err_valid),
      .dc_err_kind   (dc_err_kind),
      .dc_err_addr   (dc_err_addr),
      .dc_err_info   (dc_err_info)
  );

  isl_rsp #(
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
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_rs_resv   (fe_rs_resv),
      .tp_rs_unresv (tp_rs_unresv),
      .rs_room      (rs_room),
      .tp_rs_valid  (tp_rs_valid),
      .tp_rs_core   (tp_rs_core),
      .tp_rs_op     (tp_rs_op),
      .tp_rs_txid   (tp_rs_txid),
      .tp_rs_grant  (tp_rs_grant),
      .tp_rs_home   (tp_rs_home),
      .dc_rs_valid  (dc_rs_valid),
      .dc_rs_core   (dc_rs_core),
      .dc_rs_txid   (dc_rs_txid),
      .dc_rs_grant  (dc_rs_grant),
      .dc_rs_home   (dc_rs_home),
      .dc_rs_beat   (dc_rs_beat),
      .dc_rs_data   (dc_rs_data),
      .dc_rs_poison (dc_rs_poison),
      .rs_ro_tgt    (rs_ro_tgt),
      .xb_ro_acc    (xb_ro_acc),
      .rs_ro_op     (rs_ro_op),
      .rs_ro_txid   (rs_ro_txid),
      .rs_ro_grant  (rs_ro_grant),
      .rs_ro_beat   (rs_ro_beat),
      .rs_ro_last   (rs_ro_last),
      .rs_ro_poison (rs_ro_poison),
      .rs_ro_home   (rs_ro_home),
      .rs_ro_data   (rs_ro_data),
      .rs_alt_tgt   (rs_alt_tgt),
      .xb_alt_acc   (xb_alt_acc),
      .rs_alt_op    (rs_alt_op),
      .rs_alt_txid  (rs_alt_txid),
      .rs_alt_grant (rs_alt_grant),
      .rs_alt_beat  (rs_alt_beat),
      .rs_alt_last  (rs_alt_last),
      .rs_alt_poison(rs_alt_poison),
      .rs_alt_home  (rs_alt_home),
      .rs_alt_data  (rs_alt_data)
  );

  // Reference contents per set and way
  logic [511:0] ref_data[P_SETS][P_WAYS];
  logic [1:0] ref_poison[P_SETS][P_WAYS];
  logic [1:0] ref_undefined[P_SETS][P_WAYS];

  // Expected outputs in order
  typedef struct {
    logic [CORE_W-1:0] core;
    logic [2:0] op;
    logic [3:0] txid;
    logic [1:0] grant;
    logic [HOME_LOCAL_W-1:0] home;
    logic beat;
    logic last;
    logic poison;
    logic check_data;
    logic [255:0] data;
  } beat_t;

  typedef struct {
    logic [WB_W-1:0] idx;
    logic [511:0] data;
    logic [1:0] poison;
  } victim_t;

  typedef struct {
    logic [2:0] kind;
    logic [LINE_W-1:0] addr;
    bit drop;
  } error_t;

  beat_t exp_beats[$];
  victim_t exp_victims[$];
  error_t exp_errors[$];

  int passed;
  int failed;
  int busy_left[4];
  bit accept_random;
  bit accept_hold;
  int beats_seen;

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Drive command and reservation pulses from the cycle they fall in
  // A pulse is one write of its cycle number and is never cleared. Verilator 5.052 commits two
  // nonblocking writes of one variable in one time step in source order, not in the order they
  // ran, so a clear at the end of one command overrode the next command in the same step.
  int cycle;
  int cmd_cycle;
  int resv_cycle;

  always @(posedge clk) cycle <= cycle + 1;
  assign tp_dc_valid = (cmd_cycle == cycle);
  assign fe_rs_resv  = (resv_cycle == cycle);

  function automatic logic [LINE_W-1:0] line_of(input int set, input int way);
    logic [LINE_W-1:0] line;
    line = {LINE_W{1'b0}};
    line[SET_W-1:0] = set[SET_W-1:0];
    line[LINE_W-1:SET_W] = way[LINE_W-SET_W-1:0] + 3;
    return line;
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  function automatic int cycles_of(input logic [2:0] op);
    case (op)
      DC_RD_WB_WR: return 4;
      DC_MERGE: return 5;
      default: return 2;
    endcase
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s", what);
    end
  endtask

  // Flip one stored bit of a line once earlier writes have reached the array
  task automatic flip_bit(input int set, input int way, input int bit_index);
    int row;
    repeat (4) @(posedge clk);
    row = (set >> 2) * P_WAYS + way;
    case (set & 3)
      0:
      u_dc.gen_bank[0].u_ram.ram_mem[row][bit_index] = ~u_dc.gen_bank[0].u_ram.ram_mem[row][bit_index];
      1:
      u_dc.gen_bank[1].u_ram.ram_mem[row][bit_index] = ~u_dc.gen_bank[1].u_ram.ram_mem[row][bit_index];
      2:
      u_dc.gen_bank[2].u_ram.ram_mem[row][bit_index] = ~u_dc.gen_bank[2].u_ram.ram_mem[row][bit_index];
      default:
      u_dc.gen_bank[3].u_ram.ram_mem[row][bit_index] = ~u_dc.gen_bank[3].u_ram.ram_mem[row][bit_index];
    endcase
  endtask

  // Wait until a bank is free, then drive one command for one cycle
  task automatic issue(input logic [2:0] op, input int set, input int way,
                       input logic [511:0] wdata, input logic [1:0] wpoison,
                       input logic [63:0] wmask, input int wb_idx, input int core, input int txid,
                       input logic beat);
    // Room read here lags the reservation made one cycle earlier, so keep two slots spare
    while ((busy_left[set&3] != 0) || ((op == DC_RD) && (rs_room < room_floor))) @(posedge clk);
    cmd_cycle <= cycle + 1;
    tp_dc_op <= op;
    tp_dc_set <= set[SET_W-1:0];
    tp_dc_way <= way[WAY_W-1:0];
    tp_dc_addr <= line_of(set, way);
    tp_dc_wdata <= wdata;
    tp_dc_wpoison <= wpoison;
    tp_dc_wmask <= wmask;
    tp_dc_wb_idx <= wb_idx[WB_W-1:0];
    tp_dc_core <= core[CORE_W-1:0];
    tp_dc_txid <= txid[3:0];
    tp_dc_grant <= 2'd1;
    tp_dc_home <= {2'd0, txid[5:0]};
    tp_dc_beat <= beat;
    if (op == DC_RD) resv_cycle <= cycle + 1;
    busy_left[set&3] = cycles_of(op) + 1;
    @(posedge clk);
  endtask

  // Expect what a read of the reference line returns, with error bits already injected
  task automatic expect_read(input logic [2:0] op, input int set, input int way, input int wb_idx,
                             input int core, input int txid, input logic beat,
                             input logic [1:0] double_beats);
    beat_t b;
    victim_t v;
    logic [1:0] poison;
    poison = ref_poison[set][way] | double_beats;
    if (op == DC_RD) begin
      for (int k = 0; k < 2; k++) begin
        b.core = core[CORE_W-1:0];
        b.op = RSP_DATA;
        b.txid = txid[3:0];
        b.grant = 2'd1;
        b.home = {2'd0, txid[5:0]};
        b.beat = (k == 0) ? beat : !beat;
        b.last = (k == 1);
        b.poison = poison[b.beat];
        b.check_data = !double_beats[b.beat] && !ref_undefined[set][way][b.beat];
        b.data = ref_data[set][way][b.beat*256+:256];
        exp_beats.push_back(b);
      end
    end else begin
      v.idx = wb_idx[WB_W-1:0];
      v.data = ref_data[set][way];
      v.poison = poison;
      exp_victims.push_back(v);
    end
  endtask

  // Take offered beats at once, or on two cycles in three with backpressure
  logic [1:0] accept_now;

  always @(posedge clk) begin
    accept_now[0] <= !accept_hold && (!accept_random || ($urandom % 3 != 0));
    accept_now[1] <= !accept_hold && (!accept_random || ($urandom % 3 != 0));
  end
  assign xb_ro_acc  = (rst_n && accept_now[0]) ? rs_ro_tgt : '0;
  assign xb_alt_acc = (rst_n && accept_now[1]) ? rs_alt_tgt : '0;

  // Check one taken beat against the oldest expected beat of its core
  // Each core keeps its order, while the two lanes may pass each other.
  task automatic take_beat(input logic [P_CORES-1:0] tgt, input logic [2:0] op,
                           input logic [P_CORES*4-1:0] txid, input logic [1:0] grant,
                           input logic beat, input logic last, input logic poison,
                           input logic [HOME_LOCAL_W-1:0] home, input logic [255:0] data);
    beat_t b;
    int found;
    found = -1;
    beats_seen++;
    for (int i = 0; i < exp_beats.size(); i++) begin
      if (tgt == (1 << exp_beats[i].core)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      check(0, "response beat with nothing expected for its core");
    end else begin
      b = exp_beats[found];
      exp_beats.delete(found);
      check(op == b.op, "response opcode");
      check(txid[b.core*4+:4] == b.txid, $sformatf(
            "response txid %0d, expected %0d", txid[b.core*4+:4], b.txid));
      check(home == b.home, "response home");
      check(last == b.last, "response last");
      if (b.op == RSP_DATA) begin
        check(grant == b.grant, "response grant");
        check(beat == b.beat, "beat index");
        check(poison == b.poison, "beat poison");
        if (b.check_data) check(data == b.data, "beat data");
      end
    end
  endtask

  // Check response beats as cores take them
  always @(posedge clk) begin
    if (rst_n && |(rs_ro_tgt & xb_ro_acc))
      take_beat(rs_ro_tgt, rs_ro_op, rs_ro_txid, rs_ro_grant, rs_ro_beat, rs_ro_last, rs_ro_poison,
                rs_ro_home, rs_ro_data);
    if (rst_n && |(rs_alt_tgt & xb_alt_acc))
      take_beat(rs_alt_tgt, rs_alt_op, rs_alt_txid, rs_alt_grant, rs_alt_beat, rs_alt_last,
                rs_alt_poison, rs_alt_home, rs_alt_data);
  end

  // Check victim data as it leaves D3
  always @(posedge clk) begin
    if (rst_n && dc_wb_valid) begin
      victim_t v;
      if (exp_victims.size() == 0) begin
        check(0, "victim data with nothing expected");
      end else begin
        v = exp_victims.pop_front();
        check(dc_wb_idx == v.idx, "victim entry index");
        check(dc_wb_poison == v.poison, "victim poison");
        for (int k = 0; k < 2; k++) begin
          if (!v.poison[k]) check(dc_wb_data[k*256+:256] == v.data[k*256+:256], "victim data");
        end
      end
    end
  end

  // Check error events
  always @(posedge clk) begin
    if (rst_n && dc_err_valid) begin
      error_t e;
      if (exp_errors.size() == 0) begin
        check(0, "error event with nothing expected");
      end else begin
        e = exp_errors.pop_front();
        check(dc_err_kind == e.kind, "error kind");
        check(dc_err_addr == e.addr, "error address");
        check(
            dc_err_info[15] == e.drop, $sformatf(
            "error of line %h: dropped-scrub bit %0b, expected %0b", e.addr, dc_err_info[15], e.drop
            ));
      end
    end
  end

  // Count down bank occupancy
  always @(posedge clk) begin
    for (int k = 0; k < 4; k++) if (busy_left[k] > 0) busy_left[k]--;
  end

  task automatic wait_idle();
    repeat (8) @(posedge clk);
    while (exp_beats.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Write a fresh line into the array and the reference
  task automatic write_line(input int set, input int way, input logic [1:0] poison);
    logic [511:0] data;
    data = random_line();
    issue(DC_WR, set, way, data, poison, '1, 0, 0, 0, 1'b0);
    ref_data[set][way] = data;
    ref_poison[set][way] = poison;
    ref_undefined[set][way] = 2'b00;
  endtask

  // Take the offered scrub and write it back as the tag pipeline would, five cycles later
  task automatic take_scrub(input logic [LINE_W-1:0] addr, input logic [511:0] data,
                            input logic [1:0] poison, input int set, input int way);
    int waited;
    logic [511:0] taken_data;
    logic [1:0] taken_poison;
    waited = 0;
    while (!dc_sc_valid && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    check(dc_sc_valid, "scrub offered");
    check(dc_sc_addr == addr, "scrub address");
    check(dc_sc_poison == poison, "scrub poison");
    for (int k = 0; k < 2; k++) begin
      if (!poison[k]) check(dc_sc_data[k*256+:256] == data[k*256+:256], "scrub data");
    end
    taken_data = dc_sc_data;
    taken_poison = dc_sc_poison;
    fe_sc_ready <= 1'b1;
    @(posedge clk);
    fe_sc_ready <= 1'b0;
    repeat (4) @(posedge clk);
    cmd_cycle <= cycle + 1;
    tp_dc_op <= DC_WR;
    tp_dc_set <= set[SET_W-1:0];
    tp_dc_way <= way[WAY_W-1:0];
    tp_dc_addr <= addr;
    tp_dc_wdata <= taken_data;
    tp_dc_wpoison <= taken_poison;
    busy_left[set&3] = 3;
    @(posedge clk);
  endtask

  int txid;

  initial begin
    passed = 0;
    failed = 0;
    txid = 0;
    beats_seen = 0;
    accept_random = 1'b0;
    for (int k = 0; k < 4; k++) busy_left[k] = 0;
    rst_n = 1'b0;
    cycle = 0;
    cmd_cycle = -1;
    resv_cycle = -1;
    tp_dc_op = DC_RD;
    tp_dc_set = '0;
    tp_dc_way = '0;
    tp_dc_addr = '0;
    tp_dc_wdata = '0;
    tp_dc_wpoison = '0;
    tp_dc_wmask = '0;
    tp_dc_wb_idx = '0;
    tp_dc_core = '0;
    tp_dc_txid = '0;
    tp_dc_grant = '0;
    tp_dc_home = '0;
    tp_dc_beat = 1'b0;
    tp_rs_unresv = 2'd0;
    tp_rs_valid = 1'b0;
    tp_rs_core = '0;
    tp_rs_op = '0;
    tp_rs_txid = '0;
    tp_rs_grant = '0;
    tp_rs_home = '0;
    fe_sc_ready = 1'b0;
    tp_lk_addr_p1 = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(rs_room == ROOM_FULL, "room after reset");

    // Fill every line, then read each one back with both critical beats
    $display("data_ctl: write and read every line");
    for (int s = 0; s < P_SETS; s++) for (int w = 0; w < P_WAYS; w++) write_line(s, w, 2'b00);
    for (int s = 0; s < P_SETS; s++) begin
      for (int w = 0; w < P_WAYS; w++) begin
        expect_read(DC_RD, s, w, 0, s % P_CORES, txid, s[0] ^ w[0], 2'b00);
        issue(DC_RD, s, w, '0, 2'b00, '0, 0, s % P_CORES, txid, s[0] ^ w[0]);
        txid++;
      end
    end
    wait_idle();
    check(rs_room == ROOM_FULL, "room returns after reads");

    // Use up the whole room with the lanes held, then drain it
    $display("data_ctl: every response slot reserved");
    accept_hold = 1'b1;
    room_floor = 6'd2;
    for (int k = 0; k < ROOM_FULL / 2; k++) begin
      expect_read(DC_RD, k, 1, 0, k % P_CORES, txid, k[0], 2'b00);
      issue(DC_RD, k, 1, '0, 2'b00, '0, 0, k % P_CORES, txid, k[0]);
      txid++;

      // Let the room count take the reservation before the next read looks at it
      repeat (2) @(posedge clk);
    end
    repeat (8) @(posedge clk);
    check(rs_room == 6'd0, $sformatf("room used up with the lanes held (%0d left)", rs_room));
    room_floor = 6'd4;
    accept_hold = 1'b0;
    wait_idle();
    check(rs_room == ROOM_FULL, "room returns after the held lanes drain");

    // Victim reads and victim read then write
    $display("data_ctl: victim reads");
    for (int k = 0; k < 8; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      expect_read(DC_RD_WB, s, w, k % P_WBS, 0, 0, 1'b0, 2'b00);
      issue(DC_RD_WB, s, w, '0, 2'b00, '0, k % P_WBS, 0, 0, 1'b0);
    end
    for (int k = 0; k < 8; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      automatic logic [511:0] data = random_line();
      expect_read(DC_RD_WB_WR, s, w, k % P_WBS, 0, 0, 1'b0, 2'b00);
      issue(DC_RD_WB_WR, s, w, data, 2'b01, '1, k % P_WBS, 0, 0, 1'b0);
      ref_data[s][w]   = data;
      ref_poison[s][w] = 2'b01;
    end
    wait_idle();
    check(exp_victims.size() == 0, "every victim read returned");

    // Partial merges
    $display("data_ctl: merges");
    for (int k = 0; k < 12; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      automatic logic [511:0] data = random_line();
      automatic logic [63:0] mask = {$urandom, $urandom};
      if (k == 0) mask = '1;
      if (k == 1) mask = '0;
      issue(DC_MERGE, s, w, data, 2'b00, mask, 0, 0, 0, 1'b0);
      for (int by = 0; by < 64; by++) if (mask[by]) ref_data[s][w][by*8+:8] = data[by*8+:8];
      if (&mask[31:0]) ref_poison[s][w][0] = 1'b0;
      if (&mask[63:32]) ref_poison[s][w][1] = 1'b0;
      expect_read(DC_RD, s, w, 0, 1, txid, 1'b1, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 1, txid, 1'b1);
      txid++;
    end
    wait_idle();

    // Single-bit errors in data and check bits: corrected, logged and scrubbed
    $display("data_ctl: single-bit errors");
    for (int k = 0; k < 6; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      automatic int bit_index = (k < 3) ? ($urandom % 512) : (512 + $urandom % 64);
      error_t e;
      write_line(s, w, 2'b00);
      flip_bit(s, w, bit_index);
      e.kind = ERR_CORR;
      e.addr = line_of(s, w);
      exp_errors.push_back(e);
      expect_read(DC_RD, s, w, 0, 2, txid, 1'b0, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 2, txid, 1'b0);
      txid++;
      take_scrub(line_of(s, w), ref_data[s][w], 2'b00, s, w);
      wait_idle();
      expect_read(DC_RD, s, w, 0, 2, txid, 1'b1, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 2, txid, 1'b1);
      txid++;
      wait_idle();
      check(exp_errors.size() == 0, "scrubbed line reads clean");
    end

    // Double-bit errors: beat poisoned, logged, scrub writes the poison flag
    $display("data_ctl: double-bit errors");
    for (int k = 0; k < 4; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      automatic int word = $urandom % 8;
      automatic int beat = word / 4;
      error_t e;
      write_line(s, w, 2'b00);
      flip_bit(s, w, word * 64 + 3);
      flip_bit(s, w, word * 64 + 40);
      e.kind = ERR_UNCORR;
      e.addr = line_of(s, w);
      exp_errors.push_back(e);
      expect_read(DC_RD, s, w, 0, 3, txid, 1'b0, 2'(1 << beat));
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 3, txid, 1'b0);
      txid++;
      take_scrub(line_of(s, w), ref_data[s][w], 2'(1 << beat), s, w);
      ref_poison[s][w] = 2'(1 << beat);
      ref_undefined[s][w] = 2'(1 << beat);
      wait_idle();
      expect_read(DC_RD, s, w, 0, 3, txid, 1'b0, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 3, txid, 1'b0);
      txid++;
      wait_idle();
      check(exp_errors.size() == 0, "poisoned line reads without a new error");
    end

    // A newer write reaches the line while its scrub waits: the scrub write must be dropped
    $display("data_ctl: scrub overtaken by a newer write");
    begin
      automatic int s = 5 % P_SETS;
      automatic int w = 2 % P_WAYS;
      logic [511:0] old_data;
      error_t e;
      write_line(s, w, 2'b00);
      old_data = ref_data[s][w];
      flip_bit(s, w, 100);
      e.kind = ERR_CORR;
      e.addr = line_of(s, w);
      exp_errors.push_back(e);
      expect_read(DC_RD, s, w, 0, 0, txid, 1'b0, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 0, txid, 1'b0);
      txid++;
      wait_idle();
      tp_lk_addr_p1 <= line_of(s, w);
      @(posedge clk);
      @(posedge clk);
      check(dc_lk_block_p2, "pending scrub blocks its line");
      write_line(s, w, 2'b00);
      take_scrub(line_of(s, w), old_data, 2'b00, s, w);
      wait_idle();
      expect_read(DC_RD, s, w, 0, 0, txid, 1'b0, 2'b00);
      issue(DC_RD, s, w, '0, 2'b00, '0, 0, 0, txid, 1'b0);
      txid++;
      wait_idle();
    end

    // Two scrubs wait at once: each names its way to lookups, and both are offered in order
    $display("data_ctl: two waiting scrubs");
    begin
      int s_pick[2];
      int w_pick[2];
      s_pick = '{1, 2};
      w_pick = '{1 % P_WAYS, 3 % P_WAYS};
      for (int k = 0; k < 2; k++) begin
        error_t e;
        write_line(s_pick[k], w_pick[k], 2'b00);
        flip_bit(s_pick[k], w_pick[k], 17 + k);
        e.kind = ERR_CORR;
        e.addr = line_of(s_pick[k], w_pick[k]);
        exp_errors.push_back(e);
        expect_read(DC_RD, s_pick[k], w_pick[k], 0, 1, txid, 1'b0, 2'b00);
        issue(DC_RD, s_pick[k], w_pick[k], '0, 2'b00, '0, 0, 1, txid, 1'b0);
        txid++;
        wait_idle();
      end
      for (int k = 0; k < 2; k++) begin
        tp_lk_addr_p1 <= line_of(s_pick[k], w_pick[k]) + (LINE_W'(1) << SET_W);
        @(posedge clk);
        @(posedge clk);
        check(dc_lk_wmask_p2 == (P_WAYS'(1) << w_pick[k]), $sformatf(
              "scrub %0d of set %0d way %0d: lookup way mask %b", k, s_pick[k], w_pick[k],
              dc_lk_wmask_p2));
      end
      tp_lk_addr_p1 <= '0;
      for (int k = 0; k < 2; k++) begin
        take_scrub(line_of(s_pick[k], w_pick[k]), ref_data[s_pick[k]][w_pick[k]], 2'b00,
                   s_pick[k], w_pick[k]);
      end
      wait_idle();
      check(exp_errors.size() == 0, "both scrubbed lines logged");
    end

    // Three corrected reads in quick succession: the third finds both scrub slots full, so its
    // scrub is dropped, its event carries bit 15, and the line still holds the error
    $display("data_ctl: third scrub dropped");
    begin
      int s_pick[3];
      int w_pick[3];
      for (int k = 0; k < 3; k++) begin
        s_pick[k] = (21 + k) % P_SETS;
        w_pick[k] = (2 + k) % P_WAYS;
        write_line(s_pick[k], w_pick[k], 2'b00);
        flip_bit(s_pick[k], w_pick[k], 30 + 70 * k);
      end
      wait_idle();
      for (int k = 0; k < 3; k++) begin
        error_t e;
        e.kind = ERR_CORR;
        e.addr = line_of(s_pick[k], w_pick[k]);
        e.drop = (k == 2);
        exp_errors.push_back(e);
        expect_read(DC_RD, s_pick[k], w_pick[k], 0, 1, txid, 1'b0, 2'b00);
        issue(DC_RD, s_pick[k], w_pick[k], '0, 2'b00, '0, 0, 1, txid, 1'b0);
        txid++;
      end
      wait_idle();
      check(exp_errors.size() == 0, "three corrected reads logged");
      for (int k = 0; k < 2; k++) begin
        take_scrub(line_of(s_pick[k], w_pick[k]), ref_data[s_pick[k]][w_pick[k]], 2'b00, s_pick[k],
                   w_pick[k]);
      end
      wait_idle();
      check(!dc_sc_valid, "no scrub offered for the dropped one");
      begin
        error_t e;
        e.kind = ERR_CORR;
        e.addr = line_of(s_pick[2], w_pick[2]);
        e.drop = 1'b0;
        exp_errors.push_back(e);
        expect_read(DC_RD, s_pick[2], w_pick[2], 0, 1, txid, 1'b0, 2'b00);
        issue(DC_RD, s_pick[2], w_pick[2], '0, 2'b00, '0, 0, 1, txid, 1'b0);
        txid++;
      end
      take_scrub(line_of(s_pick[2], w_pick[2]), ref_data[s_pick[2]][w_pick[2]], 2'b00, s_pick[2],
                 w_pick[2]);
      wait_idle();
      check(exp_errors.size() == 0, "line of the dropped scrub reads its error again");
    end

    // Corrected victim reads log without a scrub
    $display("data_ctl: corrected victim read");
    begin
      error_t e;
      write_line(9 % P_SETS, 1, 2'b00);
      flip_bit(9 % P_SETS, 1, 7);
      e.kind = ERR_CORR;
      e.addr = line_of(9 % P_SETS, 1);
      exp_errors.push_back(e);
      expect_read(DC_RD_WB, 9 % P_SETS, 1, 3, 0, 0, 1'b0, 2'b00);
      issue(DC_RD_WB, 9 % P_SETS, 1, '0, 2'b00, '0, 3, 0, 0, 1'b0);
      wait_idle();
      check(!dc_sc_valid, "no scrub after a victim read");
      write_line(9 % P_SETS, 1, 2'b00);
    end

    // Dataless response and hit data in the same cycle, then random traffic with backpressure
    $display("data_ctl: response ordering and backpressure");
    begin
      beat_t b;
      b.core = 1;
      b.op = RSP_WRITE_GO;
      b.txid = 4'd9;
      b.grant = 2'd0;
      b.home = 8'h82;
      b.beat = 1'b0;
      b.last = 1'b1;
      b.poison = 1'b0;
      b.check_data = 1'b0;
      b.data = '0;
      exp_beats.push_back(b);
      expect_read(DC_RD, 2, 3 % P_WAYS, 0, 3, txid, 1'b1, 2'b00);
      resv_cycle <= cycle + 1;
      @(posedge clk);
      while (busy_left[2] != 0) @(posedge clk);
      tp_rs_valid <= 1'b1;
      tp_rs_unresv <= 2'd1;
      tp_rs_core <= 2'd1;
      tp_rs_op <= RSP_WRITE_GO;
      tp_rs_txid <= 4'd9;
      tp_rs_grant <= 2'd0;
      tp_rs_home <= 8'h82;
      issue(DC_RD, 2, 3 % P_WAYS, '0, 2'b00, '0, 0, 3, txid, 1'b1);
      tp_rs_valid  <= 1'b0;
      tp_rs_unresv <= 2'd0;
      txid++;
      wait_idle();
    end
    accept_random = 1'b1;
    for (int k = 0; k < 300; k++) begin
      automatic int s = $urandom % P_SETS;
      automatic int w = $urandom % P_WAYS;
      automatic int pick = $urandom % 4;
      while (rs_room < 6'd4) @(posedge clk);
      if (pick == 0) begin
        write_line(s, w, 2'($urandom));
      end else if (pick == 1) begin
        expect_read(DC_RD_WB, s, w, k % P_WBS, 0, 0, 1'b0, 2'b00);
        issue(DC_RD_WB, s, w, '0, 2'b00, '0, k % P_WBS, 0, 0, 1'b0);
      end else begin
        automatic logic b = $urandom;
        automatic int   core = $urandom % P_CORES;
        expect_read(DC_RD, s, w, 0, core, txid, b, 2'b00);
        issue(DC_RD, s, w, '0, 2'b00, '0, 0, core, txid, b);
        txid++;
      end
    end
    wait_idle();
    check(exp_victims.size() == 0, "random victims all returned");
    check(rs_room == ROOM_FULL, $sformatf("room returns after random traffic (%0d)", rs_room));

    // Reset in the middle of reads, then write in the first cycle after it
    $display("data_ctl: reset in the middle of traffic");
    for (int k = 0; k < 6; k++) begin
      expect_read(DC_RD, k, 0, 0, 1, txid, 1'b0, 2'b00);
      issue(DC_RD, k, 0, '0, 2'b00, '0, 0, 1, txid, 1'b0);
      txid++;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    exp_beats.delete();
    exp_victims.delete();
    exp_errors.delete();
    repeat (3) @(posedge clk);
    check(rs_room == ROOM_FULL, "room full in reset");
    check((rs_ro_tgt == '0) && (rs_alt_tgt == '0) && !dc_sc_valid && !dc_err_valid,
          "no output in reset");
    rst_n <= 1'b1;
    for (int k = 0; k < 4; k++) busy_left[k] = 0;
    for (int s = 0; s < P_SETS; s++) for (int w = 0; w < P_WAYS; w++) write_line(s, w, 2'b00);
    for (int s = 0; s < P_SETS; s++) begin
      expect_read(DC_RD, s, 1, 0, 2, txid, 1'b1, 2'b00);
      issue(DC_RD, s, 1, '0, 2'b00, '0, 0, 2, txid, 1'b1);
      txid++;
    end
    wait_idle();
    check(rs_room == ROOM_FULL, "room returns after reset");

    $display("data_ctl: %0d response beats checked", beats_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL");
    $finish;
  end

  // Stop a hung run
  initial begin
    #200000;
    $fatal(1, "FAIL: timeout");
  end

endmodule
