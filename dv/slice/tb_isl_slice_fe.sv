// Slice front end test

module tb_isl_slice_fe;

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 64;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;
  parameter CYCLES = 20000;
  parameter LINES = 24;
  parameter P_PF_QUEUE = 4;
  parameter P_PF_MSHRS = 8;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam ROOM_W = 6;
  localparam ROOM_MAX = 16;
  localparam DRAIN_CYCLES = 4000;

  // Op record kept by the testbench
  typedef struct {
    bit                     stash;
    logic [LINE_W-1:0]      addr;
    logic [CORE_W-1:0]      core;
    logic [REQ_OP_W-1:0]    req;
    logic                   beat;
    logic [TXID_W-1:0]      txid;
    logic [PART_W-1:0]      part;
    logic                   pin;
    logic [STASH_TAG_W-1:0] stag;
    logic [LINE_BITS-1:0]   data;
    logic [LINE_BYTES-1:0]  mask;
    int                     seq;
    int                     slot;
    bit                     issued;
    bit                     flight;
    int                     reason;
    bit                     wake_seen;
    int                     park_cycle;
  } op_t;

  // Op in the modelled tag pipeline
  // The line is looked up in P2, so a release between the lookup and P5 must
  // come back as a park with wake, as the tag pipeline reports it.
  typedef struct {
    bit valid;
    bit tracked;
    int key;
    logic [LINE_W-1:0] addr;
    bit core_op;
    bit busy;
    bit woken;
  } stage_t;

  reg clk;
  reg rst_n;

  // Front end inputs
  reg xb_rq_valid;
  reg [CORE_W-1:0] xb_rq_core;
  reg [REQ_OP_W-1:0] xb_rq_op;
  reg [LINE_W-1:0] xb_rq_addr;
  reg xb_rq_beat;
  reg [TXID_W-1:0] xb_rq_txid;
  reg [PART_W-1:0] xb_rq_part;
  reg st_sw_valid;
  reg [LINE_W-1:0] st_sw_addr;
  reg [LINE_BITS-1:0] st_sw_data;
  reg [LINE_BYTES-1:0] st_sw_mask;
  reg st_sw_pin;
  reg [PART_W-1:0] st_sw_part;
  reg [STASH_TAG_W-1:0] st_sw_tag;
  reg mt_slice_busy;
  reg mt_op_valid;
  reg [MNT_OP_W-1:0] mt_op;
  reg [SET_W-1:0] mt_set;
  reg [WAY_W-1:0] mt_way;
  reg mt_by_range;
  reg [PAGE_W-1:0] mt_base;
  reg [PAGE_W-1:0] mt_limit;
  reg ms_in_valid;
  reg [LINE_W-1:0] ms_in_addr;
  reg [LINE_BITS-1:0] ms_in_data;
  reg [1:0] ms_in_poison;
  reg [P_CORES-1:0] ms_in_tgt;
  reg [GNT_W-1:0] ms_in_grant;
  reg ms_in_dirty;
  reg ms_in_err;
  reg ms_in_sack;
  reg [STASH_TAG_W-1:0] ms_in_stag;
  reg [PART_W-1:0] ms_in_part;
  reg [P_GRANTS-1:0] ms_in_gdrop;
  reg sn_cp_valid;
  reg [LINE_W-1:0] sn_cp_addr;
  reg [SNP_OP_W-1:0] sn_cp_op;
  reg [P_CORES-1:0] sn_cp_tgt;
  reg sn_cp_hasdata;
  reg [LINE_BITS-1:0] sn_cp_data;
  reg [1:0] sn_cp_poison;
  reg sn_sa_wait;
  reg wb_wd_valid;
  reg [LINE_W-1:0] wb_wd_addr;
  reg [CORE_W-1:0] wb_wd_core;
  reg [LINE_BITS-1:0] wb_wd_data;
  reg [1:0] wb_wd_poison;
  reg dc_sc_valid;
  reg [LINE_W-1:0] dc_sc_addr;
  reg [LINE_BITS-1:0] dc_sc_data;
  reg [1:0] dc_sc_poison;
  reg [ROOM_W-1:0] rs_room;
  reg tp_pk_valid;
  reg [WAIT_W-1:0] tp_pk_slot;
  reg [PK_W-1:0] tp_pk_reason;
  reg tp_pk_wake;
  reg tp_dn_valid;
  reg [WAIT_W-1:0] tp_dn_slot;
  reg tp_rel_valid;
  reg [LINE_W-1:0] tp_rel_addr;
  reg ms_rel_valid;
  reg [LINE_W-1:0] ms_rel_addr;
  reg sn_rel_valid;
  reg [LINE_W-1:0] sn_rel_addr;
  reg wb_rel_valid;
  reg [LINE_W-1:0] wb_rel_addr;
  reg wat_rel_valid;
  reg [LINE_W-1:0] wat_rel_addr;
  reg dc_rel_valid;
  reg [LINE_W-1:0] dc_rel_addr;
  reg [P_MSHRS-1:0] ms_free;
  reg [P_SNPS-1:0] sn_free;
  reg [P_WBS-1:0] wb_free;
  reg [P_GRANTS-1:0] tp_gt_free;
  reg wc_win_wake;
  reg [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  wire pf_pq_valid;
  reg [LINE_W-1:0] pf_pq_addr;
  reg [PART_W-1:0] pf_pq_part;
  reg [MSHR_W:0] ms_pf_open;
  reg tp_pf_alloc;
  reg tp_ms_cancel_valid;

  // Front end outputs
  wire xb_rq_ready;
  wire st_sw_ready;
  wire fe_mt_ready;
  wire fe_in_ready;
  wire fe_cp_ready;
  wire fe_wd_ready;
  wire fe_sc_ready;
  wire fe_op_valid_p1;
  wire [OPK_W-1:0] fe_op_kind_p1;
  wire [WAIT_W-1:0] fe_op_slot_p1;
  wire fe_op_replay_p1;
  wire [LINE_W-1:0] fe_op_addr_p1;
  wire [CORE_W-1:0] fe_op_core_p1;
  wire [REQ_OP_W-1:0] fe_op_req_p1;
  wire fe_op_beat_p1;
  wire [TXID_W-1:0] fe_op_txid_p1;
  wire [PART_W-1:0] fe_op_part_p1;
  wire fe_op_pin_p1;
  wire [STASH_TAG_W-1:0] fe_op_stag_p1;
  wire [LINE_BYTES-1:0] fe_op_mask_p1;
  wire [LINE_BITS-1:0] fe_op_data_p1;
  wire [1:0] fe_op_poison_p1;
  wire [P_CORES-1:0] fe_op_tgt_p1;
  wire [GNT_W-1:0] fe_op_grant_p1;
  wire fe_op_dirty_p1;
  wire fe_op_err_p1;
  wire fe_op_sack_p1;
  wire [SNP_OP_W-1:0] fe_op_snp_p1;
  wire fe_op_hasdata_p1;
  wire [P_GRANTS-1:0] fe_op_gdrop_p1;
  wire [MNT_OP_W-1:0] fe_op_mnt_p1;
  wire [WAY_W-1:0] fe_op_way_p1;
  wire fe_op_range_p1;
  wire [PAGE_W-1:0] fe_op_base_p1;
  wire [PAGE_W-1:0] fe_op_limit_p1;
  wire fe_rs_resv;
  wire fe_pq_ready;
  wire fe_op_pf_p1;
  wire fe_pf_drop;

  isl_slice_fe #(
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
      .P_PA    (P_PA),
      .P_PF_QUEUE(P_PF_QUEUE),
      .P_PF_MSHRS(P_PF_MSHRS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .xb_rq_valid     (xb_rq_valid),
      .xb_rq_ready     (xb_rq_ready),
      .xb_rq_core      (xb_rq_core),
      .xb_rq_op        (xb_rq_op),
      .xb_rq_addr      (xb_rq_addr),
      .xb_rq_beat      (xb_rq_beat),
      .xb_rq_txid      (xb_rq_txid),
      .xb_rq_part      (xb_rq_part),
      .xb_rq_pull      (1'b0),
      .st_sw_valid     (st_sw_valid),
      .st_sw_ready     (st_sw_ready),
      .st_sw_addr      (st_sw_addr),
      .st_sw_data      (st_sw_data),
      .st_sw_mask      (st_sw_mask),
      .st_sw_pin       (st_sw_pin),
      .st_sw_part      (st_sw_part),
      .st_sw_tag       (st_sw_tag),
      .mt_slice_busy   (mt_slice_busy),
      .mt_op_valid     (mt_op_valid),
      .fe_mt_ready     (fe_mt_ready),
      .mt_op           (mt_op),
      .mt_set          (mt_set),
      .mt_way          (mt_way),
      .mt_by_range     (mt_by_range),
      .mt_base         (mt_base),
      .mt_limit        (mt_limit),
      .ms_in_valid     (ms_in_valid),
      .fe_in_ready     (fe_in_ready),
      .ms_in_addr      (ms_in_addr),
      .ms_in_data      (ms_in_data),
      .ms_in_poison    (ms_in_poison),
      .ms_in_tgt       (ms_in_tgt),
      .ms_in_grant     (ms_in_grant),
      .ms_in_dirty     (ms_in_dirty),
      .ms_in_err       (ms_in_err),
      .ms_in_sack      (ms_in_sack),
      .ms_in_stag      (ms_in_stag),
      .ms_in_part      (ms_in_part),
      .ms_in_gdrop     (ms_in_gdrop),
      .sn_cp_valid     (sn_cp_valid),
      .fe_cp_ready     (fe_cp_ready),
      .sn_cp_addr      (sn_cp_addr),
      .sn_cp_op        (sn_cp_op),
      .sn_cp_tgt       (sn_cp_tgt),
      .sn_cp_hasdata   (sn_cp_hasdata),
      .sn_cp_data      (sn_cp_data),
      .sn_cp_poison    (sn_cp_poison),
      .sn_sa_wait      (sn_sa_wait),
      .wb_wd_valid     (wb_wd_valid),
      .fe_wd_ready     (fe_wd_ready),
      .wb_wd_addr      (wb_wd_addr),
      .wb_wd_core      (wb_wd_core),
      .wb_wd_data      (wb_wd_data),
      .wb_wd_poison    (wb_wd_poison),
      .dc_sc_valid     (dc_sc_valid),
      .fe_sc_ready     (fe_sc_ready),
      .dc_sc_addr      (dc_sc_addr),
      .dc_sc_data      (dc_sc_data),
      .dc_sc_poison    (dc_sc_poison),
      .fe_op_valid_p1  (fe_op_valid_p1),
      .fe_op_kind_p1   (fe_op_kind_p1),
      .fe_op_slot_p1   (fe_op_slot_p1),
      .fe_op_replay_p1 (fe_op_replay_p1),
      .fe_op_addr_p1   (fe_op_addr_p1),
      .fe_op_core_p1   (fe_op_core_p1),
      .fe_op_req_p1    (fe_op_req_p1),
      .fe_op_beat_p1   (fe_op_beat_p1),
      .fe_op_txid_p1   (fe_op_txid_p1),
      .fe_op_part_p1   (fe_op_part_p1),
      .fe_op_pin_p1    (fe_op_pin_p1),
      .fe_op_stag_p1   (fe_op_stag_p1),
      .fe_op_mask_p1   (fe_op_mask_p1),
      .fe_op_data_p1   (fe_op_data_p1),
      .fe_op_poison_p1 (fe_op_poison_p1),
      .fe_op_tgt_p1    (fe_op_tgt_p1),
      .fe_op_grant_p1  (fe_op_grant_p1),
      .fe_op_dirty_p1  (fe_op_dirty_p1),
      .fe_op_err_p1    (fe_op_err_p1),
      .fe_op_sack_p1   (fe_op_sack_p1),
      .fe_op_snp_p1    (fe_op_snp_p1),
      .fe_op_hasdata_p1(fe_op_hasdata_p1),
      .fe_op_gdrop_p1  (fe_op_gdrop_p1),
      .fe_op_mnt_p1    (fe_op_mnt_p1),
      .fe_op_way_p1    (fe_op_way_p1),
      .fe_op_range_p1  (fe_op_range_p1),
      .fe_op_base_p1   (fe_op_base_p1),
      .fe_op_limit_p1  (fe_op_limit_p1),
      .rs_room         (rs_room),
      .fe_rs_resv      (fe_rs_resv),
      .tp_pk_valid     (tp_pk_valid),
      .tp_pk_slot      (tp_pk_slot),
      .tp_pk_reason    (tp_pk_reason),
      .tp_pk_wake      (tp_pk_wake),
      .tp_dn_valid     (tp_dn_valid),
      .tp_dn_slot      (tp_dn_slot),
      .tp_rel_valid    (tp_rel_valid),
      .tp_rel_addr     (tp_rel_addr),
      .ms_rel_valid    (ms_rel_valid),
      .ms_rel_addr     (ms_rel_addr),
      .sn_rel_valid    (sn_rel_valid),
      .sn_rel_addr     (sn_rel_addr),
      .wb_rel_valid    (wb_rel_valid),
      .wb_rel_addr     (wb_rel_addr),
      .wat_rel_valid   (wat_rel_valid),
      .wat_rel_addr    (wat_rel_addr),
      .dc_rel_valid    (dc_rel_valid),
      .dc_rel_addr     (dc_rel_addr),
      .ms_free         (ms_free),
      .sn_free         (sn_free),
      .wb_free         (wb_free),
      .tp_gt_free      (tp_gt_free),
      .wc_win_wake     (wc_win_wake),
      .wc_win_state    (wc_win_state),
      .pf_pq_valid     (pf_pq_valid),
      .fe_pq_ready     (fe_pq_ready),
      .pf_pq_addr      (pf_pq_addr),
      .pf_pq_part      (pf_pq_part),
      .ms_pf_open      (ms_pf_open),
      .tp_pf_alloc     (tp_pf_alloc),
      .tp_ms_cancel_valid(tp_ms_cancel_valid),
      .fe_op_pf_p1     (fe_op_pf_p1),
      .fe_pf_drop      (fe_pf_drop)
  );

  // Testbench state
  op_t ops[int];
  int core_out[int];
  int line_core_q[logic [LINE_W-1:0]][$];
  int line_stash_q[logic [LINE_W-1:0]][$];
  bit line_unordered[logic [LINE_W-1:0]];
  bit first_replay[int];
  bit busy[logic [LINE_W-1:0]];
  logic [LINE_W-1:0] pool[LINES];
  int slot_owner[int];
  stage_t stage[1:4];

  // Expected P1 contents for a granted completion or maintenance op
  bit exp_valid;
  logic [OPK_W-1:0] exp_kind;
  logic [LINE_W-1:0] exp_addr;
  logic [LINE_BITS-1:0] exp_data;
  logic [1:0] exp_poison;
  logic [P_CORES-1:0] exp_tgt;
  logic [CORE_W-1:0] exp_core;
  logic [MNT_OP_W+SET_W+WAY_W-1:0] mt_q[$];

  // History of issued ops for the bank rules
  bit hist_valid[1:4];
  logic [SET_W-1:0] hist_set[1:4];
  bit hist_stash[1:4];

  int passes;
  bit [2:0] sa_hist;
  int sa_burst;
  int sa_hold_cycles;
  int sa_stash_issued;
  int pool_size;
  bit dir_armed;
  bit dir_running;
  int dir_count;
  int dir_offset;
  logic [LINE_W-1:0] dir_line;
  int fails;
  int cycle;
  int seq;
  int init_seen;
  int core_reserved;
  int room_hog;
  int done_ops;
  int replays;
  int behind_parks;
  int parks;
  int mt_pending;
  int mt_wait;
  int mt_wait_max;
  int stash_tag_next;
  bit traffic_on;
  bit draining;
  bit resource_parks;
  int reason_parks[8];
  logic [P_GRANTS-1:0] gt_prev;
  logic [P_MSHRS-1:0] ms_prev;
  logic [P_WBS-1:0] wb_prev;
  logic [P_SNPS-1:0] sn_prev;
  logic [P_MSHRS-1:0] due_prev;
  int ms_age[P_MSHRS];
  int win_pulse_cycle;
  int win_parks;

  // Prefetch model: queue contents, prefetches in P1 to P4, and the MSHRs they open
  localparam PF_CAP = (P_PF_MSHRS < P_MSHRS) ? P_PF_MSHRS : P_MSHRS;
  bit pf_want;
  bit pf_random;
  bit pf_alloc_on;
  bit pf_free_on;
  logic [LINE_W+PART_W-1:0] pf_model[$];
  bit [4:1] pf_stage;
  int pf_pushed;
  int pf_issued;
  int pf_dropped;
  int pf_sweep_drops;
  int pf_parked_drops;
  bit [1:0] hush_hist;
  bit mt_span;
  int mt_busy_left;
  bit [TXID_W-1:0] txid_next[P_CORES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count one check
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int core_key(input logic [CORE_W-1:0] core, input logic [TXID_W-1:0] txid);
    return 1000 + core * 64 + txid;
  endfunction

  function automatic int stash_key(input logic [STASH_TAG_W-1:0] tag);
    return 100000 + tag;
  endfunction

  function automatic logic [LINE_BITS-1:0] rand_line();
    logic [LINE_BITS-1:0] value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] pick_line();
    return pool[$urandom_range(pool_size-1)];
  endfunction

  // Drive idle values
  task automatic clear_inputs;
    wc_win_state = '0;
    pf_want = 0;
    pf_pq_addr = 0;
    pf_pq_part = 0;
    ms_pf_open = 0;
    tp_pf_alloc = 0;
    tp_ms_cancel_valid = 0;
    xb_rq_valid = 0;
    xb_rq_core = 0;
    xb_rq_op = 0;
    xb_rq_addr = 0;
    xb_rq_beat = 0;
    xb_rq_txid = 0;
    xb_rq_part = 0;
    st_sw_valid = 0;
    st_sw_addr = 0;
    st_sw_data = 0;
    st_sw_mask = 0;
    st_sw_pin = 0;
    st_sw_part = 0;
    st_sw_tag = 0;
    mt_slice_busy = 0;
    mt_busy_left = 0;
    mt_span = 0;
    mt_op_valid = 0;
    mt_op = 0;
    mt_set = 0;
    mt_way = 0;
    mt_by_range = 0;
    mt_base = 0;
    mt_limit = 0;
    ms_in_valid = 0;
    ms_in_addr = 0;
    ms_in_data = 0;
    ms_in_poison = 0;
    ms_in_tgt = 0;
    ms_in_grant = 0;
    ms_in_dirty = 0;
    ms_in_err = 0;
    ms_in_sack = 0;
    ms_in_stag = 0;
    ms_in_part = 0;
    ms_in_gdrop = 0;
    sn_cp_valid = 0;
    sn_cp_addr = 0;
    sn_cp_op = 0;
    sn_cp_tgt = 0;
    sn_cp_hasdata = 0;
    sn_cp_data = 0;
    sn_cp_poison = 0;
    sn_sa_wait = 0;
    wb_wd_valid = 0;
    wb_wd_addr = 0;
    wb_wd_core = 0;
    wb_wd_data = 0;
    wb_wd_poison = 0;
    dc_sc_valid = 0;
    dc_sc_addr = 0;
    dc_sc_data = 0;
    dc_sc_poison = 0;
    rs_room = ROOM_MAX;
    tp_pk_valid = 0;
    tp_pk_slot = 0;
    tp_pk_reason = 0;
    tp_pk_wake = 0;
    tp_dn_valid = 0;
    tp_dn_slot = 0;
    tp_rel_valid = 0;
    tp_rel_addr = 0;
    ms_rel_valid = 0;
    ms_rel_addr = 0;
    sn_rel_valid = 0;
    sn_rel_addr = 0;
    wb_rel_valid = 0;
    wb_rel_addr = 0;
    wat_rel_valid = 0;
    wat_rel_addr = 0;
    dc_rel_valid = 0;
    dc_rel_addr = 0;
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;
    tp_gt_free = '1;
    wc_win_wake = 0;
  endtask

  // Check a new P1 op against the bank and set rules
  task automatic check_rules;
    logic [SET_W-1:0] set;
    bit ok;
    set = fe_op_addr_p1[SET_W-1:0];
    ok  = 1;
    for (int k = 1; k <= 4; k++) begin
      if (hist_valid[k]) begin
        if (hist_set[k] == set) ok = 0;
        if ((k == 1 || k == 4 || hist_stash[k]) && hist_set[k][1:0] == set[1:0]) ok = 0;
      end
    end
    check(ok, $sformatf("op to set %0d breaks a bank or set rule", set));
  endtask

  // Check a core or stash op in P1 against its record
  task automatic check_request;
    int key;
    bit stash;
    stash = (fe_op_kind_p1 == OPK_STASH);
    key   = stash ? stash_key(fe_op_stag_p1) : core_key(fe_op_core_p1, fe_op_txid_p1);
    if (!ops.exists(key)) begin
      check(0, $sformatf("unknown %s op key %0d", stash ? "stash" : "core", key));
      return;
    end
    check(!ops[key].flight, $sformatf("op %0d issued twice", key));
    check(fe_op_addr_p1 == ops[key].addr, $sformatf("op %0d line changed", key));
    if (stash) begin
      check(
          fe_op_data_p1 == ops[key].data && fe_op_mask_p1 == ops[key].mask &&
                fe_op_pin_p1 == ops[key].pin && fe_op_part_p1 == ops[key].part,
          $sformatf("stash op %0d payload changed (replay %0d)", key, fe_op_replay_p1));
    end else begin
      check(
          fe_op_req_p1 == ops[key].req && fe_op_beat_p1 == ops[key].beat &&
                fe_op_part_p1 == ops[key].part,
          $sformatf("core op %0d fields changed", key));
    end
    if (ops[key].slot >= 0) begin
      check(fe_op_replay_p1 && fe_op_slot_p1 == ops[key].slot, $sformatf(
            "op %0d came back in slot %0d, expected replay of slot %0d",
            key,
            fe_op_slot_p1,
            ops[key].slot
            ));
    end else begin
      check(!slot_owner.exists(fe_op_slot_p1), $sformatf(
            "op %0d given slot %0d that op %0d holds",
            key,
            fe_op_slot_p1,
            slot_owner.exists(
                fe_op_slot_p1
            ) ? slot_owner[fe_op_slot_p1] : -1
            ));
      if (fe_op_replay_p1) behind_parks++;
      first_replay[key] = fe_op_replay_p1;
      ops[key].slot = fe_op_slot_p1;
      slot_owner[fe_op_slot_p1] = key;
    end
    if (fe_op_replay_p1) begin
      replays++;
      if (ops[key].park_cycle > 0)
        check(ops[key].wake_seen, $sformatf(
              "op %0d replayed without a wake event for reason %0d", key, ops[key].reason));
      ops[key].park_cycle = 0;
    end
    ops[key].flight = 1;
    stage[1].tracked = 1;
    stage[1].key = key;
    stage[1].core_op = !stash;
  endtask

  // Model the MSHR entries expected to free soon
  // An entry in use counts as free for the gate once it has been in use for MS_DUE_AGE
  // cycles. A read that parked for an MSHR wakes when an entry newly frees or has been in
  // use for one cycle less. A read is never held longer than MS_HOLD_MAX cycles.
  localparam MS_DUE_AGE = 57;
  localparam MS_HOLD_MAX = 8;

  function automatic logic [P_MSHRS-1:0] ms_due_now();
    logic [P_MSHRS-1:0] due;
    for (int m = 0; m < P_MSHRS; m++) due[m] = !ms_free[m] && ms_age[m] >= MS_DUE_AGE - 1;
    return due;
  endfunction

  // Check whether the inputs of the last cycle wake a parked op
  function automatic bit wake_event(input op_t op);
    bit line_rel;
    bit set_rel;
    logic [SET_W-1:0] set;
    set = op.addr[SET_W-1:0];
    line_rel = (tp_rel_valid && tp_rel_addr == op.addr) || (ms_rel_valid && ms_rel_addr == op.addr) ||
        (sn_rel_valid && sn_rel_addr == op.addr) || (wb_rel_valid && wb_rel_addr == op.addr) ||
        (wat_rel_valid && wat_rel_addr == op.addr) || (dc_rel_valid && dc_rel_addr == op.addr);
    set_rel = (tp_rel_valid && tp_rel_addr[SET_W-1:0] == set) ||
        (ms_rel_valid && ms_rel_addr[SET_W-1:0] == set) ||
        (sn_rel_valid && sn_rel_addr[SET_W-1:0] == set) ||
        (wb_rel_valid && wb_rel_addr[SET_W-1:0] == set) ||
        (wat_rel_valid && wat_rel_addr[SET_W-1:0] == set) ||
        (dc_rel_valid && dc_rel_addr[SET_W-1:0] == set);
    if (line_rel) return 1;
    case (op.reason)
      PK_MSHR: begin
        logic [P_MSHRS-1:0] fresh;
        fresh = (ms_free & ~ms_prev) | (ms_due_now() & ~due_prev);
        if (op.stash && !(&op.mask)) return |fresh[MSHR_MERGE-1:0];
        return |fresh;
      end
      PK_WB: return |(wb_free[P_WBS-WB_KEPT-1:0] & ~wb_prev[P_WBS-WB_KEPT-1:0]);
      PK_SNP: return |(sn_free[P_SNPS-SNP_KEPT-1:0] & ~sn_prev[P_SNPS-SNP_KEPT-1:0]);
      PK_GRANT: return |(tp_gt_free & ~gt_prev);
      PK_WAY: return set_rel || |(tp_gt_free & ~gt_prev);
      PK_RSP: return rs_room >= 2;
      PK_WIN: return wc_win_wake;
      default: return 0;
    endcase
  endfunction

  // Retire an op at P5 as done or parked
  task automatic finish_op(input stage_t st);
    int key;
    bit park;
    bit wake;
    int reason;
    int found  [$];
    key = st.key;
    park = st.busy;
    reason = PK_LINE;
    if (!park && resource_parks && $urandom_range(7) == 0) begin
      park = 1;
      line_unordered[st.addr] = 1;
      case ($urandom_range(
          6
      ))
        0: reason = PK_MSHR;
        1: reason = PK_WB;
        2: reason = PK_SNP;
        3: reason = PK_GRANT;
        4: reason = PK_WAY;
        5: reason = PK_WIN;
        default: reason = PK_RSP;
      endcase
    end
    tp_pk_reason <= reason;
    wake = st.woken;

    // A window park wakes at once when a close was seen in the last four cycles
    if (park && reason == PK_WIN) begin
      win_parks++;
      if (cycle - win_pulse_cycle <= 4) wake = 1;
    end
    if (park) begin
      parks++;
      reason_parks[reason]++;
      ops[key].reason = reason;
      ops[key].wake_seen = wake;
      ops[key].park_cycle = cycle;
      tp_pk_valid <= 1;
      tp_pk_slot  <= ops[key].slot;
      tp_pk_wake  <= st.woken;
      ops[key].flight = 0;
    end else begin
      tp_dn_valid <= 1;
      tp_dn_slot  <= ops[key].slot;
      if (!line_unordered.exists(st.addr)) begin
        if (ops[key].stash) begin
          check(line_stash_q[st.addr][0] == key, $sformatf(
                "stash op %0d finished ahead of an older stash to its line", key));
        end else begin
          check(line_core_q[st.addr][0] == key, $sformatf(
                "core op %0d finished ahead of an older request to its line", key));
        end
      end
      if (ops[key].stash) begin
        found = line_stash_q[st.addr].find_first_index(x) with (x == key);
        if (found.size() > 0) line_stash_q[st.addr].delete(found[0]);
      end else begin
        found = line_core_q[st.addr].find_first_index(x) with (x == key);
        if (found.size() > 0) line_core_q[st.addr].delete(found[0]);
        core_out[ops[key].core]--;
      end
      slot_owner.delete(ops[key].slot);
      ops.delete(key);
      done_ops++;
    end
    if (st.core_op) core_reserved--;
  endtask

  // Release one busy line through a random source
  task automatic release_line(input logic [LINE_W-1:0] line);
    busy.delete(line);
    case ($urandom_range(
        5
    ))
      0: begin
        tp_rel_valid <= 1;
        tp_rel_addr  <= line;
      end
      1: begin
        ms_rel_valid <= 1;
        ms_rel_addr  <= line;
      end
      2: begin
        sn_rel_valid <= 1;
        sn_rel_addr  <= line;
      end
      3: begin
        wb_rel_valid <= 1;
        wb_rel_addr  <= line;
      end
      4: begin
        wat_rel_valid <= 1;
        wat_rel_addr  <= line;
      end
      default: begin
        dc_rel_valid <= 1;
        dc_rel_addr  <= line;
      end
    endcase
    for (int k = 1; k <= 3; k++) begin
      if (stage[k].valid && stage[k].addr == line) stage[k].woken = 1;
    end
  endtask

  // Run one clock edge of the testbench
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Note the wake events seen by parked ops in the last cycle
      foreach (ops[k]) begin
        if (ops[k].park_cycle > 0 && ops[k].park_cycle < cycle && !ops[k].wake_seen) begin
          if (wake_event(ops[k])) ops[k].wake_seen = 1;
        end
      end
      due_prev = ms_due_now();
      for (int m = 0; m < P_MSHRS; m++) begin
        if (ms_free[m]) ms_age[m] = 0;
        else if (ms_age[m] < 63) ms_age[m]++;
      end
      gt_prev = tp_gt_free;
      ms_prev = ms_free;
      wb_prev = wb_free;
      sn_prev = sn_free;

      // Clear the pulses of the last cycle
      tp_pk_valid   <= 0;
      tp_dn_valid   <= 0;
      tp_rel_valid  <= 0;
      ms_rel_valid  <= 0;
      sn_rel_valid  <= 0;
      wb_rel_valid  <= 0;
      wat_rel_valid <= 0;
      dc_rel_valid  <= 0;

      // Close a window now and then
      wc_win_wake   <= 0;
      if ((traffic_on && $urandom_range(31) == 0) || (draining && $urandom_range(7) == 0)) begin
        wc_win_wake <= 1;
        win_pulse_cycle = cycle;
      end

      // Retire the op at P5
      if (stage[3].valid && stage[3].tracked) finish_op(stage[3]);

      // Check the expected completion or maintenance op
      if (exp_valid) begin
        check(fe_op_valid_p1 && fe_op_kind_p1 == exp_kind && fe_op_addr_p1 == exp_addr, $sformatf(
              "granted op kind %0d line %h missing in P1", exp_kind, exp_addr));
        check(fe_op_data_p1 == exp_data && fe_op_poison_p1 == exp_poison && fe_op_tgt_p1 == exp_tgt,
              $sformatf("completion kind %0d payload", exp_kind));
        if (exp_kind == OPK_WB_DATA) check(fe_op_core_p1 == exp_core, "WriteBack core");
      end
      exp_valid = 0;

      // Advance the modelled tag pipeline
      stage[3]  = stage[2];
      stage[2]  = stage[1];
      stage[1]  = '{default: 0};
      if (fe_op_valid_p1) begin
        stage[1].valid = 1;
        stage[1].addr  = fe_op_addr_p1;
        stage[1].busy  = busy.exists(fe_op_addr_p1);
        if (fe_op_kind_p1 == OPK_INIT) begin
          check(fe_op_addr_p1 == init_seen, $sformatf("walk set %0d out of order", init_seen));
          init_seen++;
        end else begin
          check(init_seen == P_SETS, "op issued before the tag walk ended");
        end
        check_rules();
        if ((fe_op_kind_p1 == OPK_CORE && !fe_op_pf_p1) || fe_op_kind_p1 == OPK_STASH)
          check_request();
        if (fe_op_kind_p1 == OPK_STASH) begin
          check(!sa_hist[2], "stash issued while a recall acknowledgment waited");
          sa_stash_issued++;
        end
        if (dir_armed && fe_op_kind_p1 == OPK_CORE && fe_op_addr_p1 == dir_line) begin
          dir_armed   = 0;
          dir_running = 1;
          dir_count   = dir_offset;
        end
      end

      // Release the directed line a set number of cycles after its lookup
      if (dir_running) begin
        if (dir_count == 0) begin
          release_line(dir_line);
          dir_running = 0;
        end else begin
          dir_count--;
        end
      end

      // Hold stash issue now and then, as a waiting recall acknowledgment does
      // A stash seen in P1 at this edge was granted in the cycle after the one driven three
      // edges ago.
      if (traffic_on && sa_burst == 0 && $urandom_range(15) == 0) sa_burst = $urandom_range(1, 6);
      sa_hist = {sa_hist[1:0], sa_burst > 0};
      if (sa_burst > 0) begin
        sa_burst--;
        sa_hold_cycles++;
      end
      sn_sa_wait <= sa_hist[0];

      // Shift the bank history
      for (int k = 4; k > 1; k--) begin
        hist_valid[k] = hist_valid[k-1];
        hist_set[k]   = hist_set[k-1];
        hist_stash[k] = hist_stash[k-1];
      end
      hist_valid[1] = fe_op_valid_p1;
      hist_set[1]   = fe_op_addr_p1[SET_W-1:0];
      hist_stash[1] = fe_op_valid_p1 && fe_op_kind_p1 == OPK_STASH;

      // Check and track response room
      if (fe_rs_resv) begin
        check(rs_room >= 2, "core op issued without response room");
        core_reserved++;
      end

      // Hog response room under random traffic only, because the directed cases count cycles and
      // a hog that outlasts their time limit parks the op for good
      if (traffic_on && $urandom_range(63) == 0) room_hog = $urandom_range(ROOM_MAX);
      rs_room <= (ROOM_MAX - 2 * core_reserved - room_hog > 0) ?
          ROOM_MAX - 2 * core_reserved - room_hog : 0;

      // Record accepted core requests
      if (xb_rq_valid && xb_rq_ready) begin
        int key;
        key = core_key(xb_rq_core, xb_rq_txid);
        check(!ops.exists(key), "core txid reused while outstanding");
        ops[key] = '{
            stash: 0,
            addr: xb_rq_addr,
            core: xb_rq_core,
            req: xb_rq_op,
            beat: xb_rq_beat,
            txid: xb_rq_txid,
            part: xb_rq_part,
            pin: 0,
            stag: 0,
            data: 0,
            mask: 0,
            seq: seq++,
            slot: -1,
            issued: 0,
            flight: 0,
            reason: 0,
            wake_seen: 0,
            park_cycle: 0
        };
        line_core_q[xb_rq_addr].push_back(key);
        xb_rq_valid <= 0;
      end

      // Record accepted stash writes
      if (st_sw_valid && st_sw_ready) begin
        int key;
        key = stash_key(st_sw_tag);
        check(!ops.exists(key), "stash tag reused while outstanding");
        ops[key] = '{
            stash: 1,
            addr: st_sw_addr,
            core: 0,
            req: 0,
            beat: 0,
            txid: 0,
            part: st_sw_part,
            pin: st_sw_pin,
            stag: st_sw_tag,
            data: st_sw_data,
            mask: st_sw_mask,
            seq: seq++,
            slot: -1,
            issued: 0,
            flight: 0,
            reason: 0,
            wake_seen: 0,
            park_cycle: 0
        };
        line_stash_q[st_sw_addr].push_back(key);
        st_sw_valid <= 0;
      end

      // Record granted completions
      if (ms_in_valid && fe_in_ready) begin
        exp_valid = 1;
        exp_kind = OPK_INSTALL;
        exp_addr = ms_in_addr;
        exp_data = ms_in_data;
        exp_poison = ms_in_poison;
        exp_tgt = ms_in_tgt;
        ms_in_valid <= 0;
      end
      if (sn_cp_valid && fe_cp_ready) begin
        check(!exp_valid, "two ops granted in one cycle");
        exp_valid = 1;
        exp_kind = OPK_SNP_DONE;
        exp_addr = sn_cp_addr;
        exp_data = sn_cp_data;
        exp_poison = sn_cp_poison;
        exp_tgt = sn_cp_tgt;
        sn_cp_valid <= 0;
      end
      if (wb_wd_valid && fe_wd_ready) begin
        check(!exp_valid, "two ops granted in one cycle");
        exp_valid = 1;
        exp_kind = OPK_WB_DATA;
        exp_addr = wb_wd_addr;
        exp_data = wb_wd_data;
        exp_poison = wb_wd_poison;
        exp_tgt = 0;
        exp_core = wb_wd_core;
        wb_wd_valid <= 0;
      end
      if (dc_sc_valid && fe_sc_ready) begin
        check(!exp_valid, "two ops granted in one cycle");
        exp_valid = 1;
        exp_kind = OPK_SCRUB;
        exp_addr = dc_sc_addr;
        exp_data = dc_sc_data;
        exp_poison = dc_sc_poison;
        exp_tgt = 0;
        dc_sc_valid <= 0;
      end

      // Track maintenance ops through the queue
      if (mt_op_valid && fe_mt_ready) begin
        mt_pending++;
        mt_q.push_back({mt_op, mt_set, mt_way});
        mt_op_valid <= 0;
      end
      if (fe_op_valid_p1 && fe_op_kind_p1 == OPK_MAINT) begin
        check(mt_q.size() > 0 && mt_q[0] == {fe_op_mnt_p1, fe_op_addr_p1[SET_W-1:0], fe_op_way_p1},
              "maintenance op out of order or changed");
        void'(mt_q.pop_front());
        mt_pending--;
        mt_wait = 0;
      end else if (mt_pending > 0) begin
        mt_wait++;
        if (mt_wait > mt_wait_max) mt_wait_max = mt_wait;
      end

      // Hold the engine busy over spans whose gaps between ops often pass 7 cycles
      // Busy falls only once no op is offered or queued, as the engine keeps it.
      if (mt_busy_left > 0) mt_busy_left--;
      if (traffic_on && !mt_slice_busy && $urandom_range(31) == 0) begin
        mt_slice_busy <= 1;
        mt_span = 1;
        mt_busy_left = $urandom_range(20, 120);
      end else if (mt_span && mt_busy_left == 0 && !mt_op_valid && mt_pending == 0) begin
        mt_slice_busy <= 0;
        mt_span = 0;
      end

      // Generate new traffic
      if (traffic_on) begin
        if (!xb_rq_valid || (xb_rq_valid && xb_rq_ready)) begin
          int core;
          core = $urandom_range(P_CORES - 1);
          if ($urandom_range(3) != 0 && core_out[core] < 16) begin
            xb_rq_valid <= 1;
            xb_rq_core  <= core;
            xb_rq_op    <= $urandom_range(4);
            xb_rq_addr  <= pick_line();
            xb_rq_beat  <= $urandom;
            xb_rq_txid  <= txid_next[core];
            xb_rq_part  <= $urandom;
            txid_next[core]++;
            core_out[core]++;
          end
        end
        if (!st_sw_valid || (st_sw_valid && st_sw_ready)) begin
          if ($urandom_range(5) == 0 && !ops.exists(stash_key(stash_tag_next))) begin
            st_sw_valid <= 1;
            st_sw_addr  <= pick_line();
            st_sw_data  <= rand_line();
            st_sw_mask  <= ($urandom_range(1) == 0) ? '1 : {$urandom, $urandom};
            st_sw_pin   <= $urandom;
            st_sw_part  <= $urandom;
            st_sw_tag   <= stash_tag_next;
            stash_tag_next = (stash_tag_next + 1) % (1 << STASH_TAG_W);
          end
        end
        if (mt_span && mt_busy_left > 0 && !mt_op_valid && $urandom_range(15) == 0) begin
          mt_op_valid <= 1;
          mt_op       <= $urandom_range(1, 4);
          mt_set      <= $urandom;
          mt_way      <= $urandom;
        end
        if (!ms_in_valid && $urandom_range(7) == 0) begin
          ms_in_valid  <= 1;
          ms_in_addr   <= pick_line();
          ms_in_data   <= rand_line();
          ms_in_poison <= $urandom;
          ms_in_tgt    <= $urandom;
        end
        if (!sn_cp_valid && $urandom_range(11) == 0) begin
          sn_cp_valid  <= 1;
          sn_cp_addr   <= pick_line();
          sn_cp_data   <= rand_line();
          sn_cp_poison <= $urandom;
          sn_cp_tgt    <= $urandom;
        end
        if (!wb_wd_valid && $urandom_range(11) == 0) begin
          wb_wd_valid  <= 1;
          wb_wd_addr   <= pick_line();
          wb_wd_data   <= rand_line();
          wb_wd_poison <= $urandom;
          wb_wd_core   <= $urandom;
        end
        if (!dc_sc_valid && $urandom_range(31) == 0) begin
          dc_sc_valid  <= 1;
          dc_sc_addr   <= pick_line();
          dc_sc_data   <= rand_line();
          dc_sc_poison <= $urandom;
        end

        // Mark and release busy lines
        if ($urandom_range(2) == 0) busy[pick_line()] = 1;
        if (busy.num() > 0 && $urandom_range(1) == 0) begin
          logic [LINE_W-1:0] line;
          int pick;
          pick = $urandom_range(busy.num() - 1);
          foreach (busy[l]) begin
            if (pick == 0) line = l;
            pick--;
          end
          release_line(line);
        end
        ms_free <= ($urandom_range(3) == 0) ? '0 : {$urandom, $urandom};
        case ($urandom_range(
            3
        ))
          0: wb_free <= '0;
          1: wb_free <= {WB_KEPT{1'b1}} << (P_WBS - WB_KEPT);
          default: wb_free <= $urandom;
        endcase
        case ($urandom_range(
            3
        ))
          0: sn_free <= '0;
          1: sn_free <= {SNP_KEPT{1'b1}} << (P_SNPS - SNP_KEPT);
          default: sn_free <= $urandom;
        endcase
        if ($urandom_range(3) == 0) tp_gt_free <= tp_gt_free ^ (1 << $urandom_range(P_GRANTS - 1));
      end else if (draining) begin
        ms_free <= ms_free ^ '1;
        wb_free <= wb_free ^ '1;
        sn_free <= sn_free ^ '1;
        tp_gt_free <= tp_gt_free ^ (1 << $urandom_range(P_GRANTS - 1));
        room_hog = 0;
        if (busy.num() > 0) begin
          logic [LINE_W-1:0] line;
          void'(busy.first(line));
          release_line(line);
        end
      end
    end
  end

  // Offer a prefetch only while the queue has room, as the prefetcher does
  assign pf_pq_valid = pf_want && fe_pq_ready;

  // Check prefetches against the model and drive the prefetch MSHR count
  always @(posedge clk) begin
    if (rst_n) begin
      logic [LINE_W-1:0] line;
      bit sweep;
      bit parked;
      bit moving;
      int busy_now;

      // Note maintenance busy and window transitions, which drop from the next cycle on
      moving = 0;
      for (int w = 0; w < WINDOWS; w++) begin
        if (wc_win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPENING ||
            wc_win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSING)
          moving = 1;
      end

      // A prefetch in P1 is the queue head, as a ReadShared of core 0 for beat 0
      if (fe_op_valid_p1 && fe_op_pf_p1) begin
        check(pf_model.size() > 0, "prefetch issued from an empty queue");
        if (pf_model.size() > 0) begin
          check(fe_op_kind_p1 == OPK_CORE && fe_op_req_p1 == REQ_READ_SHARED && !fe_op_beat_p1 &&
                fe_op_core_p1 == 0 && !fe_op_replay_p1 && !fe_op_pin_p1 &&
                {fe_op_addr_p1, fe_op_part_p1} == pf_model[0], $sformatf(
                "prefetch op line %h part %0d, expected %h", fe_op_addr_p1, fe_op_part_p1,
                pf_model[0][PART_W+:LINE_W]));
          void'(pf_model.pop_front());
        end
        check(!hush_hist[1], "prefetch issued in a cycle after maintenance busy or a window transition");
        pf_issued++;
      end

      // The ready of the last cycle follows the room at its start, an issue popping at once
      if (cycle > 2)
        check(fe_pq_ready == (pf_model.size() < P_PF_QUEUE), $sformatf(
              "prefetch queue ready %0b with %0d entries", fe_pq_ready, pf_model.size()));

      // A queued prefetch is dropped in every cycle after maintenance busy or a transition
      if (pf_model.size() > 0 && hush_hist[0])
        check(fe_pf_drop, $sformatf(
              "prefetch of line %h kept after maintenance busy or a window transition",
              pf_model[0][PART_W+:LINE_W]));

      // A dropped prefetch met maintenance, a transition or a line with waiting requests
      if (fe_pf_drop) begin
        check(pf_model.size() > 0, "prefetch dropped from an empty queue");
        if (pf_model.size() > 0) begin
          line   = pf_model[0][PART_W+:LINE_W];
          sweep  = hush_hist[0];
          parked = 0;
          foreach (ops[k]) if (ops[k].addr == line && !ops[k].flight) parked = 1;
          check(sweep || parked, $sformatf(
                "prefetch of line %h dropped with no maintenance and no waiting request", line));
          if (sweep) pf_sweep_drops++;
          else pf_parked_drops++;
          void'(pf_model.pop_front());
        end
        pf_dropped++;
      end

      // Take offered prefetches
      if (pf_pq_valid) begin
        pf_model.push_back({pf_pq_addr, pf_pq_part});
        pf_pushed++;
        pf_want <= 0;
      end
      check(pf_model.size() <= P_PF_QUEUE, "prefetch queue holds more than its entries");
      hush_hist = {hush_hist[0], mt_slice_busy || moving};

      // Open prefetch MSHRs plus prefetches in P1 to P5 never pass the cap
      busy_now = ms_pf_open + tp_pf_alloc;
      pf_stage = {pf_stage[3:1], fe_op_valid_p1 && fe_op_pf_p1};
      for (int k = 1; k <= 4; k++) busy_now += pf_stage[k];
      check(busy_now <= PF_CAP, $sformatf(
            "%0d prefetch MSHRs open or on their way, cap %0d", busy_now, PF_CAP));

      // Open a prefetch MSHR at P5 now and then, and free one now and then
      tp_pf_alloc <= pf_stage[4] && pf_alloc_on && ($urandom_range(3) != 0);
      if (tp_pf_alloc) ms_pf_open <= ms_pf_open + 1;
      else if (pf_free_on && ms_pf_open > 0 && $urandom_range(15) == 0) ms_pf_open <= ms_pf_open - 1;

      // Offer random prefetches
      if (pf_random && !pf_want && $urandom_range(3) == 0) begin
        pf_want <= 1;
        pf_pq_addr <= pick_line();
        pf_pq_part <= $urandom;
      end
    end
  end

  // Offer one prefetch and wait until the queue takes it
  task automatic push_prefetch(input logic [LINE_W-1:0] line, input int part = 0);
    int start;
    int taken;
    taken = pf_pushed;
    pf_want <= 1;
    pf_pq_addr <= line;
    pf_pq_part <= part;
    start = cycle;
    @(posedge clk);
    while (pf_pushed == taken && cycle < start + 200) @(posedge clk);
    check(pf_pushed == taken + 1, "prefetch never taken");
  endtask

  // Directed prefetch cases: queue room, the cap, sweeps, windows and parked requests
  task automatic prefetch_cases();
    int issued;
    int dropped;
    int start;
    logic [LINE_W-1:0] line;
    $display("tb_isl_slice_fe: prefetch queue, cap and drops");
    pf_alloc_on = 0;
    ms_free <= '1;

    // At the cap nothing issues and the queue fills to exactly its entries
    ms_pf_open <= PF_CAP;
    repeat (2) @(posedge clk);
    issued = pf_issued;
    for (int n = 0; n < P_PF_QUEUE; n++) push_prefetch(pool[n], n);
    repeat (3) @(posedge clk);
    check(!fe_pq_ready && pf_model.size() == P_PF_QUEUE, "prefetch queue not full at its size");
    repeat (30) @(posedge clk);
    check(pf_issued == issued, "prefetch issued at the cap");

    // One below the cap they issue one at a time, then all go
    ms_pf_open <= PF_CAP - 1;
    start = cycle;
    while (pf_model.size() > 0 && cycle < start + 200) @(posedge clk);
    repeat (6) @(posedge clk);
    check(pf_issued == issued + P_PF_QUEUE, $sformatf(
          "%0d of %0d queued prefetches issued below the cap", pf_issued - issued, P_PF_QUEUE));
    ms_pf_open <= 0;

    // A prefetch offered with a maintenance op is dropped
    dropped = pf_dropped;
    issued = pf_issued;
    mt_slice_busy <= 1;
    mt_op_valid <= 1;
    mt_op <= MNT_CLEAN;
    mt_set <= 1;
    mt_way <= 0;
    push_prefetch(pool[5]);
    repeat (20) @(posedge clk);
    check(pf_dropped == dropped + 1 && pf_issued == issued,
          "prefetch beside a maintenance op not dropped");

    // A prefetch in a gap of more than 7 cycles between two ops of a busy engine is dropped
    check(mt_pending == 0 && !mt_op_valid, "maintenance op still queued");
    push_prefetch(pool[8]);
    repeat (12) @(posedge clk);
    check(pf_dropped == dropped + 2 && pf_issued == issued,
          "prefetch in a long gap between maintenance ops not dropped");
    mt_op_valid <= 1;
    mt_op <= MNT_INVALIDATE;
    mt_set <= 2;
    mt_way <= 1;
    repeat (20) @(posedge clk);
    check(mt_pending == 0 && !mt_op_valid, "second maintenance op still queued");

    // A prefetch held at the cap is dropped from the cycle after busy rises
    ms_pf_open <= PF_CAP;
    mt_slice_busy <= 0;
    repeat (2) @(posedge clk);
    push_prefetch(pool[9]);
    repeat (4) @(posedge clk);
    check(pf_model.size() == 1 && pf_dropped == dropped + 2, "prefetch at the cap not kept");
    mt_slice_busy <= 1;
    repeat (4) @(posedge clk);
    check(pf_dropped == dropped + 3 && pf_issued == issued, "waiting prefetch not dropped under busy");

    // Once busy falls, prefetches issue again
    mt_slice_busy <= 0;
    ms_pf_open <= 0;
    repeat (2) @(posedge clk);
    push_prefetch(pool[8]);
    repeat (12) @(posedge clk);
    check(pf_dropped == dropped + 3 && pf_issued == issued + 1,
          "prefetch after maintenance busy not issued");
    dropped = pf_dropped;
    issued = pf_issued;

    // A prefetch during a window transition is dropped, and issues once the window is closed
    repeat (20) @(posedge clk);
    wc_win_state <= WIN_OPENING;
    repeat (2) @(posedge clk);
    push_prefetch(pool[6]);
    repeat (6) @(posedge clk);
    check(pf_dropped == dropped + 1 && pf_issued == issued,
          "prefetch during a window transition not dropped");
    wc_win_state <= '0;
    repeat (12) @(posedge clk);
    push_prefetch(pool[6]);
    repeat (12) @(posedge clk);
    check(pf_dropped == dropped + 1 && pf_issued == issued + 1,
          "prefetch after a window transition not issued");

    // A prefetch of a line with a parked request is dropped
    line = pool[7];
    busy[line] = 1;
    xb_rq_valid <= 1;
    xb_rq_core <= 0;
    xb_rq_op <= REQ_READ_UNIQUE;
    xb_rq_addr <= line;
    xb_rq_beat <= 0;
    xb_rq_txid <= txid_next[0];
    xb_rq_part <= 0;
    txid_next[0]++;
    core_out[0]++;
    repeat (20) @(posedge clk);
    push_prefetch(line);
    repeat (12) @(posedge clk);
    check(pf_dropped == dropped + 2 && pf_issued == issued + 1 && pf_parked_drops > 0,
          "prefetch behind a parked request not dropped");
    release_line(line);
    repeat (40) @(posedge clk);
    $display("tb_isl_slice_fe: prefetch cases done, %0d issued, %0d dropped", pf_issued,
             pf_dropped);
  endtask

  // Let the queue empty and check that every prefetch issued or was dropped
  task automatic start_drain_pf();
    int start;
    start = cycle;
    pf_alloc_on = 0;
    while (pf_model.size() > 0 && cycle < start + 2000) @(posedge clk);
    repeat (10) @(posedge clk);
    check(pf_model.size() == 0, $sformatf("%0d prefetches left in the queue", pf_model.size()));
    check(pf_pushed == pf_issued + pf_dropped, $sformatf(
          "%0d prefetches taken, %0d issued, %0d dropped", pf_pushed, pf_issued, pf_dropped));
    check(pf_issued > 0 && pf_sweep_drops > 0 && pf_parked_drops > 0,
          "prefetch issue or a drop reason not exercised");
    $display("tb_isl_slice_fe: %0d prefetches, %0d issued, %0d dropped in sweeps, %0d behind parks",
             pf_pushed, pf_issued, pf_sweep_drops, pf_parked_drops);
  endtask

  // Send one ReadShared and return the cycles until it is seen in P1
  task automatic gated_read(input logic [LINE_W-1:0] line, output int wait_cycles);
    int key;
    int start;
    key   = core_key(1, txid_next[1]);
    start = cycle;
    xb_rq_valid <= 1;
    xb_rq_core <= 1;
    xb_rq_op <= REQ_READ_SHARED;
    xb_rq_addr <= line;
    xb_rq_beat <= 0;
    xb_rq_txid <= txid_next[1];
    xb_rq_part <= 0;
    txid_next[1]++;
    core_out[1]++;
    @(posedge clk);
    while (!(ops.exists(key) && ops[key].flight) && cycle < start + 100) @(posedge clk);
    wait_cycles = cycle - start;
    while (ops.exists(key) && cycle < start + 200) @(posedge clk);
    check(!ops.exists(key), "read behind the MSHR gate never finished");
  endtask

  // Hold reads while every MSHR is in use
  task automatic mshr_gate();
    int open_wait;
    int held_wait;
    int due_wait;

    // An unheld read takes three cycles from its request to P1
    gated_read(pool[1], open_wait);

    // Every entry in use and none due: the read is held for the longest hold
    ms_free <= '0;
    repeat (4) @(posedge clk);
    gated_read(pool[2], held_wait);
    $display("tb_isl_slice_fe: read issued %0d cycles after its request with no MSHR free",
             held_wait);
    check(held_wait == open_wait + MS_HOLD_MAX, $sformatf(
          "read held %0d cycles by the MSHR gate, expected %0d", held_wait - open_wait, MS_HOLD_MAX
          ));

    // Every entry in use for longer than the due age: the gate counts them and lets it pass
    ms_free <= '1;
    @(posedge clk);
    ms_free <= '0;
    repeat (MS_DUE_AGE + 2) @(posedge clk);
    gated_read(pool[3], due_wait);
    check(due_wait == open_wait, $sformatf(
          "read held %0d cycles with every MSHR due", due_wait - open_wait));
    ms_free <= '1;
    repeat (8) @(posedge clk);
  endtask

  // Release a parked line around the park of one request
  task automatic wake_race(input int offset);
    int key;
    int start;
    key = core_key(0, txid_next[0]);
    busy[pool[0]] = 1;
    dir_line = pool[0];
    dir_offset = offset;
    dir_armed = 1;
    xb_rq_valid <= 1;
    xb_rq_core <= 0;
    xb_rq_op <= REQ_READ_SHARED;
    xb_rq_addr <= pool[0];
    xb_rq_beat <= 0;
    xb_rq_txid <= txid_next[0];
    xb_rq_part <= 0;
    txid_next[0]++;
    core_out[0]++;
    start = cycle;
    @(posedge clk);
    while (!ops.exists(key) && cycle < start + 20) @(posedge clk);
    check(ops.exists(key), $sformatf("release %0d cycles after lookup: request not taken", offset));
    while (ops.exists(key) && cycle < start + 60) @(posedge clk);
    check(!ops.exists(key), $sformatf(
          "release %0d cycles after lookup: request never finished", offset));
    $display("tb_isl_slice_fe: release %0d cycles after lookup, finished in %0d cycles", offset,
             cycle - start);
    busy.delete(pool[0]);
    repeat (8) @(posedge clk);
  endtask

  // Send two reads of one line back to back
  // The second read waits at the queue head for the set rule while the first is in P1 to P4, and
  // a head held by the set rule stays in the queue, so it must reach P1 as a new request.
  task automatic same_line_pair();
    int keys[2];
    int start;
    for (int k = 0; k < 2; k++) begin
      keys[k] = core_key(0, txid_next[0]);
      xb_rq_valid <= 1;
      xb_rq_core <= 0;
      xb_rq_op <= REQ_READ_SHARED;
      xb_rq_addr <= pool[4];
      xb_rq_beat <= 0;
      xb_rq_txid <= txid_next[0];
      xb_rq_part <= 0;
      txid_next[0]++;
      core_out[0]++;
      start = cycle;
      @(posedge clk);
      while (!ops.exists(keys[k]) && cycle < start + 20) @(posedge clk);
      check(ops.exists(keys[k]), $sformatf("read %0d of the line not taken", k));
    end
    start = cycle;
    while ((ops.exists(keys[0]) || ops.exists(keys[1])) && cycle < start + 100) @(posedge clk);
    check(!ops.exists(keys[0]) && !ops.exists(keys[1]), "reads of one line never finished");
    check(first_replay.exists(keys[1]) && !first_replay[keys[1]],
          "read held by the set rule reached P1 as a replay");
    repeat (8) @(posedge clk);
  endtask

  initial begin
    passes = 0;
    sa_hist = 0;
    sa_burst = 0;
    sa_hold_cycles = 0;
    sa_stash_issued = 0;
    pool_size = LINES;
    dir_armed = 0;
    dir_running = 0;
    dir_count = 0;
    dir_offset = 0;
    fails = 0;
    cycle = 0;
    seq = 0;
    init_seen = 0;
    core_reserved = 0;
    room_hog = 0;
    done_ops = 0;
    replays = 0;
    behind_parks = 0;
    parks = 0;
    mt_pending = 0;
    mt_wait = 0;
    mt_wait_max = 0;
    stash_tag_next = 0;
    exp_valid = 0;
    traffic_on = 0;
    draining = 0;
    resource_parks = 0;
    pf_random = 0;
    pf_alloc_on = 0;
    pf_free_on = 0;
    pf_stage = 0;
    pf_pushed = 0;
    pf_issued = 0;
    pf_dropped = 0;
    pf_sweep_drops = 0;
    pf_parked_drops = 0;
    hush_hist = 0;
    for (int r = 0; r < 8; r++) reason_parks[r] = 0;
    gt_prev  = '1;
    ms_prev  = '1;
    due_prev = '0;
    for (int m = 0; m < P_MSHRS; m++) ms_age[m] = 0;
    win_pulse_cycle = -100;
    win_parks = 0;
    wb_prev = '1;
    sn_prev = '1;
    for (int c = 0; c < P_CORES; c++) begin
      core_out[c]  = 0;
      txid_next[c] = 0;
    end
    for (int k = 1; k <= 4; k++) begin
      hist_valid[k] = 0;
      hist_set[k]   = 0;
      hist_stash[k] = 0;
      stage[k]      = '{default: 0};
    end
    for (int l = 0; l < LINES; l++) begin
      pool[l] = {$urandom, $urandom};
      pool[l][SET_W-1:0] = $urandom_range(7);
    end
    clear_inputs();

    // Reset
    $display("tb_isl_slice_fe: reset");
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;

    // Walk
    $display("tb_isl_slice_fe: tag walk of %0d sets", P_SETS);
    wait (init_seen == P_SETS);
    $display("tb_isl_slice_fe: walk done at cycle %0d", cycle);

    // Directed wake races
    for (int d = 0; d < 8; d++) wake_race(d);
    $display("tb_isl_slice_fe: wake races done, %0d parks, %0d replays", parks, replays);
    mshr_gate();
    same_line_pair();
    prefetch_cases();
    pf_random = 1;
    pf_alloc_on = 1;
    pf_free_on = 1;
    traffic_on = 1;
    mt_wait_max = 0;
    mt_wait = 0;

    // Random traffic with line parks only
    repeat (CYCLES / 2) @(posedge clk);
    $display("tb_isl_slice_fe: %0d ops done, %0d parks, %0d replays, %0d queued behind", done_ops,
             parks, replays, behind_parks);

    // Random traffic on three hot lines
    pool_size = 3;
    repeat (CYCLES / 4) @(posedge clk);
    pool_size = LINES;
    $display("tb_isl_slice_fe: %0d ops done, %0d parks, %0d replays, %0d queued behind", done_ops,
             parks, replays, behind_parks);

    // Random traffic with resource parks
    resource_parks = 1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("tb_isl_slice_fe: %0d ops done, %0d parks, %0d replays, %0d queued behind", done_ops,
             parks, replays, behind_parks);

    // Drain
    traffic_on = 0;
    pf_random  = 0;
    draining   = 1;
    $display("tb_isl_slice_fe: draining %0d ops", ops.num());
    for (int d = 0; d < DRAIN_CYCLES && (ops.num() > 0 || xb_rq_valid || st_sw_valid); d++) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check(ops.num() == 0, $sformatf("%0d ops never finished", ops.num()));
    start_drain_pf();
    check(!ms_in_valid && !sn_cp_valid && !wb_wd_valid && !dc_sc_valid,
          "completion never accepted");
    check(mt_pending == 0, "maintenance op never issued");
    check(replays > 0 && behind_parks > 0, "no replay or queued-behind park exercised");
    check(win_parks > 0, "no window park exercised");
    check(sa_hold_cycles > 0 && sa_stash_issued > 0, "stash hold or stash issue not exercised");
    $display("tb_isl_slice_fe: stash issue held in %0d cycles, %0d stash ops issued",
             sa_hold_cycles, sa_stash_issued);
    $display("tb_isl_slice_fe: parks by reason %0d %0d %0d %0d %0d %0d %0d %0d", reason_parks[0],
             reason_parks[1], reason_parks[2], reason_parks[3], reason_parks[4], reason_parks[5],
             reason_parks[6], reason_parks[7]);
    $display("tb_isl_slice_fe: longest maintenance wait %0d cycles", mt_wait_max);
    if (fails == 0) $display("TEST PASSED");
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "tb_isl_slice_fe failed");
    $finish;
  end

endmodule
