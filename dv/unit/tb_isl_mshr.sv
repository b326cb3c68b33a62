// MSHR unit test

module tb_isl_mshr;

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
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam FILLS = 3000;
  localparam RESET_AT = 1200;
  localparam MAX_CYCLES = 200000;

  // Design ports
  logic clk;
  logic rst_n;
  wire [P_MSHRS-1:0] ms_free;
  logic tp_ms_alloc_valid;
  logic [MSHR_W-1:0] tp_ms_alloc_idx;
  logic [LINE_W-1:0] tp_ms_alloc_addr;
  logic [WAY_W-1:0] tp_ms_alloc_way;
  logic [MSK_W-1:0] tp_ms_alloc_kind;
  logic [CORE_W-1:0] tp_ms_alloc_core;
  logic [TXID_W-1:0] tp_ms_alloc_txid;
  logic tp_ms_alloc_beat;
  logic [GNT_W-1:0] tp_ms_alloc_grant;
  logic [GRANT_W-1:0] tp_ms_alloc_gidx;
  logic [PART_W-1:0] tp_ms_alloc_part;
  logic tp_ms_alloc_none;
  logic tp_ms_alloc_debit;
  logic [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  logic [LINE_BITS-1:0] tp_ms_alloc_data;
  logic [LINE_BYTES-1:0] tp_ms_alloc_mask;
  logic tp_ms_merge_valid;
  logic [MSHR_W-1:0] tp_ms_merge_idx;
  logic [CORE_W-1:0] tp_ms_merge_core;
  logic [TXID_W-1:0] tp_ms_merge_txid;
  logic [GRANT_W-1:0] tp_ms_merge_gidx;
  wire [P_MSHRS-1:0] ms_mergeable;
  wire [P_MSHRS*GNT_W-1:0] ms_class;
  wire [P_MSHRS-1:0] ms_pf;
  wire [P_MSHRS-1:0] ms_pf_tgt;
  wire [P_MSHRS-1:0] ms_arrived;
  wire [P_MSHRS-1:0] ms_cancel;
  wire [MSHR_W:0] ms_pf_open;
  logic tp_ms_cancel_valid;
  logic [MSHR_W-1:0] tp_ms_cancel_idx;
  logic [LINE_W-1:0] tp_ms_cancel_addr;
  wire ms_lk_ib_pf_p2;
  wire ms_ar_pf;
  logic [LINE_W-1:0] tp_lk_addr_p1;
  wire ms_lk_hit_p2;
  wire [MSHR_W-1:0] ms_lk_idx_p2;
  wire ms_lk_ib_hit_p2;
  wire [P_WAYS-1:0] ms_lk_wmask_p2;
  wire ms_ar_valid;
  logic wb_ar_ready;
  wire [MSHR_W-1:0] ms_ar_idx;
  wire [LINE_W-1:0] ms_ar_addr;
  wire ms_ar_beat;
  wire [PART_W-1:0] ms_ar_part;
  wire ms_ar_none;
  wire ms_ar_debit;
  logic wb_rin_valid;
  logic [MSHR_W-1:0] wb_rin_id;
  logic wb_fb_valid;
  wire ms_fb_ready;
  logic [MSHR_W-1:0] wb_fb_id;
  logic [BEAT_BITS-1:0] wb_fb_data;
  logic [1:0] wb_fb_resp;
  logic wb_fb_last;
  logic wb_fb_poison;
  wire [P_CORES-1:0] ms_rc_tgt;
  logic [P_CORES-1:0] xb_rc_acc;
  wire [RSP_OP_W-1:0] ms_rc_op;
  wire [P_CORES*TXID_W-1:0] ms_rc_txid;
  wire [GNT_W-1:0] ms_rc_grant;
  wire ms_rc_beat;
  wire ms_rc_last;
  wire ms_rc_poison;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  wire [BEAT_BITS-1:0] ms_rc_data;
  wire [P_CORES-1:0] ms_rf_tgt;
  logic [P_CORES-1:0] xb_rf_acc;
  wire [RSP_OP_W-1:0] ms_rf_op;
  wire [P_CORES*TXID_W-1:0] ms_rf_txid;
  wire [GNT_W-1:0] ms_rf_grant;
  wire ms_rf_beat;
  wire ms_rf_last;
  wire ms_rf_poison;
  wire [P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  wire [BEAT_BITS-1:0] ms_rf_data;
  wire ms_in_valid;
  logic fe_in_ready;
  wire [LINE_W-1:0] ms_in_addr;
  wire [LINE_BITS-1:0] ms_in_data;
  wire [1:0] ms_in_poison;
  wire [P_CORES-1:0] ms_in_tgt;
  wire [GNT_W-1:0] ms_in_grant;
  wire ms_in_dirty;
  wire ms_in_err;
  wire ms_in_sack;
  wire [STASH_TAG_W-1:0] ms_in_stag;
  wire [PART_W-1:0] ms_in_part;
  wire [P_GRANTS-1:0] ms_in_gdrop;
  wire ms_rel_valid;
  wire [LINE_W-1:0] ms_rel_addr;
  wire ms_err_valid;
  wire [2:0] ms_err_kind;
  wire [LINE_W-1:0] ms_err_addr;
  wire [15:0] ms_err_info;

  isl_mshr #(
      .P_CORES   (P_CORES),
      .P_SLICES  (P_SLICES),
      .P_SETS    (P_SETS),
      .P_WAYS    (P_WAYS),
      .P_MSHRS   (P_MSHRS),
      .P_WBS     (P_WBS),
      .P_WATS    (P_WATS),
      .P_SNPS    (P_SNPS),
      .P_WAITS   (P_WAITS),
      .P_GRANTS  (P_GRANTS),
      .P_PA      (P_PA),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ms_free           (ms_free),
      .tp_ms_alloc_valid (tp_ms_alloc_valid),
      .tp_ms_alloc_idx   (tp_ms_alloc_idx),
      .tp_ms_alloc_addr  (tp_ms_alloc_addr),
      .tp_ms_alloc_way   (tp_ms_alloc_way),
      .tp_ms_alloc_kind  (tp_ms_alloc_kind),
      .tp_ms_alloc_core  (tp_ms_alloc_core),
      .tp_ms_alloc_txid  (tp_ms_alloc_txid),
      .tp_ms_alloc_beat  (tp_ms_alloc_beat),
      .tp_ms_alloc_grant (tp_ms_alloc_grant),
      .tp_ms_alloc_gidx  (tp_ms_alloc_gidx),
      .tp_ms_alloc_part  (tp_ms_alloc_part),
      .tp_ms_alloc_none  (tp_ms_alloc_none),
      .tp_ms_alloc_debit (tp_ms_alloc_debit),
      .tp_ms_alloc_stag  (tp_ms_alloc_stag),
      .tp_ms_alloc_data  (tp_ms_alloc_data),
      .tp_ms_alloc_mask  (tp_ms_alloc_mask),
      .tp_ms_merge_valid (tp_ms_merge_valid),
      .tp_ms_merge_idx   (tp_ms_merge_idx),
      .tp_ms_merge_core  (tp_ms_merge_core),
      .tp_ms_merge_txid  (tp_ms_merge_txid),
      .tp_ms_merge_gidx  (tp_ms_merge_gidx),
      .ms_mergeable      (ms_mergeable),
      .ms_class          (ms_class),
      .ms_pf             (ms_pf),
      .ms_pf_tgt         (ms_pf_tgt),
      .ms_arrived        (ms_arrived),
      .ms_cancel         (ms_cancel),
      .ms_pf_open        (ms_pf_open),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .tp_ms_cancel_idx  (tp_ms_cancel_idx),
      .tp_ms_cancel_addr (tp_ms_cancel_addr),
      .tp_lk_addr_p1     (tp_lk_addr_p1),
      .ms_lk_hit_p2      (ms_lk_hit_p2),
      .ms_lk_idx_p2      (ms_lk_idx_p2),
      .ms_lk_ib_hit_p2   (ms_lk_ib_hit_p2),
      .ms_lk_wmask_p2    (ms_lk_wmask_p2),
      .ms_lk_ib_pf_p2    (ms_lk_ib_pf_p2),
      .ms_ar_valid       (ms_ar_valid),
      .wb_ar_ready       (wb_ar_ready),
      .ms_ar_idx         (ms_ar_idx),
      .ms_ar_addr        (ms_ar_addr),
      .ms_ar_beat        (ms_ar_beat),
      .ms_ar_part        (ms_ar_part),
      .ms_ar_none        (ms_ar_none),
      .ms_ar_debit       (ms_ar_debit),
      .ms_ar_pf          (ms_ar_pf),
      .wb_rin_valid      (wb_rin_valid),
      .wb_rin_id         (wb_rin_id),
      .wb_fb_valid       (wb_fb_valid),
      .ms_fb_ready       (ms_fb_ready),
      .wb_fb_id          (wb_fb_id),
      .wb_fb_data        (wb_fb_data),
      .wb_fb_resp        (wb_fb_resp),
      .wb_fb_last        (wb_fb_last),
      .wb_fb_poison      (wb_fb_poison),
      .ms_rc_tgt         (ms_rc_tgt),
      .xb_rc_acc         (xb_rc_acc),
      .ms_rc_op          (ms_rc_op),
      .ms_rc_txid        (ms_rc_txid),
      .ms_rc_grant       (ms_rc_grant),
      .ms_rc_beat        (ms_rc_beat),
      .ms_rc_last        (ms_rc_last),
      .ms_rc_poison      (ms_rc_poison),
      .ms_rc_home        (ms_rc_home),
      .ms_rc_data        (ms_rc_data),
      .ms_rf_tgt         (ms_rf_tgt),
      .xb_rf_acc         (xb_rf_acc),
      .ms_rf_op          (ms_rf_op),
      .ms_rf_txid        (ms_rf_txid),
      .ms_rf_grant       (ms_rf_grant),
      .ms_rf_beat        (ms_rf_beat),
      .ms_rf_last        (ms_rf_last),
      .ms_rf_poison      (ms_rf_poison),
      .ms_rf_home        (ms_rf_home),
      .ms_rf_data        (ms_rf_data),
      .ms_in_valid       (ms_in_valid),
      .fe_in_ready       (fe_in_ready),
      .ms_in_addr        (ms_in_addr),
      .ms_in_data        (ms_in_data),
      .ms_in_poison      (ms_in_poison),
      .ms_in_tgt         (ms_in_tgt),
      .ms_in_grant       (ms_in_grant),
      .ms_in_dirty       (ms_in_dirty),
      .ms_in_err         (ms_in_err),
      .ms_in_sack        (ms_in_sack),
      .ms_in_stag        (ms_in_stag),
      .ms_in_part        (ms_in_part),
      .ms_in_gdrop       (ms_in_gdrop),
      .ms_rel_valid      (ms_rel_valid),
      .ms_rel_addr       (ms_rel_addr),
      .ms_err_valid      (ms_err_valid),
      .ms_err_kind       (ms_err_kind),
      .ms_err_addr       (ms_err_addr),
      .ms_err_info       (ms_err_info)
  );

  // One fill as the reference model sees it
  typedef struct {
    logic [LINE_W-1:0] line;
    logic [WAY_W-1:0] way;
    logic [MSK_W-1:0] kind;
    logic crit;
    logic [GNT_W-1:0] grant;
    logic merged;
    logic [P_CORES-1:0] tgt;
    logic [TXID_W-1:0] txid[P_CORES];
    logic [GRANT_W-1:0] gidx[P_CORES];
    logic [LINE_BITS-1:0] sdata;
    logic [LINE_BYTES-1:0] smask;
    logic [PART_W-1:0] part;
    logic none;
    logic debit;
    logic [STASH_TAG_W-1:0] stag;
    logic [1:0] resp[2];
    logic ruser[2];
    int state;
    int idx;
    logic rin_seen;
    logic cancelled;
    int cancel_cycle;
    int ib_cycle;
  } fill_t;

  localparam ST_MSHR = 0;
  localparam ST_IB = 1;
  localparam ST_DONE = 2;
  localparam ST_NEW = 3;
  localparam ST_TAIL = 4;

  fill_t fills[int];
  int mshr_fill[P_MSHRS];
  int line_fill[logic [LINE_W-1:0]];
  int next_fill;
  int core_fill[P_CORES][1<<TXID_W];
  int core_beats[P_CORES][1<<TXID_W];
  logic txid_busy[P_CORES][1<<TXID_W];
  logic gidx_busy[P_GRANTS];
  int ib_order[$];

  // Memory and R register model
  typedef struct {
    int fill;
    int idx;
    int ready_at;
    int sent;
  } burst_t;
  burst_t bursts[$];
  logic r_valid;
  logic r_new;
  int r_fill;
  int r_beat;
  int merge_pick;
  int merge_core;
  logic [P_MSHRS-1:0] mergeable_seen;

  // Lookup expectation from the previous cycle
  logic lk_check;
  logic lk_hit_exp;
  logic [MSHR_W-1:0] lk_idx_exp;
  logic lk_ib_exp;
  logic lk_ib_pf_exp;
  logic [P_WAYS-1:0] lk_wmask_exp;

  int cycle;
  int errors;
  int checks;
  int fills_done;
  int fills_made;
  int merges_made;
  int merge_same_cycle;
  int decerr_first;
  int stalls;
  logic in_reset;
  logic rel_exp;
  logic [LINE_W-1:0] rel_addr_exp;
  logic err_exp;
  logic [LINE_W-1:0] err_addr_exp;
  logic [15:0] err_info_exp;
  int err_events;
  int full_accept;
  int direct_beats;
  int early_frees;
  int tail_reuse;
  int stash_reuse;
  int poison_next;
  int first_taken;
  int charge_checks;
  int pf_made;
  int pf_merges;
  int pf_merge_on_beat;
  int cancel_mshr;
  int cancel_mshr_arrived;
  int cancel_tail;
  int cancel_ib;
  int cancel_drops;
  int pf_decerr_alone;
  int pf_decerr_merged;
  int pf_reads;
  int pf_installs_merged;
  int pf_installs_alone;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Memory contents as a function of line and beat
  function automatic logic [BEAT_BITS-1:0] mem_beat(input logic [LINE_W-1:0] line,
                                                    input logic beat);
    logic [BEAT_BITS-1:0] value;
    logic [63:0] mix;
    for (int word = 0; word < 8; word++) begin
      mix = {30'd0, line} * 64'h9E37_79B9_7F4A_7C15 + {beat, word[2:0]} * 64'h0100_0000_01B3;
      value[word*32+:32] = mix[63:32] ^ mix[31:0];
    end
    return value;
  endfunction

  function automatic logic [GNT_W-1:0] eff_grant(input fill_t fill);
    if (fill.grant == GNT_RO) return GNT_RO;
    return fill.merged ? GNT_S : fill.grant;
  endfunction

  function automatic logic beat_poison(input fill_t fill, input int n);
    if (n == 0) return (fill.resp[0] == AXI_RESP_SLVERR) || fill.ruser[0];
    return (fill.resp[1] != AXI_RESP_OKAY) || fill.ruser[1];
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Check one message delivered to one core
  task automatic check_delivery(input int core, input logic crit_lane,
                                input logic [RSP_OP_W-1:0] op, input logic [TXID_W-1:0] txid,
                                input logic [GNT_W-1:0] grant, input logic beat, input logic last,
                                input logic poison, input logic [HOME_LOCAL_W-1:0] home,
                                input logic [BEAT_BITS-1:0] data);
    int fid;
    int n;
    fill_t fill;
    logic [HOME_LOCAL_W-1:0] home_exp;
    checks++;
    if (!txid_busy[core][txid]) begin
      fail($sformatf("core %0d got txid %0d with nothing outstanding", core, txid));
      return;
    end
    fid  = core_fill[core][txid];
    fill = fills[fid];
    n    = core_beats[core][txid];
    if (fill.resp[0] == AXI_RESP_DECERR) begin
      if (crit_lane || op != RSP_ERROR || grant != GNT_NONE || !last || home != '0)
        fail($sformatf(
             "core %0d txid %0d: bad error response op %0d grant %0d last %b lane %b",
             core,
             txid,
             op,
             grant,
             last,
             crit_lane
             ));
      txid_busy[core][txid] = 1'b0;
      return;
    end
    home_exp = (eff_grant(fill) == GNT_RO) ?
        '0 : {HOME_GRANT, {(HOME_IDX_W - GRANT_W) {1'b0}}, fill.gidx[core]};
    if (op != RSP_DATA) fail($sformatf("core %0d txid %0d: op %0d", core, txid, op));
    if (crit_lane != (n == 0))
      fail($sformatf("core %0d txid %0d beat %0d on lane crit=%b", core, txid, n, crit_lane));
    if (beat != (n == 0 ? fill.crit : !fill.crit))
      fail($sformatf("core %0d txid %0d: beat index %0d", core, txid, beat));
    if (last != (n == 1))
      fail($sformatf("core %0d txid %0d: last %b on beat %0d", core, txid, last, n));
    if (grant != eff_grant(fill))
      fail($sformatf(
           "core %0d txid %0d: grant %0d, expected %0d", core, txid, grant, eff_grant(fill)));
    if (poison != beat_poison(fill, n))
      fail($sformatf("core %0d txid %0d: poison %b on beat %0d", core, txid, poison, n));
    if (home != home_exp)
      fail($sformatf("core %0d txid %0d: home %h, expected %h", core, txid, home, home_exp));
    if (data != mem_beat(fill.line, beat))
      fail($sformatf("core %0d txid %0d: data mismatch", core, txid));
    core_beats[core][txid] = n + 1;
    if (n == 1) txid_busy[core][txid] = 1'b0;
  endtask

  // Check the install op against the model
  task automatic check_install();
    int fid;
    fill_t fill;
    logic [LINE_BITS-1:0] line_exp;
    logic [1:0] poison_exp;
    logic [P_GRANTS-1:0] gdrop_exp;
    checks++;
    if (ib_order.size() == 0) begin
      fail("install op with no fill expected");
      return;
    end
    fid  = ib_order.pop_front();
    fill = fills[fid];
    if (fill.cancelled) fail($sformatf("install op for the cancelled fill of line %h", fill.line));
    if (fill.kind == MSK_PF && fill.tgt != '0) pf_installs_merged++;
    if (fill.kind == MSK_PF && fill.tgt == '0) pf_installs_alone++;
    line_exp = {mem_beat(fill.line, 1'b1), mem_beat(fill.line, 1'b0)};
    poison_exp[fill.crit] = beat_poison(fill, 0);
    poison_exp[!fill.crit] = beat_poison(fill, 1);
    if (fill.kind == MSK_STASH) begin
      for (int b = 0; b < LINE_BYTES; b++) if (fill.smask[b]) line_exp[b*8+:8] = fill.sdata[b*8+:8];
      if (&fill.smask[31:0]) poison_exp[0] = 1'b0;
      if (&fill.smask[63:32]) poison_exp[1] = 1'b0;
    end
    gdrop_exp = '0;
    if (fill.resp[0] == AXI_RESP_DECERR && eff_grant(fill) != GNT_RO)
      for (int c = 0; c < P_CORES; c++) if (fill.tgt[c]) gdrop_exp[fill.gidx[c]] = 1'b1;
    if (ms_in_addr != fill.line)
      fail($sformatf("install addr %h, expected %h", ms_in_addr, fill.line));
    if (ms_in_err != (fill.resp[0] == AXI_RESP_DECERR))
      fail($sformatf("install err %b", ms_in_err));
    if (!ms_in_err && ms_in_data != line_exp)
      fail($sformatf("install data mismatch for line %h", fill.line));
    if (!ms_in_err && ms_in_poison != poison_exp)
      fail($sformatf("install poison %b, expected %b", ms_in_poison, poison_exp));
    if (ms_in_tgt != fill.tgt)
      fail($sformatf("install targets %b, expected %b", ms_in_tgt, fill.tgt));
    if (ms_in_grant != eff_grant(fill)) fail($sformatf("install grant %0d", ms_in_grant));
    if (ms_in_dirty != (fill.kind == MSK_STASH) || ms_in_sack != (fill.kind == MSK_STASH))
      fail("install dirty or stash acknowledgment wrong");
    if (ms_in_sack && ms_in_stag != fill.stag) fail("install stash tag wrong");
    if (ms_in_part != fill.part) fail("install partition wrong");
    if (ms_in_gdrop != gdrop_exp)
      fail($sformatf("install gdrop %h, expected %h", ms_in_gdrop, gdrop_exp));
    for (int c = 0; c < P_CORES; c++) if (fill.tgt[c]) gidx_busy[fill.gidx[c]] = 1'b0;
    fills[fid].state = ST_DONE;
    line_fill.delete(fill.line);
    fills_done++;
  endtask

  // Lines from a few sets so that set matches are common
  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    line = '0;
    line[SET_W+:6] = $urandom;
    line[2:0] = $urandom;
    return line;
  endfunction

  function automatic int pick_txid(input int core);
    for (int t = 0; t < (1 << TXID_W); t++) if (!txid_busy[core][t]) return t;
    return -1;
  endfunction

  function automatic int pick_gidx();
    int start = $urandom % P_GRANTS;
    for (int g = 0; g < P_GRANTS; g++)
    if (!gidx_busy[(start+g)%P_GRANTS]) return (start + g) % P_GRANTS;
    return -1;
  endfunction

  // Clear the model after a reset
  task automatic clear_model();
    fills.delete();
    line_fill.delete();
    ib_order.delete();
    bursts.delete();
    for (int c = 0; c < P_CORES; c++)
      for (int t = 0; t < (1 << TXID_W); t++) begin
        txid_busy[c][t]  = 1'b0;
        core_beats[c][t] = 0;
      end
    for (int g = 0; g < P_GRANTS; g++) gidx_busy[g] = 1'b0;
    for (int i = 0; i < P_MSHRS; i++) mshr_fill[i] = -1;
    r_valid = 1'b0;
    r_new = 1'b0;
    merge_pick = -1;
    lk_check = 1'b0;
    rel_exp = 1'b0;
    err_exp = 1'b0;
  endtask

  // Drive idle inputs
  task automatic idle_inputs();
    tp_ms_alloc_valid = 1'b0;
    tp_ms_merge_valid = 1'b0;
    tp_ms_cancel_valid = 1'b0;
    wb_rin_valid = 1'b0;
    wb_fb_valid = 1'b0;
    xb_rc_acc = '0;
    xb_rf_acc = '0;
    fe_in_ready = 1'b0;
    wb_ar_ready = 1'b0;
  endtask

  // Allocate one MSHR with a random request
  task automatic try_alloc();
    int idx;
    int fid;
    int core;
    int txid;
    int gidx;
    fill_t fill;
    logic alloc_beat;
    logic [P_MSHRS-1:0] candidates;
    candidates = ms_free;
    if (merge_pick >= 0) candidates[merge_pick] = 1'b0;
    if (candidates == '0 || fills_made >= FILLS) return;
    do idx = $urandom % P_MSHRS; while (!candidates[idx]);
    fill.kind = ($urandom % 10 < 6) ? MSK_CORE_RS : (($urandom % 10 < 7) ? MSK_CORE_RU : MSK_STASH);
    if ($urandom % 4 == 0 && pf_open_model() < P_PF_MSHRS) fill.kind = MSK_PF;
    if (fill.kind == MSK_STASH) begin
      idx = -1;
      for (int i = 0; i < MSHR_MERGE; i++) if (candidates[i] && idx < 0) idx = i;
      if (idx < 0) return;
    end
    do fill.line = random_line(); while (line_fill.exists(fill.line));
    core = $urandom % P_CORES;
    txid = pick_txid(core);
    gidx = pick_gidx();
    if (txid < 0 || gidx < 0) return;
    fill.way = $urandom;
    // A prefetch reads from beat 0 whatever beat the pipeline offers
    alloc_beat = $urandom;
    fill.crit = (fill.kind == MSK_PF) ? 1'b0 : alloc_beat;
    fill.grant = (fill.kind == MSK_STASH) ? GNT_NONE : (fill.kind == MSK_PF) ? GNT_S :
        ((fill.kind == MSK_CORE_RU) ? GNT_E : (($urandom % 8 == 0) ? GNT_RO : (($urandom % 2) ? GNT_E : GNT_S)));
    fill.merged = 1'b0;
    fill.tgt = '0;
    for (int c = 0; c < P_CORES; c++) begin
      fill.txid[c] = '0;
      fill.gidx[c] = '0;
    end
    if (fill.kind != MSK_STASH && fill.kind != MSK_PF) begin
      fill.tgt[core] = 1'b1;
      fill.txid[core] = txid;
      fill.gidx[core] = gidx;
      txid_busy[core][txid] = 1'b1;
      core_beats[core][txid] = 0;
      gidx_busy[gidx] = 1'b1;
    end
    for (int w = 0; w < LINE_BITS / 32; w++) fill.sdata[w*32+:32] = $urandom;
    fill.smask = {$urandom, $urandom};
    if ($urandom % 4 == 0) fill.smask[31:0] = '1;
    if ($urandom % 4 == 0) fill.smask[63:32] = '1;
    fill.part = $urandom;

    // Only a core read debits, and a fill without a partition stands in for any other opener
    fill.none = (fill.kind != MSK_STASH) && (fill.kind != MSK_PF) && ($urandom % 16 == 0);
    fill.debit = (fill.kind == MSK_PF) ||
        ((fill.kind != MSK_STASH) && !fill.none && ($urandom % 4 != 0));
    fill.stag = $urandom;
    for (int b = 0; b < 2; b++) begin
      int roll = $urandom % 100;
      fill.resp[b]  = (roll < 4) ? AXI_RESP_DECERR : ((roll < 8) ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
      fill.ruser[b] = ($urandom % 100) < 4;
    end
    fill.state = ST_NEW;
    fill.rin_seen = 1'b0;
    fill.cancelled = 1'b0;
    fill.cancel_cycle = 0;
    fill.ib_cycle = 0;
    fill.idx = idx;
    fid = next_fill++;
    fills[fid] = fill;
    mshr_fill[idx] = fid;
    line_fill[fill.line] = fid;
    if (fill.kind != MSK_STASH && fill.kind != MSK_PF) core_fill[core][txid] = fid;
    fills_made++;
    if (fill.kind == MSK_PF) pf_made++;

    tp_ms_alloc_valid = 1'b1;
    tp_ms_alloc_idx   = idx;
    tp_ms_alloc_addr  = fill.line;
    tp_ms_alloc_way   = fill.way;
    tp_ms_alloc_kind  = fill.kind;
    tp_ms_alloc_core  = core;
    tp_ms_alloc_txid  = txid;
    tp_ms_alloc_beat  = alloc_beat;
    tp_ms_alloc_grant = fill.grant;
    tp_ms_alloc_gidx  = gidx;
    tp_ms_alloc_part  = fill.part;
    tp_ms_alloc_none  = fill.none;
    tp_ms_alloc_debit = fill.debit;
    tp_ms_alloc_stag  = fill.stag;
    tp_ms_alloc_data  = fill.sdata;
    tp_ms_alloc_mask  = fill.smask;
  endtask

  // Merge a ReadShared that saw the MSHR mergeable one cycle earlier
  task automatic try_merge();
    int fid;
    int txid;
    int gidx;
    if (merge_pick < 0) return;
    fid = mshr_fill[merge_pick];
    if (fid < 0 || fills[fid].tgt[merge_core] || fills[fid].cancelled) return;
    txid = pick_txid(merge_core);
    gidx = pick_gidx();
    if (txid < 0 || gidx < 0) return;
    fills[fid].tgt[merge_core] = 1'b1;
    fills[fid].merged = 1'b1;
    fills[fid].txid[merge_core] = txid;
    fills[fid].gidx[merge_core] = gidx;
    txid_busy[merge_core][txid] = 1'b1;
    core_beats[merge_core][txid] = 0;
    gidx_busy[gidx] = 1'b1;
    core_fill[merge_core][txid] = fid;
    merges_made++;
    if (r_valid && r_fill == fid && r_beat == 0) merge_same_cycle++;
    if (fills[fid].kind == MSK_PF) begin
      pf_merges++;
      if (r_valid && r_fill == fid && r_beat == 0) pf_merge_on_beat++;
    end
    tp_ms_merge_valid = 1'b1;
    tp_ms_merge_idx   = merge_pick;
    tp_ms_merge_core  = merge_core;
    tp_ms_merge_txid  = txid;
    tp_ms_merge_gidx  = gidx;
  endtask

  // Compute the lookup answer expected next cycle
  task automatic set_lookup();
    logic [LINE_W-1:0] line;
    int keys[$];
    if (line_fill.num() > 0 && $urandom % 4 != 0) begin
      foreach (line_fill[l]) keys.push_back(line_fill[l]);
      line = fills[keys[$urandom%keys.size()]].line;
    end else begin
      line = random_line();
    end
    tp_lk_addr_p1 = line;
    lk_check = 1'b1;
    lk_hit_exp = 1'b0;
    lk_idx_exp = '0;
    lk_ib_exp = 1'b0;
    lk_ib_pf_exp = 1'b0;
    lk_wmask_exp = '0;
    // A last beat in the R register is seen as an install-buffer line, and its MSHR is
    // still seen in the first cycle of the beat, or until the take for a stash.
    foreach (line_fill[l]) begin
      fill_t fill = fills[line_fill[l]];
      logic  tail;
      if (fill.state != ST_MSHR && fill.state != ST_IB && fill.state != ST_TAIL) continue;
      tail = r_valid && (r_fill == line_fill[l]) && (r_beat == 1);
      if (fill.line[SET_W-1:0] == line[SET_W-1:0]) lk_wmask_exp[fill.way] = 1'b1;
      if (fill.line == line && !fill.cancelled) begin
        if (fill.state == ST_MSHR || (fill.state == ST_TAIL && r_new)) begin
          lk_hit_exp = 1'b1;
          lk_idx_exp = fill.idx;
        end
        if (fill.state == ST_IB || tail) begin
          lk_ib_exp = 1'b1;
          lk_ib_pf_exp = (fill.kind == MSK_PF) && (fill.tgt == '0);
        end
      end
    end
  endtask

  // Present the R register
  task automatic drive_r();
    wb_fb_valid = r_valid;
    if (!r_valid) return;
    wb_fb_id = fills[r_fill].idx;
    wb_fb_last = (r_beat == 1);
    wb_fb_resp = fills[r_fill].resp[r_beat];
    wb_fb_poison = fills[r_fill].ruser[r_beat];
    wb_fb_data =
        mem_beat(fills[r_fill].line, r_beat == 0 ? fills[r_fill].crit : !fills[r_fill].crit);
  endtask

  // Account for everything that happens at the coming edge
  task automatic observe_edge();
    int ready_list[$];
    int pick;
    // Lane deliveries
    for (int c = 0; c < P_CORES; c++) begin
      if (xb_rc_acc[c]) begin
        check_delivery(c, 1'b1, ms_rc_op, ms_rc_txid[c*TXID_W+:TXID_W], ms_rc_grant, ms_rc_beat,
                       ms_rc_last, ms_rc_poison, ms_rc_home[c*HOME_LOCAL_W+:HOME_LOCAL_W],
                       ms_rc_data);
      end
      if (xb_rf_acc[c]) begin
        check_delivery(c, 1'b0, ms_rf_op, ms_rf_txid[c*TXID_W+:TXID_W], ms_rf_grant, ms_rf_beat,
                       ms_rf_last, ms_rf_poison, ms_rf_home[c*HOME_LOCAL_W+:HOME_LOCAL_W],
                       ms_rf_data);
      end
    end

    // Read requests
    if (ms_ar_valid && wb_ar_ready) begin
      int fid = mshr_fill[ms_ar_idx];
      checks++;
      if (fid < 0 || fills[fid].line != ms_ar_addr || fills[fid].crit != ms_ar_beat ||
          ms_ar_pf != (fills[fid].kind == MSK_PF)) begin
        fail($sformatf(
             "read request idx %0d addr %h beat %b unexpected", ms_ar_idx, ms_ar_addr, ms_ar_beat));
      end else begin
        burst_t burst;
        checks++;
        charge_checks++;
        if (ms_ar_part != fills[fid].part || ms_ar_none != fills[fid].none ||
            ms_ar_debit != fills[fid].debit) begin
          fail($sformatf(
               "read request idx %0d charges part %0d none %b debit %b, opened with %0d %b %b",
               ms_ar_idx,
               ms_ar_part,
               ms_ar_none,
               ms_ar_debit,
               fills[fid].part,
               fills[fid].none,
               fills[fid].debit
               ));
        end
        if (fills[fid].kind == MSK_PF) pf_reads++;
        burst.fill = fid;
        burst.idx = ms_ar_idx;
        burst.ready_at = cycle + 4 + $urandom % 40;
        burst.sent = 0;
        bursts.push_back(burst);
      end
    end

    // Fill beat taken from the R register
    if (r_valid && !ms_fb_ready) stalls++;
    err_exp = 1'b0;
    first_taken = -1;
    if (r_valid && ms_fb_ready) begin
      if (fills[r_fill].resp[r_beat] != AXI_RESP_OKAY) begin
        logic beat_index = (r_beat == 0) ? fills[r_fill].crit : !fills[r_fill].crit;
        err_exp = 1'b1;
        err_addr_exp = fills[r_fill].line;
        err_info_exp = {
          6'b0,
          fills[r_fill].resp[r_beat],
          beat_index,
          fills[r_fill].ruser[r_beat],
          6'(fills[r_fill].idx)
        };
      end
      if (r_beat == 0 && fills[r_fill].resp[0] == AXI_RESP_DECERR) begin
        decerr_first++;
        if (fills[r_fill].kind == MSK_PF && fills[r_fill].tgt == '0) pf_decerr_alone++;
        if (fills[r_fill].kind == MSK_PF && fills[r_fill].tgt != '0) pf_decerr_merged++;
      end
      if (r_beat == 0 && beat_poison(fills[r_fill], 0)) first_taken = r_fill;
      if (r_beat == 1) begin
        if (fills[r_fill].kind == MSK_STASH) mshr_fill[fills[r_fill].idx] = -1;
        fills[r_fill].state = ST_IB;
        fills[r_fill].ib_cycle = cycle;
        ib_order.push_back(r_fill);
      end
      r_valid = 1'b0;
    end

    // Load the next beat, interleaving bursts
    // A last beat frees its MSHR in its first R cycle, except for a stash fill.
    wb_rin_valid = 1'b0;
    r_new = 1'b0;
    if (!r_valid) begin
      for (int b = 0; b < bursts.size(); b++)
      if (bursts[b].ready_at <= cycle) ready_list.push_back(b);
      if (ready_list.size() > 0) begin
        pick = ready_list[$urandom%ready_list.size()];
        r_valid = 1'b1;
        r_fill = bursts[pick].fill;
        r_beat = bursts[pick].sent;
        wb_rin_valid = 1'b1;
        wb_rin_id = bursts[pick].idx;
        if (r_beat == 0) fills[r_fill].rin_seen = 1'b1;
        bursts[pick].sent++;
        bursts[pick].ready_at = cycle + 1 + (($urandom % 4 == 0) ? $urandom % 6 : 0);
        if (bursts[pick].sent == 2) bursts.delete(pick);
        r_new = 1'b1;
        if (r_beat == 1 && r_fill == first_taken) poison_next++;
        if (r_beat == 1 && fills[r_fill].kind != MSK_STASH) begin
          fills[r_fill].state = ST_TAIL;
          mshr_fill[fills[r_fill].idx] = -1;
          early_frees++;
        end
      end
    end

    // Install op
    rel_exp = 1'b0;
    if (ms_in_valid && fe_in_ready) begin
      rel_exp = 1'b1;
      rel_addr_exp = ms_in_addr;
      check_install();
    end else if (ib_order.size() > 0 && fills[ib_order[0]].cancelled &&
                 cycle >= fills[ib_order[0]].ib_cycle + 2 &&
                 cycle > fills[ib_order[0]].cancel_cycle) begin
      // A cancelled fill leaves the buffer head without an install op, once its data is in
      int fid = ib_order.pop_front();
      rel_exp = 1'b1;
      rel_addr_exp = fills[fid].line;
      fills[fid].state = ST_DONE;
      line_fill.delete(fills[fid].line);
      fills_done++;
      cancel_drops++;
    end
    if (tp_ms_alloc_valid) begin
      fills[mshr_fill[tp_ms_alloc_idx]].state = ST_MSHR;
      if (r_valid && r_beat == 1 && fills[r_fill].idx == tp_ms_alloc_idx) begin
        tail_reuse++;
        if (tp_ms_alloc_kind == MSK_STASH) stash_reuse++;
      end
    end

    // Pick a merge for the next cycle from the mergeable flags of this cycle
    merge_pick = -1;
    if ($urandom % 3 == 0) begin
      int opts[$];
      for (int i = 0; i < P_MSHRS; i++) if (ms_mergeable[i]) opts.push_back(i);
      if (opts.size() > 0) begin
        merge_pick = opts[$urandom%opts.size()];
        merge_core = $urandom % P_CORES;
      end
    end
  endtask

  // Check registered outputs at the start of a cycle
  task automatic check_registered();
    if (lk_check) begin
      checks++;
      if (ms_lk_hit_p2 != lk_hit_exp || (lk_hit_exp && ms_lk_idx_p2 != lk_idx_exp) ||
          ms_lk_ib_hit_p2 != lk_ib_exp || ms_lk_wmask_p2 != lk_wmask_exp ||
          ms_lk_ib_pf_p2 != lk_ib_pf_exp)
        fail($sformatf(
             "lookup hit %b idx %0d ib %b wmask %h, expected %b %0d %b %h",
             ms_lk_hit_p2,
             ms_lk_idx_p2,
             ms_lk_ib_hit_p2,
             ms_lk_wmask_p2,
             lk_hit_exp,
             lk_idx_exp,
             lk_ib_exp,
             lk_wmask_exp
             ));
    end
    checks++;
    if (ms_rel_valid != rel_exp || (rel_exp && ms_rel_addr != rel_addr_exp))
      fail($sformatf(
           "release %b %h, expected %b %h", ms_rel_valid, ms_rel_addr, rel_exp, rel_addr_exp));
  endtask

  // Check the free, mergeable and class vectors once the R register is driven
  task automatic check_vectors();
    checks++;
    for (int i = 0; i < P_MSHRS; i++) begin
      if (ms_free[i] != (mshr_fill[i] < 0)) fail($sformatf("ms_free[%0d] = %b", i, ms_free[i]));
      if (ms_mergeable[i] != (mshr_fill[i] >= 0 &&
          (fills[mshr_fill[i]].kind == MSK_CORE_RS || fills[mshr_fill[i]].kind == MSK_PF) &&
          fills[mshr_fill[i]].state == ST_MSHR && !fills[mshr_fill[i]].rin_seen &&
          !fills[mshr_fill[i]].cancelled))
        fail($sformatf("ms_mergeable[%0d] = %b", i, ms_mergeable[i]));
      if (ms_pf[i] != ((mshr_fill[i] >= 0 && fills[mshr_fill[i]].kind == MSK_PF) ||
                       (r_valid && r_new && r_beat == 1 && fills[r_fill].idx == i &&
                        fills[r_fill].kind == MSK_PF)))
        fail($sformatf("ms_pf[%0d] = %b", i, ms_pf[i]));
      if (mshr_fill[i] >= 0 && fills[mshr_fill[i]].state == ST_MSHR) begin
        fill_t fill = fills[mshr_fill[i]];
        if (ms_pf_tgt[i] != (fill.tgt != '0))
          fail($sformatf("ms_pf_tgt[%0d] = %b", i, ms_pf_tgt[i]));
        if (ms_arrived[i] != fill.rin_seen)
          fail($sformatf("ms_arrived[%0d] = %b", i, ms_arrived[i]));
        if (ms_cancel[i] != fill.cancelled) fail($sformatf("ms_cancel[%0d] = %b", i, ms_cancel[i]));
      end
      if (mshr_fill[i] >= 0 && fills[mshr_fill[i]].state != ST_NEW &&
          ms_class[i*GNT_W+:GNT_W] != fills[mshr_fill[i]].grant)
        fail($sformatf("ms_class[%0d] = %0d", i, ms_class[i*GNT_W+:GNT_W]));
    end
  endtask

  // Count the open prefetch MSHRs of the model
  function automatic int pf_open_model();
    int open = 0;
    for (int i = 0; i < P_MSHRS; i++)
    if (mshr_fill[i] >= 0 && fills[mshr_fill[i]].kind == MSK_PF) open++;
    return open;
  endfunction

  // Count the prefetch MSHRs open at the start of the cycle
  function automatic int pf_open_settled();
    int open = 0;
    for (int i = 0; i < P_MSHRS; i++)
    if (mshr_fill[i] >= 0 && fills[mshr_fill[i]].kind == MSK_PF && fills[mshr_fill[i]].state != ST_NEW)
      open++;
    if (r_valid && r_new && r_beat == 1 && fills[r_fill].kind == MSK_PF) open++;
    return open;
  endfunction

  // Cancel an untargeted prefetch fill wherever it is, as a full-line stash over it does
  task automatic try_cancel();
    int opts [$];
    int fid;
    int roll;
    // Cancel seldom in the MSHR, where a fill waits longest, so that some fills reach the
    // later places and some install with no target
    roll = $urandom % 64;
    if (roll >= 24) return;
    foreach (line_fill[l]) begin
      int f = line_fill[l];
      if (fills[f].kind != MSK_PF || fills[f].cancelled || fills[f].tgt != '0) continue;
      if (roll == 0 && fills[f].state == ST_MSHR) opts.push_back(f);
      if (roll != 0 && fills[f].state == ST_TAIL) opts.push_back(f);
      // An install op taken in this cycle is past the cancel
      if (roll != 0 && fills[f].state == ST_IB && !(ms_in_valid && fe_in_ready && ib_order[0] == f))
        opts.push_back(f);
    end
    if (opts.size() == 0) return;
    fid = opts[$urandom%opts.size()];
    fills[fid].cancelled = 1'b1;
    fills[fid].cancel_cycle = cycle;
    if (fills[fid].state == ST_MSHR) begin
      cancel_mshr++;
      if (fills[fid].rin_seen) cancel_mshr_arrived++;
    end
    if (fills[fid].state == ST_TAIL) cancel_tail++;
    if (fills[fid].state == ST_IB) cancel_ib++;
    tp_ms_cancel_valid = 1'b1;
    tp_ms_cancel_idx   = fills[fid].idx;
    tp_ms_cancel_addr  = fills[fid].line;
  endtask

  // Check the error event registered at the last edge
  task automatic check_error();
    checks++;
    if (ms_err_valid != err_exp || (err_exp && (ms_err_addr != err_addr_exp ||
        ms_err_info != err_info_exp || ms_err_kind != 3'd2)))
      fail($sformatf(
           "error event %b %h %h, expected %b %h %h",
           ms_err_valid,
           ms_err_addr,
           ms_err_info,
           err_exp,
           err_addr_exp,
           err_info_exp
           ));
    if (err_exp) err_events++;
  endtask

  // Run one cycle of traffic
  task automatic run_cycle(input int accept_pct);
    @(posedge clk);
    #1;
    cycle_body(accept_pct);
  endtask

  task automatic cycle_body(input int accept_pct);
    cycle++;
    check_registered();
    check_error();
    checks++;
    if (ms_pf_open != pf_open_settled())
      fail($sformatf("%0d prefetch MSHRs counted open, model has %0d", ms_pf_open, pf_open_settled()
           ));
    idle_inputs();
    drive_r();
    #1;
    check_vectors();
    try_merge();
    if ($urandom % 100 < 70) try_alloc();
    wb_ar_ready = ($urandom % 100) < 70;
    fe_in_ready = ($urandom % 100) < 50;
    if (!tp_ms_merge_valid) try_cancel();
    set_lookup();
    #2;
    // Give the critical lane priority per core, one message per core, as the crossbar does
    for (int c = 0; c < P_CORES; c++) begin
      xb_rc_acc[c] = ms_rc_tgt[c] && (($urandom % 100) < accept_pct);
      xb_rf_acc[c] = !ms_rc_tgt[c] && ms_rf_tgt[c] && (($urandom % 100) < accept_pct);
    end
    #2;
    check_direct(accept_pct);
    observe_edge();
  endtask

  // With every core taking every beat, a critical beat leaves in its R cycle
  task automatic check_direct(input int accept_pct);
    full_accept = (accept_pct == 100) ? full_accept + 1 : 0;
    if (full_accept < 8 || !r_valid || r_beat != 0 || !ms_fb_ready) return;
    if (fills[r_fill].resp[0] == AXI_RESP_DECERR || fills[r_fill].tgt == '0) return;
    checks++;
    direct_beats++;
    if (ms_rc_tgt != fills[r_fill].tgt || xb_rc_acc != fills[r_fill].tgt)
      fail($sformatf(
           "critical beat of line %h not offered in its R cycle: %b of %b",
           fills[r_fill].line,
           ms_rc_tgt,
           fills[r_fill].tgt
           ));
  endtask

  // Find a request still waiting for its answer
  function automatic bit answers_owed();
    for (int c = 0; c < P_CORES; c++)
    for (int t = 0; t < (1 << TXID_W); t++) if (txid_busy[c][t]) return 1'b1;
    return 1'b0;
  endfunction

  // Check that reset left every output idle
  task automatic check_reset_state();
    checks++;
    if (ms_free != '1 || ms_ar_valid || ms_in_valid || ms_rc_tgt != '0 || ms_rf_tgt != '0 ||
        ms_mergeable != '0 || ms_rel_valid || ms_err_valid)
      fail("outputs not idle after reset");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    next_fill = 0;
    fills_done = 0;
    fills_made = 0;
    merges_made = 0;
    merge_same_cycle = 0;
    decerr_first = 0;
    stalls = 0;
    in_reset = 1'b0;
    err_events = 0;
    full_accept = 0;
    direct_beats = 0;
    early_frees = 0;
    charge_checks = 0;
    pf_made = 0;
    pf_merges = 0;
    pf_merge_on_beat = 0;
    cancel_mshr = 0;
    cancel_mshr_arrived = 0;
    cancel_tail = 0;
    cancel_ib = 0;
    cancel_drops = 0;
    pf_decerr_alone = 0;
    pf_decerr_merged = 0;
    pf_reads = 0;
    pf_installs_merged = 0;
    pf_installs_alone = 0;
    tail_reuse = 0;
    stash_reuse = 0;
    poison_next = 0;
    tp_lk_addr_p1 = '0;
    clear_model();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_reset_state();
    $display("tb_isl_mshr: %0d fills, %0d MSHRs, %0d cores", FILLS, P_MSHRS, P_CORES);

    // Run traffic with a reset in the middle, then drain the lanes
    // An install can be taken before every target has taken its beats, so the
    // run also waits for the last answer.
    while ((fills_made < FILLS || fills_done < fills_made || answers_owed()) &&
           cycle < MAX_CYCLES) begin
      run_cycle(((cycle / 2000) % 3 == 2) ? 100 : (((cycle / 2000) % 3 == 1) ? 40 : 85));
      if (cycle % 2000 == 0)
        $display(
            "tb_isl_mshr: cycle %0d, %0d fills made, %0d installed, %0d merges, %0d errors",
            cycle,
            fills_made,
            fills_done,
            merges_made,
            errors
        );
      if (fills_made == RESET_AT && !in_reset) begin
        in_reset = 1'b1;
        $display("tb_isl_mshr: reset in mid-traffic at cycle %0d with %0d fills open", cycle,
                 fills_made - fills_done);
        @(posedge clk);
        #1 rst_n = 1'b0;
        idle_inputs();
        @(posedge clk);
        #1 check_reset_state();
        fills_done = fills_made;
        clear_model();
        rst_n = 1'b1;
        cycle_body(85);
      end
    end

    // Every fill installed and every request answered
    checks++;
    if (fills_done != fills_made)
      fail($sformatf("%0d fills never installed", fills_made - fills_done));
    for (int c = 0; c < P_CORES; c++)
    for (int t = 0; t < (1 << TXID_W); t++)
    if (txid_busy[c][t]) fail($sformatf("core %0d txid %0d never answered", c, t));
    checks++;
    if (merge_same_cycle == 0) fail("no merge landed in the cycle of its first beat");
    if (decerr_first == 0) fail("no DECERR on a first beat");
    if (stalls == 0) fail("the R register never stalled");
    if (err_events == 0) fail("no memory read error was logged");
    if (direct_beats == 0) fail("no critical beat was checked for same-cycle delivery");
    if (early_frees == 0) fail("no MSHR was freed by its last beat entering R");
    if (tail_reuse == 0) fail("no MSHR was allocated again while its last beat waited in R");
    if (stash_reuse == 0) fail("no stash miss took an MSHR whose last beat waited in R");
    if (poison_next == 0) fail("no poisoned first beat was followed at once by its last beat");
    if (pf_merges == 0 || pf_merge_on_beat == 0)
      fail("no merge into a prefetch MSHR on each side of its first beat");
    if (cancel_mshr == 0 || cancel_tail == 0 || cancel_ib == 0)
      fail("a prefetch fill was not cancelled in each place");
    if (pf_decerr_alone == 0 || pf_decerr_merged == 0)
      fail("no first-beat DECERR on a prefetch fill with and without a target");
    if (pf_installs_merged == 0 || pf_installs_alone == 0)
      fail("no prefetch fill installed with and without a merged target");
    $display("tb_isl_mshr: %0d merges (%0d on the first-beat cycle), %0d first-beat DECERR",
             merges_made, merge_same_cycle, decerr_first);
    $display("tb_isl_mshr: %0d R register stalls, %0d read error events", stalls, err_events);
    $display("tb_isl_mshr: %0d critical beats checked for delivery in their R cycle", direct_beats);
    $display("tb_isl_mshr: %0d read requests checked for the charge fields of their opener",
             charge_checks);
    $display("tb_isl_mshr: %0d MSHRs freed early, %0d allocated again behind a held last beat",
             early_frees, tail_reuse);
    $display("tb_isl_mshr: %0d of them by stash misses, %0d poisoned first beats followed at once",
             stash_reuse, poison_next);
    $display("tb_isl_mshr: %0d prefetch fills, %0d reads, %0d merges (%0d on the first-beat cycle)",
             pf_made, pf_reads, pf_merges, pf_merge_on_beat);
    $display(
        "tb_isl_mshr: cancels %0d in the MSHR (%0d after the first beat), %0d on a held last beat, %0d in the install buffer, %0d dropped",
        cancel_mshr, cancel_mshr_arrived, cancel_tail, cancel_ib, cancel_drops);
    $display(
        "tb_isl_mshr: prefetch installs %0d with targets, %0d without, DECERR %0d alone, %0d merged",
        pf_installs_merged, pf_installs_alone, pf_decerr_alone, pf_decerr_merged);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_mshr: FAIL");
    $display("tb_isl_mshr: PASS");
    $finish;
  end

endmodule
