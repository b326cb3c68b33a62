// Tag pipeline unit test

module tb_isl_tag_pipe;

  parameter P_CORES = 4;
  parameter P_SLICES = 1;
  parameter P_SETS = 16;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 4;
  parameter P_WATS = 4;
  parameter P_SNPS = 4;
  parameter P_WAITS = 4;
  parameter P_GRANTS = 8;
  parameter P_PA = 20;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  // Op and unit-side signals
  logic clk;
  logic rst_n;
  logic fe_op_valid_p1;
  logic [OPK_W-1:0] fe_op_kind_p1;
  logic [WAIT_W-1:0] fe_op_slot_p1;
  logic [LINE_W-1:0] fe_op_addr_p1;
  logic [CORE_W-1:0] fe_op_core_p1;
  logic [REQ_OP_W-1:0] fe_op_req_p1;
  logic fe_op_beat_p1;
  logic [TXID_W-1:0] fe_op_txid_p1;
  logic [PART_W-1:0] fe_op_part_p1;
  logic fe_op_pin_p1;
  logic [STASH_TAG_W-1:0] fe_op_stag_p1;
  logic [LINE_BYTES-1:0] fe_op_mask_p1;
  logic [LINE_BITS-1:0] fe_op_data_p1;
  logic [1:0] fe_op_poison_p1;
  logic [P_CORES-1:0] fe_op_tgt_p1;
  logic [GNT_W-1:0] fe_op_grant_p1;
  logic fe_op_dirty_p1;
  logic fe_op_err_p1;
  logic fe_op_sack_p1;
  logic [SNP_OP_W-1:0] fe_op_snp_p1;
  logic fe_op_hasdata_p1;
  logic [P_GRANTS-1:0] fe_op_gdrop_p1;

  logic tp_pk_valid;
  logic [WAIT_W-1:0] tp_pk_slot;
  logic [PK_W-1:0] tp_pk_reason;
  logic tp_pk_wake;
  logic tp_dn_valid;
  logic [WAIT_W-1:0] tp_dn_slot;
  logic tp_rel_valid;
  logic [LINE_W-1:0] tp_rel_addr;
  logic [1:0] tp_rs_unresv;
  logic [P_GRANTS-1:0] tp_gt_free;
  logic tp_mt_done;
  logic [SET_W-1:0] tp_mt_set;
  logic tp_mt_scan;
  logic [P_WAYS-1:0] tp_mt_ways;
  logic tp_mt_retry;
  logic tp_mt_err;
  logic [LINE_W-1:0] tp_lk_addr_p1;
  logic [MNT_OP_W-1:0] fe_op_mnt_p1;
  logic [WAY_W-1:0] fe_op_way_p1;
  logic fe_op_range_p1;
  logic [PAGE_W-1:0] fe_op_base_p1;
  logic [PAGE_W-1:0] fe_op_limit_p1;

  logic ms_lk_hit_p2;
  logic [MSHR_W-1:0] ms_lk_idx_p2;
  logic ms_lk_ib_hit_p2;
  logic [P_WAYS-1:0] ms_lk_wmask_p2;
  logic fe_op_pf_p1;
  logic ms_lk_ib_pf_p2;
  logic [P_MSHRS-1:0] ms_pf;
  logic [P_MSHRS-1:0] ms_pf_tgt;
  logic [P_MSHRS-1:0] ms_cancel;
  logic [PARTS-1:0] bw_hold;
  logic tp_ms_cancel_valid;
  logic [MSHR_W-1:0] tp_ms_cancel_idx;
  logic [LINE_W-1:0] tp_ms_cancel_addr;
  logic tp_pf_drop;
  logic [PFD_W-1:0] tp_pf_drop_reason;
  logic tp_pf_late;
  logic pf_drop;
  logic [PFD_W-1:0] pf_reason;
  logic sn_lk_hit_p2;
  logic [P_WAYS-1:0] sn_lk_wmask_p2;
  logic wb_lk_block_p2;
  logic [P_WAYS-1:0] wb_lk_wmask_p2;
  logic [P_MSHRS-1:0] ms_mergeable;
  logic [P_MSHRS*GNT_W-1:0] ms_class;
  logic ms_rel_valid;
  logic [LINE_W-1:0] ms_rel_addr;
  logic sn_rel_valid;
  logic [LINE_W-1:0] sn_rel_addr;
  logic [P_MSHRS-1:0] ms_free;
  logic [P_SNPS-1:0] sn_free;
  logic [P_WBS-1:0] wb_free;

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
  logic [STASH_TAG_W-1:0] tp_ms_alloc_stag;
  logic [LINE_BITS-1:0] tp_ms_alloc_data;
  logic [LINE_BYTES-1:0] tp_ms_alloc_mask;
  logic tp_ms_merge_valid;
  logic [MSHR_W-1:0] tp_ms_merge_idx;
  logic [CORE_W-1:0] tp_ms_merge_core;
  logic [TXID_W-1:0] tp_ms_merge_txid;
  logic [GRANT_W-1:0] tp_ms_merge_gidx;
  logic tp_sn_alloc_valid;
  logic [SNP_W-1:0] tp_sn_alloc_idx;
  logic [SNP_OP_W-1:0] tp_sn_alloc_op;
  logic [P_CORES-1:0] tp_sn_alloc_tgt;
  logic [LINE_W-1:0] tp_sn_alloc_addr;
  logic [WAY_W-1:0] tp_sn_alloc_way;
  logic tp_sn_alloc_victim;
  logic tp_sn_alloc_wb_valid;
  logic [WB_W-1:0] tp_sn_alloc_wb_idx;
  logic tp_sn_alloc_stash;
  logic [STASH_TAG_W-1:0] tp_sn_alloc_stag;
  logic tp_wb_alloc_valid;
  logic [WB_W-1:0] tp_wb_alloc_idx;
  logic [WBK_W-1:0] tp_wb_alloc_kind;
  logic [LINE_W-1:0] tp_wb_alloc_addr;
  logic [WAY_W-1:0] tp_wb_alloc_way;
  logic [CORE_W-1:0] tp_wb_alloc_core;
  logic tp_wb_alloc_need_data;
  logic tp_wb_alloc_need_snoop;
  logic tp_dc_valid;
  logic [DC_OP_W-1:0] tp_dc_op;
  logic [SET_W-1:0] tp_dc_set;
  logic [WAY_W-1:0] tp_dc_way;
  logic [LINE_W-1:0] tp_dc_addr;
  logic [LINE_BITS-1:0] tp_dc_wdata;
  logic [1:0] tp_dc_wpoison;
  logic [LINE_BYTES-1:0] tp_dc_wmask;
  logic [WB_W-1:0] tp_dc_wb_idx;
  logic [CORE_W-1:0] tp_dc_core;
  logic [TXID_W-1:0] tp_dc_txid;
  logic [GNT_W-1:0] tp_dc_grant;
  logic [HOME_LOCAL_W-1:0] tp_dc_home;
  logic tp_dc_beat;
  logic tp_rs_valid;
  logic [CORE_W-1:0] tp_rs_core;
  logic [RSP_OP_W-1:0] tp_rs_op;
  logic [TXID_W-1:0] tp_rs_txid;
  logic [GNT_W-1:0] tp_rs_grant;
  logic [HOME_LOCAL_W-1:0] tp_rs_home;
  logic tp_sa_valid;
  logic [STASH_TAG_W-1:0] tp_sa_tag;
  logic tp_sa_err;
  logic [LINE_W-1:0] tp_sa_addr;
  logic sn_sa_valid;
  logic sn_sa_ready;
  logic [STASH_TAG_W-1:0] sn_sa_tag;
  logic [LINE_W-1:0] sn_sa_addr;
  logic [P_CORES-1:0] xb_sr_valid;
  logic [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  logic [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  logic [GEN_W-1:0] cf_gen;
  logic [PARTS*P_WAYS-1:0] cf_masks;
  logic [P_WAYS-1:0] cf_pinned;
  logic [WINDOWS*PAGE_W-1:0] cf_win_base;
  logic [WINDOWS*PAGE_W-1:0] cf_win_limit;
  logic [WINDOWS-1:0] cf_win_en;
  logic [GEN_W-1:0] tp_gen;
  logic [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  logic [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  logic [WINDOWS-1:0] tp_act_win_en;
  logic [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  logic [WINDOWS-1:0] wc_win_recalled;
  logic wc_win_wake;
  logic tp_err_valid;
  logic [2:0] tp_err_kind;
  logic [LINE_W-1:0] tp_err_addr;
  logic [15:0] tp_err_info;
  logic [PARTS-1:0] tp_occ_inc;
  logic [PARTS-1:0] tp_occ_dec;

  isl_tag_pipe #(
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
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_op_valid_p1        (fe_op_valid_p1),
      .fe_op_kind_p1         (fe_op_kind_p1),
      .fe_op_slot_p1         (fe_op_slot_p1),
      .fe_op_replay_p1       (1'b0),
      .fe_op_addr_p1         (fe_op_addr_p1),
      .fe_op_core_p1         (fe_op_core_p1),
      .fe_op_req_p1          (fe_op_req_p1),
      .fe_op_beat_p1         (fe_op_beat_p1),
      .fe_op_txid_p1         (fe_op_txid_p1),
      .fe_op_part_p1         (fe_op_part_p1),
      .fe_op_pin_p1          (fe_op_pin_p1),
      .fe_op_stag_p1         (fe_op_stag_p1),
      .fe_op_mask_p1         (fe_op_mask_p1),
      .fe_op_data_p1         (fe_op_data_p1),
      .fe_op_poison_p1       (fe_op_poison_p1),
      .fe_op_tgt_p1          (fe_op_tgt_p1),
      .fe_op_grant_p1        (fe_op_grant_p1),
      .fe_op_dirty_p1        (fe_op_dirty_p1),
      .fe_op_err_p1          (fe_op_err_p1),
      .fe_op_sack_p1         (fe_op_sack_p1),
      .fe_op_snp_p1          (fe_op_snp_p1),
      .fe_op_hasdata_p1      (fe_op_hasdata_p1),
      .fe_op_gdrop_p1        (fe_op_gdrop_p1),
      .fe_op_mnt_p1          (fe_op_mnt_p1),
      .fe_op_way_p1          (fe_op_way_p1),
      .fe_op_range_p1        (fe_op_range_p1),
      .fe_op_base_p1         (fe_op_base_p1),
      .fe_op_limit_p1        (fe_op_limit_p1),
      .fe_op_pf_p1           (fe_op_pf_p1),
      .tp_pk_valid           (tp_pk_valid),
      .tp_pk_slot            (tp_pk_slot),
      .tp_pk_reason          (tp_pk_reason),
      .tp_pk_wake            (tp_pk_wake),
      .tp_dn_valid           (tp_dn_valid),
      .tp_dn_slot            (tp_dn_slot),
      .tp_rel_valid          (tp_rel_valid),
      .tp_rel_addr           (tp_rel_addr),
      .tp_rs_unresv          (tp_rs_unresv),
      .tp_gt_free            (tp_gt_free),
      .tp_mt_done            (tp_mt_done),
      .tp_mt_set             (tp_mt_set),
      .tp_mt_scan            (tp_mt_scan),
      .tp_mt_ways            (tp_mt_ways),
      .tp_mt_retry           (tp_mt_retry),
      .tp_mt_err             (tp_mt_err),
      .tp_lk_addr_p1         (tp_lk_addr_p1),
      .ms_lk_hit_p2          (ms_lk_hit_p2),
      .ms_lk_idx_p2          (ms_lk_idx_p2),
      .ms_lk_ib_hit_p2       (ms_lk_ib_hit_p2),
      .ms_lk_wmask_p2        (ms_lk_wmask_p2),
      .ms_lk_ib_pf_p2        (ms_lk_ib_pf_p2),
      .ms_pf                 (ms_pf),
      .ms_pf_tgt             (ms_pf_tgt),
      .ms_cancel             (ms_cancel),
      .sn_lk_hit_p2          (sn_lk_hit_p2),
      .sn_lk_wmask_p2        (sn_lk_wmask_p2),
      .wb_lk_block_p2        (wb_lk_block_p2),
      .wb_lk_fwd_p2          (1'b0),
      .wb_lk_wmask_p2        (wb_lk_wmask_p2),
      .ms_mergeable          (ms_mergeable),
      .ms_class              (ms_class),
      .ms_rel_valid          (ms_rel_valid),
      .ms_rel_addr           (ms_rel_addr),
      .sn_rel_valid          (sn_rel_valid),
      .sn_rel_addr           (sn_rel_addr),
      .wb_rel_valid          (1'b0),
      .wb_rel_addr           ({LINE_W{1'b0}}),
      .wat_rel_valid         (1'b0),
      .wat_rel_addr          ({LINE_W{1'b0}}),
      .ms_free               (ms_free),
      .sn_free               (sn_free),
      .wb_free               (wb_free),
      .tp_ms_alloc_valid     (tp_ms_alloc_valid),
      .tp_ms_alloc_idx       (tp_ms_alloc_idx),
      .tp_ms_alloc_addr      (tp_ms_alloc_addr),
      .tp_ms_alloc_way       (tp_ms_alloc_way),
      .tp_ms_alloc_kind      (tp_ms_alloc_kind),
      .tp_ms_alloc_core      (tp_ms_alloc_core),
      .tp_ms_alloc_txid      (tp_ms_alloc_txid),
      .tp_ms_alloc_beat      (tp_ms_alloc_beat),
      .tp_ms_alloc_grant     (tp_ms_alloc_grant),
      .tp_ms_alloc_gidx      (tp_ms_alloc_gidx),
      .tp_ms_alloc_part      (tp_ms_alloc_part),
      .tp_ms_alloc_stag      (tp_ms_alloc_stag),
      .tp_ms_alloc_data      (tp_ms_alloc_data),
      .tp_ms_alloc_mask      (tp_ms_alloc_mask),
      .tp_ms_merge_valid     (tp_ms_merge_valid),
      .tp_ms_merge_idx       (tp_ms_merge_idx),
      .tp_ms_merge_core      (tp_ms_merge_core),
      .tp_ms_merge_txid      (tp_ms_merge_txid),
      .tp_ms_merge_gidx      (tp_ms_merge_gidx),
      .tp_sn_alloc_valid     (tp_sn_alloc_valid),
      .tp_sn_alloc_idx       (tp_sn_alloc_idx),
      .tp_sn_alloc_op        (tp_sn_alloc_op),
      .tp_sn_alloc_tgt       (tp_sn_alloc_tgt),
      .tp_sn_alloc_addr      (tp_sn_alloc_addr),
      .tp_sn_alloc_way       (tp_sn_alloc_way),
      .tp_sn_alloc_victim    (tp_sn_alloc_victim),
      .tp_sn_alloc_wb_valid  (tp_sn_alloc_wb_valid),
      .tp_sn_alloc_wb_idx    (tp_sn_alloc_wb_idx),
      .tp_sn_alloc_stash     (tp_sn_alloc_stash),
      .tp_sn_alloc_stag      (tp_sn_alloc_stag),
      .tp_wb_alloc_valid     (tp_wb_alloc_valid),
      .tp_wb_alloc_idx       (tp_wb_alloc_idx),
      .tp_wb_alloc_kind      (tp_wb_alloc_kind),
      .tp_wb_alloc_addr      (tp_wb_alloc_addr),
      .tp_wb_alloc_way       (tp_wb_alloc_way),
      .tp_wb_alloc_core      (tp_wb_alloc_core),
      .tp_wb_alloc_need_data (tp_wb_alloc_need_data),
      .tp_wb_alloc_need_snoop(tp_wb_alloc_need_snoop),
      .tp_dc_valid           (tp_dc_valid),
      .tp_dc_op              (tp_dc_op),
      .tp_dc_set             (tp_dc_set),
      .tp_dc_way             (tp_dc_way),
      .tp_dc_addr            (tp_dc_addr),
      .tp_dc_wdata           (tp_dc_wdata),
      .tp_dc_wpoison         (tp_dc_wpoison),
      .tp_dc_wmask           (tp_dc_wmask),
      .tp_dc_wb_idx          (tp_dc_wb_idx),
      .tp_dc_core            (tp_dc_core),
      .tp_dc_txid            (tp_dc_txid),
      .tp_dc_grant           (tp_dc_grant),
      .tp_dc_home            (tp_dc_home),
      .tp_dc_beat            (tp_dc_beat),
      .tp_rs_valid           (tp_rs_valid),
      .tp_rs_core            (tp_rs_core),
      .tp_rs_op              (tp_rs_op),
      .tp_rs_txid            (tp_rs_txid),
      .tp_rs_grant           (tp_rs_grant),
      .tp_rs_home            (tp_rs_home),
      .tp_sa_valid           (tp_sa_valid),
      .tp_sa_tag             (tp_sa_tag),
      .tp_sa_addr            (tp_sa_addr),
      .tp_sa_err             (tp_sa_err),
      .sn_sa_valid           (sn_sa_valid),
      .sn_sa_ready           (sn_sa_ready),
      .sn_sa_tag             (sn_sa_tag),
      .sn_sa_addr            (sn_sa_addr),
      .xb_sr_valid           (xb_sr_valid),
      .xb_sr_op              (xb_sr_op),
      .xb_sr_home            (xb_sr_home),
      .cf_gen                (cf_gen),
      .cf_masks              (cf_masks),
      .cf_pinned             (cf_pinned),
      .cf_win_base           (cf_win_base),
      .cf_win_limit          (cf_win_limit),
      .cf_win_en             (cf_win_en),
      .tp_gen                (tp_gen),
      .tp_act_win_base       (tp_act_win_base),
      .tp_act_win_limit      (tp_act_win_limit),
      .tp_act_win_en         (tp_act_win_en),
      .wc_win_state          (wc_win_state),
      .wc_win_recalled       (wc_win_recalled),
      .wc_win_wake           (wc_win_wake),
      .tp_err_valid          (tp_err_valid),
      .tp_err_kind           (tp_err_kind),
      .tp_err_addr           (tp_err_addr),
      .tp_err_info           (tp_err_info),
      .tp_occ_inc            (tp_occ_inc),
      .tp_occ_dec            (tp_occ_dec),
      .bw_hold               (bw_hold),
      .tp_ms_cancel_valid    (tp_ms_cancel_valid),
      .tp_ms_cancel_idx      (tp_ms_cancel_idx),
      .tp_ms_cancel_addr     (tp_ms_cancel_addr),
      .tp_pf_drop            (tp_pf_drop),
      .tp_pf_drop_reason     (tp_pf_drop_reason),
      .tp_pf_late            (tp_pf_late)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int passed;
  int failed;

  task automatic chk(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // Unit models: entries leave the free vectors when allocated and return when the test frees them
  // The models ignore the first edges, where a random start can show an allocation before the
  // reset has reached the pipeline registers.
  always @(posedge clk) begin
    if (rst_n) begin
      if (tp_ms_alloc_valid) ms_seen.push_back(tp_ms_alloc_idx);
      if (tp_ms_alloc_valid) ms_free[tp_ms_alloc_idx] <= 1'b0;
      if (tp_sn_alloc_valid) sn_free[tp_sn_alloc_idx] <= 1'b0;
      if (tp_wb_alloc_valid) wb_free[tp_wb_alloc_idx] <= 1'b0;
    end
  end

  // Everything one op did at P5
  typedef struct {
    bit pf_drop;
    int pf_reason;
    bit cancel;
    int cancel_idx;
    logic [LINE_W-1:0] cancel_addr;
    bit late;
    bit pk;
    int pk_reason;
    bit wake;
    bit dn;
    int unresv;
    bit ms;
    int ms_idx;
    int ms_way;
    int ms_kind;
    int ms_grant;
    int ms_gidx;
    bit merge;
    int merge_idx;
    int merge_gidx;
    bit sn;
    int sn_idx;
    int sn_op;
    int sn_tgt;
    int sn_addr;
    int sn_way;
    bit sn_victim;
    bit sn_wb_valid;
    bit sn_stash;
    int sn_stag;
    bit wb;
    int wb_idx;
    int wb_kind;
    int wb_addr;
    int wb_way;
    bit wb_need_data;
    bit wb_need_snoop;
    bit dc;
    int dc_op;
    int dc_way;
    int dc_addr;
    int dc_grant;
    int dc_home;
    bit rs;
    int rs_op;
    int rs_grant;
    int rs_home;
    bit sa;
    bit sa_err;
    int sa_tag;
    logic [LINE_W-1:0] sa_addr;
    bit sa_ready;
    int occ_inc;
    int occ_dec;
    bit rel;
    bit err;
    int err_kind;
    int err_info;
    bit mt;
    int mt_set;
    bit mt_scan;
    int mt_ways;
    bit mt_retry;
    bit mt_err;
    int gt_free_p4;
  } result_t;

  result_t r;
  int rel_stage;
  logic [LINE_W-1:0] rel_line;
  int sn_rel_stage;
  int ack_stage;
  int drop_stage;
  int wake_stage;
  int ms_seen[$];
  int ack_core;
  int ack_idx;

  // Error events as the pipeline reports them
  typedef struct {
    int kind;
    logic [15:0] info;
    longint cycle;
  } err_event_t;

  err_event_t err_log[$];
  longint cycle_count;
  int gfree;
  localparam int PROTO_SET = 13;
  localparam int FILL_SET = 12;
  localparam int HIT_SET = 2;
  int fill_way;
  int fill_gidx;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst_n && tp_err_valid) err_log.push_back('{tp_err_kind, tp_err_info, cycle_count});
  end

  // Expected ERR_PROTO_INFO: core, SRSP op, WDAT, SRSP, then the home tag without its slice
  function automatic logic [15:0] proto_info(input int core, input int op, input bit wdat,
                                             input int kind, input int index);
    return {3'(core), 3'(op), wdat, !wdat, 2'(kind), 6'(index)};
  endfunction

  function automatic [LINE_W-1:0] line(input int tag, input int set);
    line = (tag << SET_W) | set;
  endfunction

  // Issue one op and gather its P5 outputs
  task automatic run_op(input int kind, input int addr, input int core = 0, input int req = 0,
                        input int tgt = 0, input int grant = 0, input int part = 0,
                        input bit pin = 0, input bit full = 1, input int snp = 0,
                        input bit hasdata = 0, input bit dirty = 0, input bit err = 0,
                        input bit sack = 0, input int gdrop = 0, input int slot = 1,
                        input bit beat = 1, input int mnt = 0, input int mway = 0,
                        input bit scan = 0, input int base = 0, input int limit = 0);
    bit err_seen;
    int err_kind;
    int err_info;
    @(negedge clk);
    fe_op_valid_p1 = 1'b1;
    fe_op_kind_p1 = kind;
    fe_op_slot_p1 = slot;
    fe_op_addr_p1 = addr;
    fe_op_core_p1 = core;
    fe_op_req_p1 = req;
    fe_op_beat_p1 = beat;
    fe_op_txid_p1 = 4'd9;
    fe_op_part_p1 = part;
    fe_op_pin_p1 = pin;
    fe_op_stag_p1 = 6'd33;
    fe_op_mask_p1 = full ? '1 : 64'h00ff;
    fe_op_data_p1 = {16{32'hcafe0000 | addr}};
    fe_op_poison_p1 = 2'b00;
    fe_op_tgt_p1 = tgt;
    fe_op_grant_p1 = grant;
    fe_op_dirty_p1 = dirty;
    fe_op_err_p1 = err;
    fe_op_sack_p1 = sack;
    fe_op_snp_p1 = snp;
    fe_op_hasdata_p1 = hasdata;
    fe_op_gdrop_p1 = gdrop;
    fe_op_mnt_p1 = mnt;
    fe_op_way_p1 = mway;
    fe_op_range_p1 = scan;
    fe_op_base_p1 = base;
    fe_op_limit_p1 = limit;
    err_seen = 0;
    err_kind = 0;

    // Send a CompAck in P1, so the grant table frees its entry while the op is in P2
    if (ack_stage == 1) begin
      xb_sr_valid[ack_core] = 1'b1;
      xb_sr_op[ack_core*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
      xb_sr_home[ack_core*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'(ack_idx)};
    end
    for (int stage = 2; stage <= 5; stage++) begin
      @(negedge clk);
      fe_op_valid_p1 = 1'b0;
      sn_rel_valid = (sn_rel_stage == stage);
      sn_rel_addr = addr;
      xb_sr_valid = '0;
      if (ack_stage == stage) begin
        xb_sr_valid[ack_core] = 1'b1;
        xb_sr_op[ack_core*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
        xb_sr_home[ack_core*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'(ack_idx)};
      end
      if (tp_err_valid) begin
        err_seen = 1;
        err_kind = tp_err_kind;
        err_info = tp_err_info;
      end
      if (drop_stage == stage) ms_mergeable = '0;
      wc_win_wake = (wake_stage == stage);
      if (stage == 4) r.gt_free_p4 = int'(tp_gt_free);
    end
    #1;
    r.pk = tp_pk_valid;
    r.pk_reason = tp_pk_reason;
    r.wake = tp_pk_wake;
    r.dn = tp_dn_valid;
    r.unresv = tp_rs_unresv;
    r.ms = tp_ms_alloc_valid;
    r.ms_idx = tp_ms_alloc_idx;
    r.ms_way = tp_ms_alloc_way;
    r.ms_kind = tp_ms_alloc_kind;
    r.ms_grant = tp_ms_alloc_grant;
    r.ms_gidx = tp_ms_alloc_gidx;
    r.merge = tp_ms_merge_valid;
    r.merge_idx = tp_ms_merge_idx;
    r.merge_gidx = tp_ms_merge_gidx;
    r.sn = tp_sn_alloc_valid;
    r.sn_idx = tp_sn_alloc_idx;
    r.sn_op = tp_sn_alloc_op;
    r.sn_tgt = tp_sn_alloc_tgt;
    r.sn_addr = tp_sn_alloc_addr;
    r.sn_way = tp_sn_alloc_way;
    r.sn_victim = tp_sn_alloc_victim;
    r.sn_wb_valid = tp_sn_alloc_wb_valid;
    r.sn_stash = tp_sn_alloc_stash;
    r.sn_stag = tp_sn_alloc_stag;
    r.wb = tp_wb_alloc_valid;
    r.wb_idx = tp_wb_alloc_idx;
    r.wb_kind = tp_wb_alloc_kind;
    r.wb_addr = tp_wb_alloc_addr;
    r.wb_way = tp_wb_alloc_way;
    r.wb_need_data = tp_wb_alloc_need_data;
    r.wb_need_snoop = tp_wb_alloc_need_snoop;
    r.dc = tp_dc_valid;
    r.dc_op = tp_dc_op;
    r.dc_way = tp_dc_way;
    r.dc_addr = tp_dc_addr;
    r.dc_grant = tp_dc_grant;
    r.dc_home = tp_dc_home;
    r.rs = tp_rs_valid;
    r.rs_op = tp_rs_op;
    r.rs_grant = tp_rs_grant;
    r.rs_home = tp_rs_home;
    r.sa = tp_sa_valid;
    r.sa_err = tp_sa_err;
    r.sa_tag = tp_sa_tag;
    r.sa_addr = tp_sa_addr;
    r.sa_ready = sn_sa_ready;
    r.occ_inc = tp_occ_inc;
    r.occ_dec = tp_occ_dec;
    r.rel = tp_rel_valid;
    r.err = err_seen;
    r.err_kind = err_kind;
    r.err_info = err_info;
    r.mt = tp_mt_done;
    r.mt_set = tp_mt_set;
    r.mt_scan = tp_mt_scan;
    r.mt_ways = tp_mt_ways;
    r.mt_retry = tp_mt_retry;
    r.mt_err = tp_mt_err;
    r.pf_drop = tp_pf_drop;
    r.pf_reason = tp_pf_drop_reason;
    r.cancel = tp_ms_cancel_valid;
    r.cancel_idx = tp_ms_cancel_idx;
    r.cancel_addr = tp_ms_cancel_addr;
    r.late = tp_pf_late;
    sn_rel_valid = 1'b0;
    wc_win_wake = 1'b0;
    xb_sr_valid = '0;

    // Let the P5 writes land before the caller looks at tables
    @(negedge clk);
  endtask

  // Send one CompAck on a core lane
  task automatic compack(input int core, input int gidx);
    @(negedge clk);
    xb_sr_valid[core] = 1'b1;
    xb_sr_op[core*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
    xb_sr_home[core*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'(gidx)};
    @(negedge clk);
    xb_sr_valid[core] = 1'b0;

    // The grant table frees the entry one cycle after the lane
    @(negedge clk);
  endtask

  // Check that an op finished quietly apart from what the caller checks
  task automatic expect_done(input string what);
    chk(r.dn && !r.pk, {what, ": done"});
  endtask

  task automatic expect_park(input string what, input int reason);
    chk(r.pk && !r.dn && r.pk_reason == reason, $sformatf(
        "%s: park reason %0d (pk %0b dn %0b reason %0d)", what, reason, r.pk, r.dn, r.pk_reason));
    chk(!r.ms && !r.merge && !r.wb && !r.dc && !r.rs && !r.sa, {what, ": parked op quiet"});
  endtask

  // Scan one set, then check that the scan changed nothing
  task automatic scan_op(input int mnt, input int set, input int base, input int limit);
    run_op(.kind(OPK_MAINT), .addr(set), .mnt(mnt), .scan(1), .base(base), .limit(limit));
    chk(r.mt && r.mt_scan && r.mt_set == set && !r.mt_retry && !r.mt_err && !r.pk && !r.dn,
        $sformatf("scan %0d of set %0d: one completion", mnt, set));
    chk(!r.wb && !r.sn && !r.dc && !r.ms && !r.rs && (mnt == MNT_WIN_SWEEP || !r.rel), $sformatf(
        "scan %0d of set %0d: no entry taken", mnt, set));
  endtask

  // Act on one way, by default over every page
  task automatic act_op(input int mnt, input int set, input int way, input int base = 0,
                        input int limit = (1 << PAGE_W) - 1);
    run_op(.kind(OPK_MAINT), .addr(set), .mnt(mnt), .mway(way), .base(base), .limit(limit));
    chk(r.mt && !r.mt_scan && r.mt_set == set && r.mt_ways == 0 && !r.pk && !r.dn, $sformatf(
        "action %0d on set %0d way %0d: one completion", mnt, set, way));
    chk(!r.ms && !r.merge && !r.rs && !r.sa, "action: no requester answered");
  endtask

  // Issue a prefetch op and note its drop
  task automatic run_pf(input int addr, input int part = 0);
    fe_op_pf_p1 = 1'b1;
    run_op(.kind(OPK_CORE), .addr(addr), .req(REQ_READ_SHARED), .part(part), .beat(0));
    pf_drop = r.pf_drop;
    pf_reason = r.pf_reason;
    fe_op_pf_p1 = 1'b0;
    chk(!r.pk && !r.dn && r.unresv == 0 && !r.rs && !r.sa && !r.merge && !r.sn,
        "prefetch parked, finished a slot or answered");
  endtask

  task automatic expect_pf_drop(input string what, input int reason);
    chk(pf_drop && pf_reason == reason && !r.ms && !r.wb, $sformatf(
        "%s: prefetch dropped for reason %0d (drop %0b reason %0d ms %0b)", what, reason, pf_drop,
        pf_reason, r.ms));
  endtask

  // Send the CompAck of every grant entry still held
  task automatic free_grants();
    logic [P_GRANTS-1:0] held;
    held = ~tp_gt_free;
    for (int g = 0; g < P_GRANTS; g++)
      if (held[g]) compack(int'(dut.tp_gt_core[g*CORE_W+:CORE_W]), g);
  endtask

  // Prefetch op: allocation, each drop reason, stashes over its fill and late reads
  task automatic prefetch_cases();
    int idx;
    logic [LINE_W-1:0] pf_line;
    $display("tb_isl_tag_pipe: prefetch op");
    free_grants();
    ms_free = '1;
    wb_free = '1;
    sn_free = '1;

    // A clean miss opens a prefetch MSHR of class S from beat 0
    pf_line = line(40, 13);
    run_pf(pf_line, 2);
    chk(!pf_drop && r.ms && r.ms_kind == MSK_PF && r.ms_grant == GNT_S && r.occ_dec == 0,
        "prefetch miss opens a prefetch MSHR");
    idx = r.ms_idx;
    ms_free = '1;

    // Its pending way is busy, and once installed without holders the line hits
    run_pf(pf_line, 2);
    expect_pf_drop("prefetch of a pending line", PFD_BUSY);
    run_op(.kind(OPK_INSTALL), .addr(pf_line), .grant(GNT_S), .part(2));
    run_pf(pf_line, 2);
    expect_pf_drop("prefetch hit", PFD_HIT);

    // An open fill, a writeback entry or a held partition drops it
    ms_lk_hit_p2 = 1'b1;
    run_pf(line(41, 13));
    expect_pf_drop("prefetch of a line with an MSHR", PFD_BUSY);
    ms_lk_hit_p2 = 1'b0;
    bw_hold = 8'h04;
    run_pf(line(41, 13), 2);
    expect_pf_drop("prefetch of a held partition", PFD_HELD);
    run_pf(line(41, 13), 4);
    chk(!pf_drop && r.ms, "prefetch of another partition not held");
    ms_free = '1;
    run_op(.kind(OPK_INSTALL), .addr(line(41, 13)), .grant(GNT_S), .part(4));
    bw_hold = '0;

    // No free MSHR drops it instead of parking it
    ms_free = '0;
    run_pf(line(42, 13));
    expect_pf_drop("prefetch with no MSHR", PFD_MSHR);
    ms_free = '1;

    // A window in any state but CLOSED drops it
    @(negedge clk);
    cf_win_base = '0;
    cf_win_limit = '0;
    cf_win_base[PAGE_W-1:0] = line(43, 13) >> (LINE_W - PAGE_W);
    cf_win_limit[PAGE_W-1:0] = line(43, 13) >> (LINE_W - PAGE_W);
    cf_win_en = 2'b01;
    cf_gen = cf_gen + 1;
    repeat (3) @(negedge clk);
    for (int st = 1; st < 4; st++) begin
      wc_win_state = st;
      run_pf(line(43, 13));
      expect_pf_drop($sformatf("prefetch in a window in state %0d", st), PFD_WIN);
    end
    wc_win_state = '0;
    cf_win_en = '0;
    cf_gen = cf_gen + 1;
    repeat (3) @(negedge clk);

    // A dirty victim with no writeback entry drops it
    for (int w = 0; w < P_WAYS; w++) run_op(.kind(OPK_STASH), .addr(line(50 + w, 14)));
    wb_free = '0;
    run_pf(line(60, 14));
    expect_pf_drop("prefetch over a dirty victim with no writeback entry", PFD_WB);
    wb_free = '1;
    run_pf(line(60, 14));
    chk(!pf_drop && r.ms && r.wb && !r.sn, "prefetch over a dirty victim writes it back");
    ms_free = '1;
    wb_free = '1;
    run_op(.kind(OPK_INSTALL), .addr(line(60, 14)), .grant(GNT_S));

    // A way with a holder is never a victim, so a one-way partition whose way has one drops it
    @(negedge clk);
    cf_masks[ONE_PART*P_WAYS+:P_WAYS] = 4'b0001;
    cf_gen = cf_gen + 1;
    repeat (3) @(negedge clk);
    // Find a set whose first way is free for the partition, since earlier cases used every set
    idx = -1;
    for (int set = P_SETS - 1; set >= 0 && idx < 0; set--) begin
      run_op(.kind(OPK_CORE), .addr(line(70, set)), .core(1), .req(REQ_READ_SHARED),
             .part(ONE_PART));
      if (r.ms) begin
        idx = set;
        chk(r.ms_way == 0, "read miss of the one-way partition outside its way");
        ms_free = '1;
        run_op(.kind(OPK_INSTALL), .addr(line(70, set)), .tgt(2), .grant(GNT_S), .part(ONE_PART));
        compack(1, r.ms_gidx);
      end
    end
    chk(idx >= 0, "no set with a free way for the one-way partition");
    run_pf(line(80, idx), ONE_PART);
    expect_pf_drop("prefetch whose only way has a holder", PFD_WAY);

    // A full-line stash takes an untargeted prefetch fill in the MSHR and cancels it
    free_grants();
    ms_free = '1;
    pf_line = line(44, 13);
    run_pf(pf_line);
    chk(!pf_drop && r.ms, "prefetch before a stash");
    idx = r.ms_idx;
    ms_free[idx] = 1'b0;
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = idx;
    ms_pf[idx] = 1'b1;
    run_op(.kind(OPK_STASH), .addr(pf_line), .full(0));
    expect_park("partial stash over a prefetch fill", PK_MSHR);
    ms_pf_tgt[idx] = 1'b1;
    run_op(.kind(OPK_STASH), .addr(pf_line));
    expect_park("full-line stash over a targeted prefetch fill", PK_MSHR);
    ms_pf_tgt[idx] = 1'b0;
    run_op(.kind(OPK_STASH), .addr(pf_line));
    chk(r.cancel && r.cancel_idx == idx && r.cancel_addr == pf_line,
        "full-line stash cancels the prefetch fill");
    expect_done("full-line stash over a prefetch fill");
    chk(r.sa && !r.sa_err && r.dc && r.dc_op == DC_WR && !r.ms && !r.sn && r.occ_inc != 0,
        "full-line stash over a prefetch fill written and acknowledged at P5");
    ms_lk_hit_p2 = 1'b0;
    ms_pf[idx] = 1'b0;
    ms_free[idx] = 1'b1;
    run_op(.kind(OPK_CORE), .addr(pf_line), .core(2), .req(REQ_READ_SHARED), .beat(0));
    chk(r.dc && r.dc_op == DC_RD && !r.ms, "read after a stash over a prefetch hits");

    // The same in the install buffer
    ms_free = '1;
    pf_line = line(45, 13);
    run_pf(pf_line);
    chk(!pf_drop && r.ms, $sformatf("prefetch before a stash over the install buffer (reason %0d)",
                                    pf_reason));
    ms_lk_ib_hit_p2 = 1'b1;
    ms_lk_ib_pf_p2 = 1'b1;
    run_op(.kind(OPK_STASH), .addr(pf_line));
    chk(r.cancel && r.cancel_addr == pf_line && r.sa && !r.pk,
        "full-line stash cancels the prefetch fill in the install buffer");
    ms_lk_ib_hit_p2 = 1'b0;
    ms_lk_ib_pf_p2 = 1'b0;

    // A ReadShared merges into a prefetch MSHR before its first beat, else parks, counted once
    free_grants();
    ms_free = '1;
    pf_line = line(46, 13);
    run_pf(pf_line);
    idx = r.ms_idx;
    ms_free[idx] = 1'b0;
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = idx;
    ms_pf[idx] = 1'b1;
    ms_mergeable[idx] = 1'b1;
    ms_class[idx*GNT_W+:GNT_W] = GNT_S;
    run_op(.kind(OPK_CORE), .addr(pf_line), .core(3), .req(REQ_READ_SHARED), .beat(0));
    chk(r.merge && r.merge_idx == idx && r.late, $sformatf(
        "read merges into a prefetch fill, late (merge %0b pk %0b reason %0d late %0b)", r.merge,
        r.pk, r.pk_reason, r.late));
    ms_mergeable[idx] = 1'b0;
    run_op(.kind(OPK_CORE), .addr(pf_line), .core(2), .req(REQ_READ_SHARED), .beat(0));
    expect_park("read after the first beat of a prefetch fill", PK_LINE);
    chk(r.late, "read parked behind a prefetch fill counted late");
    run_op(.kind(OPK_CORE), .addr(pf_line), .core(2), .req(REQ_READ_UNIQUE), .beat(0));
    expect_park("ReadUnique on a prefetch fill", PK_LINE);
    chk(r.late, "ReadUnique parked behind a prefetch fill counted late");
    ms_pf[idx] = 1'b0;
    run_op(.kind(OPK_CORE), .addr(pf_line), .core(2), .req(REQ_READ_UNIQUE), .beat(0));
    expect_park("ReadUnique on a demand fill", PK_LINE);
    chk(!r.late, "read parked behind a demand fill counted late");
    ms_lk_hit_p2 = 1'b0;
    ms_free = '1;
  endtask

  localparam int A_SET = 5;
  localparam int PIN_SET = 6;
  localparam int M_SET = 9;
  localparam int S_SET = 3;
  localparam int W_SET = 4;
  localparam int ONE_SET = 8;
  localparam int ONE_PART = 3;
  int hold_core;
  int hold_gidx;
  int miss_core;
  bit held_p4;
  int gA;
  logic [P_GRANTS-1:0] gt_before;
  int gB;
  int gC;
  int gD;
  int gE;
  logic [LINE_W-1:0] lA;
  logic [LINE_W-1:0] lB;
  logic [LINE_W-1:0] lC;
  logic [LINE_W-1:0] lD;
  logic [LINE_W-1:0] lE;

  initial begin
    passed = 0;
    failed = 0;
    sn_rel_stage = 0;
    ack_stage = 0;
    drop_stage = 0;
    wake_stage = 0;
    rst_n = 1'b0;
    fe_op_valid_p1 = 1'b0;
    ms_lk_hit_p2 = 1'b0;
    ms_lk_idx_p2 = '0;
    ms_lk_ib_hit_p2 = 1'b0;
    ms_lk_wmask_p2 = '0;
    fe_op_pf_p1 = 1'b0;
    ms_lk_ib_pf_p2 = 1'b0;
    ms_pf = '0;
    ms_pf_tgt = '0;
    ms_cancel = '0;
    bw_hold = '0;
    sn_lk_hit_p2 = 1'b0;
    sn_lk_wmask_p2 = '0;
    wb_lk_block_p2 = 1'b0;
    wb_lk_wmask_p2 = '0;
    ms_mergeable = '0;
    ms_class = '0;
    ms_rel_valid = 1'b0;
    ms_rel_addr = '0;
    sn_rel_valid = 1'b0;
    sn_rel_addr = '0;
    sn_sa_valid = 1'b0;
    sn_sa_tag = '0;
    sn_sa_addr = '0;
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;
    xb_sr_valid = '0;
    xb_sr_op = '0;
    xb_sr_home = '0;
    cf_gen = 8'd0;
    cf_masks = '1;
    cf_pinned = '0;
    cf_win_base = '0;
    cf_win_limit = '0;
    cf_win_en = '0;
    wc_win_state = '0;
    wc_win_recalled = '0;
    wc_win_wake = 1'b0;
    fe_op_mnt_p1 = MNT_NONE;
    fe_op_way_p1 = '0;
    fe_op_range_p1 = 1'b0;
    fe_op_base_p1 = '0;
    fe_op_limit_p1 = '0;
    lA = line(1, A_SET);
    lB = line(2, A_SET);
    lC = line(3, A_SET);
    lD = line(4, A_SET);
    lE = line(5, A_SET);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    chk(tp_gt_free == '1, "grant table empty after reset");
    chk(tp_act_win_en == '0, "windows disabled after reset");

    // Initialize every set, four banks then a gap so no bank is reused four cycles later
    $display("tb_isl_tag_pipe: tag initialization walk");
    for (int s = 0; s < P_SETS; s++) begin
      @(negedge clk);
      fe_op_valid_p1 = 1'b1;
      fe_op_kind_p1  = OPK_INIT;
      fe_op_addr_p1  = s;
      if (s % 4 == 3) begin
        @(negedge clk);
        fe_op_valid_p1 = 1'b0;
      end
    end
    @(negedge clk);
    fe_op_valid_p1 = 1'b0;
    repeat (6) @(negedge clk);

    // ReadShared miss into an empty set
    $display("tb_isl_tag_pipe: ReadShared miss, install, CompAck");
    run_op(.kind(OPK_CORE), .addr(lA), .core(0), .req(REQ_READ_SHARED));
    expect_done("RS miss");
    chk(r.ms && r.ms_kind == MSK_CORE_RS && r.ms_grant == GNT_E && r.ms_way == 0 && r.ms_idx == 0,
        $sformatf(
        "RS miss: MSHR 0 way 0 class E (ms %0b kind %0d grant %0d way %0d idx %0d)",
        r.ms,
        r.ms_kind,
        r.ms_grant,
        r.ms_way,
        r.ms_idx
        ));
    chk(!r.dc && !r.wb && !r.sn && !r.rs, "RS miss: no victim work for an invalid way");
    chk(r.unresv == 2, "RS miss: both response slots returned");
    chk(r.occ_dec == 0, "RS miss: nothing dropped");
    gA = r.ms_gidx;
    chk(tp_gt_free[gA] == 1'b0, "RS miss: grant entry held");
    ms_free = '1;
    ms_free[0] = 1'b0;

    // A second request to the pending line parks on the MSHR
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = 0;
    ms_class = {P_MSHRS{GNT_E}};
    ms_mergeable = 4'b0001;
    run_op(.kind(OPK_CORE), .addr(lA), .core(1), .req(REQ_READ_UNIQUE));
    expect_park("RU on pending line", PK_LINE);
    chk(r.unresv == 2, "parked core op returns both slots");

    // A ReadShared merges while the MSHR is mergeable
    run_op(.kind(OPK_CORE), .addr(lA), .core(1), .req(REQ_READ_SHARED));
    expect_done("RS merge");
    chk(r.merge && r.merge_idx == 0 && !r.ms && !r.dc, "RS merge: merged into MSHR 0");
    gB = r.merge_gidx;
    chk(gB != gA && tp_gt_free[gB] == 1'b0, "RS merge: own grant entry");

    // A ReadShared whose MSHR was freed after its lookup waits for the install
    // The entry may already serve another line, so the merge must not happen.
    ms_free[0] = 1'b1;
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(REQ_READ_SHARED));
    expect_park("RS merge into a freed MSHR", PK_LINE);
    chk(!r.merge, "RS merge into a freed MSHR: no merge");
    ms_free[0] = 1'b0;

    // A ReadShared asking for the other beat first waits for the install
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_READ_SHARED), .beat(0));
    expect_park("RS merge with another critical beat", PK_LINE);

    // A merge into an MSHR of another class parks on the MSHR
    ms_class = {P_MSHRS{GNT_NONE}};
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(REQ_READ_SHARED));
    expect_park("RS into stash MSHR", PK_MSHR);

    // A stash finding the MSHR parks on it
    run_op(.kind(OPK_STASH), .addr(lA), .full(1));
    expect_park("stash on pending fill", PK_MSHR);
    chk(!r.sa, "stash on pending fill: no ack");
    ms_lk_hit_p2 = 1'b0;
    ms_mergeable = '0;
    ms_class = '0;

    // Install with both targets in S after the merge
    run_op(.kind(OPK_INSTALL), .addr(lA), .tgt(4'b0011), .grant(GNT_S));
    chk(r.dc && r.dc_op == DC_WR && r.dc_way == 0 && r.dc_addr == lA,
        "install: data written to way 0");
    chk(r.occ_inc == 1 && r.rel && !r.pk && !r.dn, "install: occupancy, release, no slot");
    compack(0, gA);
    compack(1, gB);
    chk(tp_gt_free[gA] && tp_gt_free[gB], "CompAcks free both grant entries");

    // ReadUnique with two sharers recalls them, then parks
    $display("tb_isl_tag_pipe: ReadUnique recall and CompAck ordering");
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(REQ_READ_UNIQUE), .slot(2));
    chk(r.pk && r.pk_reason == PK_LINE && !r.dn, "RU hit with sharers parks on the line");
    chk(
        r.sn && !r.sn_victim && r.sn_op == SNP_INV && r.sn_tgt == 4'b0011 && r.sn_addr == lA &&
        r.sn_way == 0,
        $sformatf("RU hit: SnpInv to cores 0 and 1 (sn %0b op %0d tgt %b)", r.sn, r.sn_op, r.sn_tgt
        ));
    chk(!r.dc && !r.rs && !r.ms, "RU hit with sharers: nothing else");
    sn_free = '1;

    // Snoop completion clears the presence bits
    run_op(.kind(OPK_SNP_DONE), .addr(lA), .tgt(4'b0011), .snp(SNP_INV), .hasdata(0));
    chk(!r.dc && r.rel && !r.pk && !r.dn, "SnpInv done without data: state only");

    // Replay gets E with data
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(REQ_READ_UNIQUE), .slot(2));
    expect_done("RU replay");
    chk(r.dc && r.dc_op == DC_RD && r.dc_grant == GNT_E && r.dc_way == 0, $sformatf(
        "RU replay: DC_RD grant E (dc %0b op %0d grant %0d)", r.dc, r.dc_op, r.dc_grant));
    chk(r.dc_home == {HOME_GRANT, 6'(r.dc_home[5:0])} && tp_gt_free[r.dc_home[GRANT_W-1:0]] == 1'b0,
        "RU replay: home names a held grant entry");
    gC = r.dc_home[GRANT_W-1:0];
    chk(r.unresv == 0, "RU replay: both slots used by data");

    // Core 2 asks again before its CompAck: parks on the grant
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(REQ_WRITE_BACK));
    expect_park("request before own CompAck", PK_GRANT);
    chk(!r.wake, "request before own CompAck: no wake without a CompAck");

    // Core 3 reads while core 2 owes CompAck, which arrives during P4: park, no snoop, wake
    ack_stage = 4;
    ack_core  = 2;
    ack_idx   = gC;
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_READ_SHARED));
    ack_stage = 0;
    expect_park("RS while owner owes CompAck", PK_GRANT);
    chk(!r.sn, "RS while owner owes CompAck: no snoop");
    chk(r.wake, "CompAck between lookup and park wakes the op");
    chk(tp_gt_free[gC], "CompAck during the op freed the entry");

    // Now the owner is downgraded by SnpShared
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_READ_SHARED));
    chk(r.pk && r.sn && r.sn_op == SNP_SHARED && r.sn_tgt == 4'b0100 && !r.sn_victim,
        "RS with foreign owner: SnpShared to core 2 and park");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(lA), .tgt(4'b0100), .snp(SNP_SHARED), .hasdata(1));
    chk(r.dc && r.dc_op == DC_WR && r.dc_way == 0, "SnpShared done with data: array written");
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_READ_SHARED));
    expect_done("RS replay");
    chk(r.dc && r.dc_op == DC_RD && r.dc_grant == GNT_S, "RS replay: S with data");
    gD = r.dc_home[GRANT_W-1:0];
    compack(3, gD);

    // WriteBack from a sharer is stale, Evict of an absent copy is acknowledged
    $display("tb_isl_tag_pipe: WriteBack, Evict, CleanUnique");
    run_op(.kind(OPK_CORE), .addr(lA), .core(1), .req(REQ_WRITE_BACK));
    expect_done("WriteBack from non-owner");
    chk(r.rs && r.rs_op == RSP_WRITE_STALE && r.rs_grant == GNT_NONE && !r.wb && r.unresv == 1,
        "WriteBack from non-owner: WriteStale");
    run_op(.kind(OPK_CORE), .addr(lA), .core(0), .req(REQ_EVICT));
    expect_done("Evict absent");
    chk(r.rs && r.rs_op == RSP_EVICT_ACK && !r.rel && r.unresv == 1,
        "Evict absent: EvictAck, no state change");

    // Answer an unused request opcode with an error and change nothing
    run_op(.kind(OPK_CORE), .addr(lA), .core(2), .req(5));
    expect_done("unused opcode");
    chk(r.rs && r.rs_op == RSP_ERROR && r.rs_grant == GNT_NONE && !r.rel && r.unresv == 1,
        "unused opcode: RSP_ERROR, no state change");

    // CleanUnique by a present sharer recalls the other sharer first
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_CLEAN_UNIQUE));
    chk(r.pk && r.sn && r.sn_op == SNP_INV && r.sn_tgt == 4'b0100, "CleanUnique: SnpInv to core 2");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(lA), .tgt(4'b0100), .snp(SNP_INV));
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_CLEAN_UNIQUE));
    expect_done("CleanUnique replay");
    chk(
        r.rs && r.rs_op == RSP_GRANT && r.rs_grant == GNT_E && !r.dc && r.unresv == 1 &&
        r.rs_home[7:6] == HOME_GRANT,
        "CleanUnique replay: dataless E grant, tracked");
    gE = r.rs_home[GRANT_W-1:0];
    compack(3, gE);

    // WriteBack from the exclusive owner gets WriteGo
    run_op(.kind(OPK_CORE), .addr(lA), .core(3), .req(REQ_WRITE_BACK));
    expect_done("WriteBack from owner");
    chk(r.wb && r.wb_kind == WBK_WRITEGO && r.wb_idx == 0 && r.wb_addr == lA && r.wb_way == 0,
        "WriteBack from owner: WriteGo entry 0");
    chk(r.rs && r.rs_op == RSP_WRITE_GO && r.rs_home == {HOME_WBUF, 6'd0},
        "WriteGo home names entry 0");
    run_op(.kind(OPK_WB_DATA), .addr(lA), .core(3));
    chk(r.dc && r.dc_op == DC_WR && r.rel, "WriteBack data: array written");
    wb_free = '1;

    // Fill the set, then miss again: SRRIP takes the first way at the top value
    $display("tb_isl_tag_pipe: victim choice and eviction");
    run_op(.kind(OPK_CORE), .addr(lB), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 1, "miss B: way 1");
    gB = r.ms_gidx;
    run_op(.kind(OPK_CORE), .addr(lC), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 2, "miss C: way 2");
    gC = r.ms_gidx;
    run_op(.kind(OPK_CORE), .addr(lD), .core(1), .req(REQ_READ_UNIQUE));
    chk(r.ms && r.ms_way == 3 && r.ms_kind == MSK_CORE_RU, "miss D: way 3, ReadUnique MSHR");
    gD = r.ms_gidx;
    ms_free = '1;

    // Ways 1 to 3 are pending and way 0 is held by a writeback entry: no victim
    wb_lk_wmask_p2 = 4'b0001;
    run_op(.kind(OPK_CORE), .addr(lE), .core(2), .req(REQ_READ_SHARED));
    expect_park("miss with every way busy", PK_WAY);
    wb_lk_wmask_p2 = '0;

    run_op(.kind(OPK_INSTALL), .addr(lB), .tgt(4'b0001), .grant(GNT_E));
    run_op(.kind(OPK_INSTALL), .addr(lC), .tgt(4'b0001), .grant(GNT_E));
    run_op(.kind(OPK_INSTALL), .addr(lD), .tgt(4'b0010), .grant(GNT_E));
    compack(0, gB);
    compack(0, gC);
    compack(1, gD);

    // RRPVs are now A 0, B 2, C 2, D 2, so B goes: exclusive owner core 0, clean in the LLC
    run_op(.kind(OPK_CORE), .addr(lE), .core(2), .req(REQ_READ_SHARED));
    expect_done("miss E");
    chk(r.ms && r.ms_way == 1, $sformatf("miss E: victim way 1 (way %0d)", r.ms_way));
    chk(
        r.wb && r.wb_kind == WBK_VICTIM && r.wb_addr == lB && r.wb_way == 1 && !r.wb_need_data &&
        r.wb_need_snoop,
        "miss E: victim entry waits for the owner's snoop, no array data");
    chk(
        r.sn && r.sn_victim && r.sn_op == SNP_INV && r.sn_tgt == 4'b0001 && r.sn_addr == lB &&
        r.sn_wb_valid,
        "miss E: back-invalidation of core 0 into the victim entry");
    chk(!r.dc, "miss E: clean victim needs no array read");
    chk(r.occ_dec == 1, "miss E: victim dropped from partition 0");
    gE = r.ms_gidx;
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;

    // Stash with the pin hint uses the pinned way
    $display("tb_isl_tag_pipe: stash flows");
    @(negedge clk);
    cf_pinned = 4'b1000;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);
    chk(tp_gen == cf_gen, "generation adopted");
    run_op(.kind(OPK_STASH), .addr(line(1, PIN_SET)), .pin(1), .full(1), .part(2));
    expect_done("pinned stash miss");
    chk(r.dc && r.dc_op == DC_WR && r.dc_way == 3 && !r.wb && !r.ms,
        "pinned stash miss: written into way 3");
    chk(r.sa && !r.sa_err && r.occ_inc == (1 << 2),
        "pinned stash miss: acknowledged, partition 2 counted");
    chk(r.sa_addr == line(1, PIN_SET), "pinned stash miss: acknowledged with its line");

    // A second pinned stash evicts the dirty pinned line through a writeback entry
    run_op(.kind(OPK_STASH), .addr(line(2, PIN_SET)), .pin(1), .full(1), .part(2));
    expect_done("second pinned stash");
    chk(r.dc && r.dc_op == DC_RD_WB_WR && r.dc_way == 3 && r.dc_addr == line(1, PIN_SET),
        "second pinned stash: victim read out then written");
    chk(r.wb && r.wb_kind == WBK_VICTIM && r.wb_need_data && !r.wb_need_snoop && r.wb_addr == line(
        1, PIN_SET), "second pinned stash: victim entry with array data");
    chk(r.sa && r.occ_inc == (1 << 2) && r.occ_dec == (1 << 2),
        "second pinned stash: ack and occupancy");
    wb_free = '1;

    // An unpinned core miss never takes the pinned way
    run_op(.kind(OPK_CORE), .addr(line(3, PIN_SET)), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 0, "core miss skips pinned way");
    compack(0, r.ms_gidx);
    ms_free = '1;

    // Partial stash miss takes an MSHR that keeps merge data, acknowledged at install
    run_op(.kind(OPK_STASH), .addr(line(4, 7)), .full(0));
    expect_done("partial stash miss");
    chk(r.ms && r.ms_kind == MSK_STASH && r.ms_idx < MSHR_MERGE && !r.sa,
        "partial stash miss: stash MSHR, no ack yet");
    ms_free = '1;
    run_op(.kind(OPK_INSTALL), .addr(line(4, 7)), .dirty(1), .sack(1), .grant(GNT_NONE));
    chk(r.sa && !r.sa_err && r.dc && r.dc_op == DC_WR, "stash install: acknowledged and written");
    chk(r.sa_addr == line(4, 7), "stash install: acknowledged with its line");

    // Stash hit with a holder recalls it
    run_op(.kind(OPK_STASH), .addr(lA), .full(0));
    chk(r.sn || (r.dc && r.dc_op == DC_MERGE), "stash hit: recall or merge");
    if (r.sn) begin
      sn_free = '1;
      run_op(.kind(OPK_SNP_DONE), .addr(lA), .tgt(r.sn_tgt), .snp(SNP_INV));
      run_op(.kind(OPK_STASH), .addr(lA), .full(0));
    end
    expect_done("stash hit");
    chk(r.dc && r.dc_op == DC_MERGE && r.sa, "partial stash hit: merge and ack at P5");

    // Resource shortage and the wake race
    $display("tb_isl_tag_pipe: parks and wakes");
    ms_free = '0;
    run_op(.kind(OPK_CORE), .addr(line(6, 8)), .core(1), .req(REQ_READ_SHARED));
    expect_park("no MSHR", PK_MSHR);
    chk(!r.wake, "no MSHR: no wake while none is free");
    ms_free = '1;
    sn_lk_hit_p2 = 1'b1;
    run_op(.kind(OPK_CORE), .addr(line(6, 8)), .core(1), .req(REQ_READ_SHARED));
    expect_park("busy line", PK_LINE);
    chk(!r.wake, "busy line without release: no wake");
    sn_rel_stage = 3;
    run_op(.kind(OPK_CORE), .addr(line(6, 8)), .core(1), .req(REQ_READ_SHARED));
    expect_park("busy line released during P3", PK_LINE);
    chk(r.wake, "release between lookup and park wakes the op");
    sn_rel_stage = 0;
    sn_lk_hit_p2 = 1'b0;

    // Misses of a one-way partition meet the CompAck that frees their only way
    // Each miss must take the way, or park on it with a wake still to come: the wake flag, or
    // the entry still held in P4 so that its free comes after the park.
    $display("tb_isl_tag_pipe: one-way partition and the CompAck race");
    @(negedge clk);
    cf_masks[ONE_PART*P_WAYS+:P_WAYS] = 4'b0001;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(1, ONE_SET)), .core(1), .req(REQ_READ_SHARED),
           .part(ONE_PART));
    chk(r.dn && r.ms && r.ms_way == 0, "one-way partition: first miss takes way 0");
    hold_core = 1;
    hold_gidx = r.ms_gidx;
    run_op(.kind(OPK_INSTALL), .addr(line(1, ONE_SET)), .tgt(4'b0010), .grant(GNT_E));
    ms_free = '1;
    for (int stage = 1; stage <= 4; stage++) begin
      miss_core = 1 + stage % 2;
      ack_stage = stage;
      ack_core  = hold_core;
      ack_idx   = hold_gidx;
      run_op(.kind(OPK_CORE), .addr(line(1 + stage, ONE_SET)), .core(miss_core),
             .req(REQ_READ_SHARED), .part(ONE_PART));
      ack_stage = 0;
      held_p4   = !r.gt_free_p4[hold_gidx];
      chk(
          (r.dn && !r.pk && r.ms && r.ms_way == 0) ||
          (r.pk && !r.dn && r.pk_reason == PK_WAY && (r.wake || held_p4)),
          $sformatf(
          "one-way miss, CompAck in P%0d: way 0, or a park with a wake to come (%0b %0b %0d %0b %0b)",
          stage,
          r.dn,
          r.pk,
          r.pk_reason,
          r.wake,
          held_p4
          ));
      repeat (2) @(negedge clk);
      chk(tp_gt_free[hold_gidx], $sformatf("one-way miss, CompAck in P%0d: entry freed", stage));

      // Replay a parked miss, which now finds the way free
      if (r.pk) begin
        run_op(.kind(OPK_CORE), .addr(line(1 + stage, ONE_SET)), .core(miss_core),
               .req(REQ_READ_SHARED), .part(ONE_PART));
        chk(r.dn && r.ms && r.ms_way == 0, $sformatf(
            "one-way miss, CompAck in P%0d: replay takes way 0", stage));
      end
      hold_core = miss_core;
      hold_gidx = r.ms_gidx;
      ms_free   = '1;
      sn_free   = '1;
      wb_free   = '1;
      run_op(.kind(OPK_INSTALL), .addr(line(1 + stage, ONE_SET)), .tgt(4'(1 << miss_core)),
             .grant(GNT_E));
      ms_free = '1;
    end
    compack(hold_core, hold_gidx);
    @(negedge clk);
    cf_masks = '1;
    cf_gen   = cf_gen + 1;
    repeat (2) @(negedge clk);

    // Parity error on a tag way: way lost, miss, error reported
    $display("tb_isl_tag_pipe: parity");
    dut.u_arrays.g_bank[A_SET%4].u_tag_ram.ram_mem[A_SET/4][0] ^= 1'b1;
    run_op(.kind(OPK_CORE), .addr(lA), .core(0), .req(REQ_READ_SHARED));
    chk(r.err && r.err_kind == ERR_PARITY, "tag parity error reported");
    chk(r.ms && r.ms_way != 0, "line in a failed way misses and avoids that way");

    // Replacement word parity error: logged, set reinitialized, lines kept
    dut.u_arrays.g_bank[A_SET%4].u_repl_ram.ram_mem[A_SET/4][1] ^= 1'b1;
    run_op(.kind(OPK_CORE), .addr(lC), .core(1), .req(REQ_EVICT));
    chk(r.err && r.err_kind == ERR_PARITY && r.err_info[8] && r.err_info[7], $sformatf(
        "replacement parity error logged with the tag error (info %h)", r.err_info));
    chk(r.rs && r.rs_op == RSP_EVICT_ACK, "op with a replacement parity error still served");
    run_op(.kind(OPK_CORE), .addr(lC), .core(1), .req(REQ_EVICT));
    chk(r.err && !r.err_info[8], "replacement word rewritten with good parity");
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;

    // Every candidate way failed parity: error response, no park
    for (int w = 0; w < P_WAYS; w++) begin
      dut.u_arrays.g_bank[10%4].u_tag_ram.ram_mem[10/4][w*(dut.WAY_CELL_W)] ^= 1'b1;
    end
    run_op(.kind(OPK_CORE), .addr(line(1, 10)), .core(0), .req(REQ_READ_SHARED));
    expect_done("miss with only failed ways");
    chk(r.rs && r.rs_op == RSP_ERROR && r.rs_grant == GNT_NONE && !r.ms && r.unresv == 1,
        "miss with only failed ways: RSP_ERROR");
    run_op(.kind(OPK_STASH), .addr(line(2, 10)), .full(1));
    expect_done("stash with only failed ways");
    chk(r.sa && r.sa_err && !r.dc, "stash with only failed ways: refused");

    // DECERR install of a ReadShared miss drops its grant and invalidates the way
    $display("tb_isl_tag_pipe: fill errors");
    run_op(.kind(OPK_CORE), .addr(line(1, 11)), .core(2), .req(REQ_READ_SHARED));
    gA = r.ms_gidx;
    chk(r.ms && r.ms_way == 0, "miss before DECERR: way 0");
    run_op(.kind(OPK_INSTALL), .addr(line(1, 11)), .err(1), .gdrop(1 << gA), .tgt(4'b0100),
           .grant(GNT_E));
    chk(!r.dc && r.rel && r.occ_inc == 0, "DECERR install: no data, no occupancy");
    chk(tp_gt_free[gA], "DECERR install: grant entry dropped");
    run_op(.kind(OPK_CORE), .addr(line(1, 11)), .core(2), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 0, "line after DECERR misses again into the freed way");
    compack(2, r.ms_gidx);
    ms_free = '1;

    // DECERR install of a partial stash miss refuses the stash line
    run_op(.kind(OPK_STASH), .addr(line(1, 12)), .full(0));
    chk(r.ms && r.ms_kind == MSK_STASH, "partial stash miss before DECERR");
    run_op(.kind(OPK_INSTALL), .addr(line(1, 12)), .err(1), .sack(1));
    chk(r.sa && r.sa_err && !r.dc, "partial stash DECERR: acknowledged with error");
    ms_free = '1;

    // Merge that loses mergeable between P3 and P4 parks on the line
    $display("tb_isl_tag_pipe: merge race");
    run_op(.kind(OPK_CORE), .addr(line(1, 13)), .core(0), .req(REQ_READ_SHARED));
    gB = r.ms_gidx;
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = r.ms_idx;
    ms_class = {P_MSHRS{GNT_E}};
    ms_mergeable = '1;
    drop_stage = 4;
    run_op(.kind(OPK_CORE), .addr(line(1, 13)), .core(1), .req(REQ_READ_SHARED));
    drop_stage = 0;
    expect_park("merge lost at P4", PK_LINE);
    chk(!r.merge, "merge lost at P4: no merge");
    ms_lk_hit_p2 = 1'b0;
    ms_class = '0;
    run_op(.kind(OPK_INSTALL), .addr(line(1, 13)), .tgt(4'b0001), .grant(GNT_E));
    compack(0, gB);
    ms_free = '1;

    // Pinned ways are replaced oldest first
    $display("tb_isl_tag_pipe: pinned ages and partition masks");
    @(negedge clk);
    cf_pinned = 4'b1100;
    cf_masks[1*P_WAYS+:P_WAYS] = 4'b0010;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);
    run_op(.kind(OPK_STASH), .addr(line(1, 14)), .pin(1));
    chk(r.dc && r.dc_way == 2, $sformatf("first pinned stash: way 2 (way %0d)", r.dc_way));
    run_op(.kind(OPK_STASH), .addr(line(2, 14)), .pin(1));
    chk(r.dc && r.dc_way == 3, $sformatf("second pinned stash: way 3 (way %0d)", r.dc_way));
    run_op(.kind(OPK_STASH), .addr(line(3, 14)), .pin(1));
    chk(r.dc && r.dc_way == 2 && r.dc_op == DC_RD_WB_WR,
        "third pinned stash evicts the oldest, way 2");
    run_op(.kind(OPK_STASH), .addr(line(4, 14)), .pin(1));
    chk(r.dc && r.dc_way == 3 && r.dc_op == DC_RD_WB_WR, "fourth pinned stash evicts way 3");
    wb_free = '1;

    // Partition 1 may only allocate way 1
    run_op(.kind(OPK_CORE), .addr(line(5, 14)), .core(0), .req(REQ_READ_UNIQUE), .part(1));
    chk(r.ms && r.ms_way == 1, $sformatf("partition mask: way 1 (way %0d)", r.ms_way));
    compack(0, r.ms_gidx);
    ms_free = '1;

    // Dirty victim shared by two cores: array data to the entry, snoop result not awaited
    $display("tb_isl_tag_pipe: dirty shared victim");
    @(negedge clk);
    cf_pinned = '0;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);
    run_op(.kind(OPK_CORE), .addr(line(1, 15)), .core(0), .req(REQ_READ_SHARED));
    compack(0, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(1, 15)), .tgt(4'b0011), .grant(GNT_S), .dirty(1));
    for (int t = 2; t <= 4; t++) begin
      run_op(.kind(OPK_CORE), .addr(line(t, 15)), .core(2), .req(REQ_READ_SHARED));
      chk(r.ms && r.ms_way == t - 1, $sformatf("filling set 15: way %0d (way %0d)", t - 1, r.ms_way
          ));
      compack(2, r.ms_gidx);
      run_op(.kind(OPK_INSTALL), .addr(line(t, 15)), .tgt(4'b0100), .grant(GNT_E));
    end
    ms_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(5, 15)), .core(3), .req(REQ_READ_SHARED));
    expect_done("miss evicting a dirty shared line");
    chk(r.ms && r.ms_way == 0, "dirty shared victim is way 0");
    chk(r.wb && r.wb_kind == WBK_VICTIM && r.wb_need_data && !r.wb_need_snoop && r.wb_addr == line(
        1, 15), "dirty shared victim: entry waits for array data only");
    chk(r.dc && r.dc_op == DC_RD_WB && r.dc_addr == line(1, 15) && r.dc_way == 0,
        "dirty shared victim: read into the entry");
    chk(r.sn && r.sn_victim && r.sn_tgt == 4'b0011 && !r.sn_wb_valid,
        "dirty shared victim: back-invalidation without a result for the entry");
    compack(3, r.ms_gidx);
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;

    // Maintenance scans report the ways that need action
    $display("tb_isl_tag_pipe: maintenance scans");
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(4, M_SET)), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 0, "maintenance set: line 4 in way 0");
    compack(0, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(4, M_SET)), .tgt(4'b0001), .grant(GNT_E), .dirty(1));
    run_op(.kind(OPK_CORE), .addr(line(5, M_SET)), .core(1), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 1, "maintenance set: line 5 in way 1");
    compack(1, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(5, M_SET)), .tgt(4'b0110), .grant(GNT_S));
    run_op(.kind(OPK_STASH), .addr(line(12, M_SET)), .full(1));
    chk(r.dc && r.dc_way == 2, "maintenance set: stash line 12 in way 2");
    ms_free = '1;

    scan_op(MNT_CLEAN, M_SET, 1, 1);
    chk(r.mt_ways == 4'b0001, $sformatf("scan CLEAN of page 1: way 0 (ways %b)", r.mt_ways));
    scan_op(MNT_CLEAN, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0101, $sformatf(
        "scan CLEAN of every page: ways 0 and 2 (ways %b)", r.mt_ways));
    scan_op(MNT_RECALL, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0011, $sformatf("scan RECALL: ways with holders (ways %b)", r.mt_ways));
    scan_op(MNT_INVALIDATE, M_SET, 3, 3);
    chk(r.mt_ways == 4'b0100, $sformatf("scan INVALIDATE of page 3: way 2 (ways %b)", r.mt_ways));
    scan_op(MNT_INVALIDATE, M_SET, 1, 1);
    chk(r.mt_ways == 4'b0011, $sformatf(
        "scan INVALIDATE of page 1: ways 0 and 1 (ways %b)", r.mt_ways));

    // CLEAN writes an LLC-dirty line to memory and keeps it
    $display("tb_isl_tag_pipe: maintenance CLEAN and RECALL");
    act_op(MNT_CLEAN, M_SET, 2, 1, 1);
    chk(!r.wb && !r.dc && !r.rel && !r.mt_retry, "CLEAN outside its range: nothing done");
    act_op(MNT_CLEAN, M_SET, 2);
    chk(r.wb && r.wb_kind == WBK_VICTIM && r.wb_addr == line(12, M_SET
        ) && r.wb_way == 2 && r.wb_need_data && !r.wb_need_snoop,
        "CLEAN: writeback entry takes the array data");
    chk(r.dc && r.dc_op == DC_RD_WB && r.dc_addr == line(12, M_SET) && r.dc_way == 2,
        "CLEAN: line read into the entry");
    chk(!r.sn && r.rel && r.occ_dec == 0 && !r.mt_retry, "CLEAN: no snoop, dirty bit cleared");
    wb_free = '1;
    act_op(MNT_CLEAN, M_SET, 0);
    chk(r.wb && r.wb_need_data && !r.wb_need_snoop && !r.sn && r.wb_addr == line(4, M_SET),
        "CLEAN of an owned line leaves the private copy alone");
    wb_free = '1;
    scan_op(MNT_CLEAN, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0000, $sformatf("scan CLEAN after both: none (ways %b)", r.mt_ways));

    // RECALL invalidates private copies and keeps the line
    act_op(MNT_RECALL, M_SET, 1);
    chk(r.sn && !r.sn_victim && r.sn_op == SNP_INV && r.sn_tgt == 4'b0110 && r.sn_addr == line(
        5, M_SET) && r.sn_way == 1 && !r.sn_wb_valid, $sformatf(
        "RECALL: SnpInv to cores 1 and 2 (sn %0b victim %0b tgt %b addr %h)",
        r.sn,
        r.sn_victim,
        r.sn_tgt,
        r.sn_addr
        ));
    chk(!r.wb && !r.dc && !r.rel, "RECALL: no entry, data or tag change before the answers");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(line(5, M_SET)), .tgt(4'b0110), .snp(SNP_INV), .hasdata(1));
    chk(r.dc && r.dc_op == DC_WR && r.dc_way == 1, "RECALL completion writes the returned data");
    scan_op(MNT_RECALL, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0001, $sformatf("scan RECALL after the recall: way 0 (ways %b)", r.mt_ways
        ));
    scan_op(MNT_CLEAN, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0010, $sformatf("recalled dirty data makes way 1 dirty (ways %b)", r.mt_ways
        ));
    act_op(MNT_RECALL, M_SET, 2);
    chk(!r.sn && !r.rel && !r.mt_retry, "RECALL of a line without holders: nothing done");

    // A holder that owes CompAck is not snooped until the CompAck arrives
    run_op(.kind(OPK_CORE), .addr(line(12, M_SET)), .core(3), .req(REQ_READ_SHARED));
    chk(r.dc && r.dc_grant == GNT_E && r.dc_way == 2, "core 3 reads line 12 before RECALL");
    gA = r.dc_home[GRANT_W-1:0];
    act_op(MNT_RECALL, M_SET, 2);
    chk(r.mt_retry && !r.sn && !r.rel, "RECALL while CompAck is owed: retry");
    compack(3, gA);
    act_op(MNT_RECALL, M_SET, 2);
    chk(!r.mt_retry && r.sn && r.sn_tgt == 4'b1000 && !r.sn_victim,
        "RECALL after the CompAck: SnpInv to core 3");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(line(12, M_SET)), .tgt(4'b1000), .snp(SNP_INV));

    // A busy line or a missing entry makes the engine retry
    $display("tb_isl_tag_pipe: maintenance retries and kept entries");
    sn_lk_wmask_p2 = 4'b0001;
    act_op(MNT_INVALIDATE, M_SET, 0);
    chk(r.mt_retry && !r.wb && !r.sn && !r.dc && !r.rel, "INVALIDATE of a busy way: retry");
    sn_lk_wmask_p2 = '0;
    wb_free = '0;
    act_op(MNT_INVALIDATE, M_SET, 0);
    chk(r.mt_retry && !r.wb && !r.sn && !r.dc && !r.rel,
        "INVALIDATE without a writeback entry: retry");

    // Only maintenance takes the kept entries
    wb_free = 4'b1100;
    sn_free = 4'b1000;
    run_op(.kind(OPK_CORE), .addr(line(4, M_SET)), .core(1), .req(REQ_READ_UNIQUE));
    expect_park("core snoop with only the kept entry free", PK_SNP);
    chk(!r.sn, "core op leaves the kept snoop entry");
    act_op(MNT_INVALIDATE, M_SET, 0);
    chk(r.mt && !r.mt_retry && !r.mt_err, "INVALIDATE with kept entries: done");
    chk(r.wb && r.wb_idx == 2 && r.wb_kind == WBK_VICTIM && r.wb_addr == line(4, M_SET
        ) && !r.wb_need_data && r.wb_need_snoop, $sformatf(
        "INVALIDATE: kept writeback entry waits for the owner (idx %0d)", r.wb_idx));
    chk(
        r.sn && r.sn_idx == 3 && r.sn_victim && r.sn_op == SNP_INV && r.sn_tgt == 4'b0001 &&
        r.sn_addr == line(
        4, M_SET) && r.sn_wb_valid, $sformatf(
        "INVALIDATE: kept snoop entry back-invalidates core 0 (idx %0d)", r.sn_idx));
    chk(!r.dc && r.rel && r.occ_dec == 1, "INVALIDATE: clean line dropped from partition 0");
    wb_free = '1;
    sn_free = '1;
    scan_op(MNT_INVALIDATE, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0110, $sformatf("scan after INVALIDATE: ways 1 and 2 (ways %b)", r.mt_ways
        ));
    act_op(MNT_INVALIDATE, M_SET, 1);
    chk(r.wb && r.wb_need_data && !r.wb_need_snoop && !r.sn && r.wb_addr == line(5, M_SET),
        "INVALIDATE of a dirty line without holders: data to memory");
    chk(r.dc && r.dc_op == DC_RD_WB && r.dc_addr == line(5, M_SET) && r.dc_way == 1 && r.rel,
        "INVALIDATE of a dirty line: read out before the tag goes");
    wb_free = '1;

    // A way that failed parity is returned to use only by INVALIDATE
    $display("tb_isl_tag_pipe: maintenance on a failed way");
    dut.u_arrays.g_bank[M_SET%4].u_tag_ram.ram_mem[M_SET/4][2*(dut.WAY_CELL_W)] ^= 1'b1;
    act_op(MNT_CLEAN, M_SET, 2);
    chk(r.mt_err && !r.mt_retry && !r.wb && !r.rel, "CLEAN of a failed way: error");
    chk(r.err && r.err_kind == ERR_PARITY, "CLEAN of a failed way: parity logged");
    act_op(MNT_RECALL, M_SET, 2);
    chk(r.mt_err && !r.sn && !r.rel, "RECALL of a failed way: error");
    scan_op(MNT_INVALIDATE, M_SET, 0, 255);
    chk(r.mt_ways == 4'b0000, $sformatf("scan skips a failed way (ways %b)", r.mt_ways));
    act_op(MNT_INVALIDATE, M_SET, 2);
    chk(!r.mt_err && !r.mt_retry && r.rel && !r.wb && !r.sn && !r.dc,
        "INVALIDATE of a failed way: rewritten without entries");
    scan_op(MNT_INVALIDATE, M_SET, 0, 255);
    chk(!r.err && r.mt_ways == 4'b0000, "failed way rewritten with good parity");
    for (int t = 0; t < 3; t++) begin
      run_op(.kind(OPK_CORE), .addr(line(13 + t, M_SET)), .core(0), .req(REQ_READ_SHARED));
      chk(r.ms && r.ms_way == t, $sformatf(
          "miss %0d after INVALIDATE: way %0d (way %0d)", t, t, r.ms_way));
      compack(0, r.ms_gidx);
      ms_free = '1;
    end

    // A window sweep clears presence and ownership in its range only
    $display("tb_isl_tag_pipe: window sweep");
    run_op(.kind(OPK_CORE), .addr(line(8, S_SET)), .core(2), .req(REQ_READ_SHARED));
    compack(2, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(8, S_SET)), .tgt(4'b0100), .grant(GNT_E));
    run_op(.kind(OPK_CORE), .addr(line(20, S_SET)), .core(1), .req(REQ_READ_SHARED));
    compack(1, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(20, S_SET)), .tgt(4'b1010), .grant(GNT_S));
    ms_free = '1;
    scan_op(MNT_WIN_SWEEP, S_SET, 2, 2);
    chk(r.mt_ways == 0 && r.rel && !r.wb && !r.sn && !r.dc, "sweep: tags written, no entries");
    scan_op(MNT_RECALL, S_SET, 0, 255);
    chk(r.mt_ways == 4'b0010, $sformatf("sweep cleared page 2 only (ways %b)", r.mt_ways));
    scan_op(MNT_INVALIDATE, S_SET, 2, 2);
    chk(r.mt_ways == 4'b0001, "swept line stays valid");
    run_op(.kind(OPK_CORE), .addr(line(8, S_SET)), .core(2), .req(REQ_WRITE_BACK));
    chk(r.rs && r.rs_op == RSP_WRITE_STALE && !r.wb, "swept line has no owner: WriteStale");

    // Read-only window 0 covers pages 8 and 9 (tags 32 to 39)
    $display("tb_isl_tag_pipe: read-only window opening");
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_grant == GNT_E, "closed window: tracked miss");
    compack(0, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(32, W_SET)), .tgt(4'b0001), .grant(GNT_E));
    run_op(.kind(OPK_CORE), .addr(line(35, W_SET)), .core(3), .req(REQ_READ_SHARED));
    compack(3, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(35, W_SET)), .tgt(4'b1000), .grant(GNT_E));
    ms_free = '1;
    @(negedge clk);
    cf_win_base[0+:PAGE_W] = 8;
    cf_win_limit[0+:PAGE_W] = 9;
    cf_win_en = 2'b01;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);
    chk(
        tp_act_win_en == 2'b01 && tp_act_win_base[0+:PAGE_W] == 8 &&
            tp_act_win_limit[0+:PAGE_W] == 9,
        "window set adopted with the generation");
    gt_before = tp_gt_free;
    wc_win_state[0+:WIN_ST_W] = WIN_OPENING;

    // Before the range recall, holders are snooped first
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(1), .req(REQ_READ_SHARED));
    chk(r.pk && r.pk_reason == PK_LINE && !r.dn, "OPENING: ReadShared with a holder parks");
    chk(r.sn && !r.sn_victim && r.sn_op == SNP_INV && r.sn_tgt == 4'b0001 && r.sn_addr == line(
        32, W_SET) && !r.dc, "OPENING: holder gets SnpInv");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(line(32, W_SET)), .tgt(4'b0001), .snp(SNP_INV));
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(1), .req(REQ_READ_SHARED));
    expect_done("OPENING: ReadShared replay");
    chk(r.dc && r.dc_op == DC_RD && r.dc_grant == GNT_RO && r.dc_home == 0 && r.unresv == 0,
        $sformatf("OPENING: RO data, home 0 (grant %0d home %h)", r.dc_grant, r.dc_home));
    chk(tp_gt_free == gt_before, "RO grant is not tracked");

    // Writes and stashes in the range are refused
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(1), .req(REQ_READ_UNIQUE));
    expect_done("OPENING: ReadUnique");
    chk(
        r.rs && r.rs_op == RSP_ERROR && r.rs_grant == GNT_NONE && !r.rel && !r.sn && !r.dc &&
            r.unresv == 1,
        "OPENING: ReadUnique gets RSP_ERROR, no state change");
    run_op(.kind(OPK_CORE), .addr(line(33, W_SET)), .core(0), .req(REQ_CLEAN_UNIQUE));
    chk(r.dn && r.rs && r.rs_op == RSP_ERROR && !r.ms && !r.rel,
        "OPENING: CleanUnique miss gets RSP_ERROR");
    run_op(.kind(OPK_STASH), .addr(line(33, W_SET)), .full(1));
    expect_done("OPENING: stash");
    chk(r.sa && r.sa_err && !r.dc && !r.ms && !r.rel, "OPENING: stash refused with an error");

    // A miss opens an RO fill that only RO reads join
    run_op(.kind(OPK_CORE), .addr(line(34, W_SET)), .core(2), .req(REQ_READ_SHARED));
    expect_done("OPENING: ReadShared miss");
    chk(r.ms && r.ms_kind == MSK_CORE_RS && r.ms_grant == GNT_RO && tp_gt_free == gt_before,
        $sformatf("OPENING: miss opens an untracked RO fill (grant %0d)", r.ms_grant));
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = r.ms_idx;
    ms_free[r.ms_idx] = 1'b0;
    ms_mergeable = '1;
    ms_class = {P_MSHRS{GNT_RO}};
    run_op(.kind(OPK_CORE), .addr(line(34, W_SET)), .core(1), .req(REQ_READ_SHARED));
    expect_done("OPENING: RO merge");
    chk(r.merge && tp_gt_free == gt_before, "OPENING: RO read merges without a grant entry");
    ms_class = {P_MSHRS{GNT_E}};
    run_op(.kind(OPK_CORE), .addr(line(34, W_SET)), .core(3), .req(REQ_READ_SHARED));
    expect_park("OPENING: RO read against a tracked fill", PK_MSHR);
    ms_lk_hit_p2 = 1'b0;
    ms_mergeable = '0;
    ms_class = '0;
    run_op(.kind(OPK_INSTALL), .addr(line(34, W_SET)), .tgt(4'b0110), .grant(GNT_RO));
    ms_free = '1;

    // After the range recall, presence is cleared with no snoop
    wc_win_recalled[0] = 1'b1;
    run_op(.kind(OPK_CORE), .addr(line(35, W_SET)), .core(1), .req(REQ_READ_SHARED));
    expect_done("OPENING recalled: ReadShared");
    chk(!r.sn && r.dc && r.dc_grant == GNT_RO && r.rel,
        "OPENING recalled: RO without snoop, presence cleared");

    // Probe the window range for presence with a recall scan
    scan_op(MNT_RECALL, W_SET, 8, 9);
    chk(r.mt_ways == 0, $sformatf("OPENING recalled: no presence left in range (ways %b)",
                                  r.mt_ways));
    wc_win_state[0+:WIN_ST_W] = WIN_OPEN;
    run_op(.kind(OPK_CORE), .addr(line(34, W_SET)), .core(0), .req(REQ_READ_SHARED));
    chk(r.dn && !r.sn && r.dc && r.dc_grant == GNT_RO, "OPEN: RO hit");
    run_op(.kind(OPK_CORE), .addr(line(40, 0)), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_grant == GNT_E, "OPEN: a line outside the range is tracked");
    compack(0, r.ms_gidx);
    ms_free = '1;

    // CLOSING tracks reads as S and parks writes and stashes
    $display("tb_isl_tag_pipe: read-only window closing");
    wc_win_state[0+:WIN_ST_W] = WIN_CLOSING;
    wc_win_recalled[0] = 1'b0;
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(1), .req(REQ_READ_UNIQUE));
    expect_park("CLOSING: ReadUnique", PK_WIN);
    chk(!r.wake, "CLOSING: no wake without a close");
    wake_stage = 3;
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(1), .req(REQ_CLEAN_UNIQUE));
    wake_stage = 0;
    expect_park("CLOSING: CleanUnique", PK_WIN);
    chk(r.wake, "close between lookup and park wakes the op");

    // A close seen in any later stage wakes the park too
    for (int stage = 2; stage <= 5; stage++) begin
      wake_stage = stage;
      run_op(.kind(stage % 2 ? OPK_STASH : OPK_CORE), .addr(line(33, W_SET)), .core(2),
             .req(REQ_READ_UNIQUE), .full(1));
      wake_stage = 0;
      expect_park($sformatf("CLOSING: write with the close in P%0d", stage), PK_WIN);
      chk(r.wake, $sformatf("CLOSING: close in P%0d wakes the park", stage));
    end
    run_op(.kind(OPK_STASH), .addr(line(33, W_SET)), .full(1));
    expect_park("CLOSING: stash", PK_WIN);
    chk(!r.sa, "CLOSING: stash not acknowledged");
    run_op(.kind(OPK_CORE), .addr(line(35, W_SET)), .core(1), .req(REQ_READ_SHARED));
    expect_done("CLOSING: ReadShared hit");
    chk(
        r.dc && r.dc_grant == GNT_S && r.dc_home[7:6] == HOME_GRANT &&
            tp_gt_free[r.dc_home[GRANT_W-1:0]] == 1'b0,
        $sformatf("CLOSING: tracked S, never E (grant %0d)", r.dc_grant));
    compack(1, r.dc_home[GRANT_W-1:0]);
    run_op(.kind(OPK_CORE), .addr(line(36, W_SET)), .core(2), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_grant == GNT_S && tp_gt_free[r.ms_gidx] == 1'b0, $sformatf(
        "CLOSING: miss opens a tracked S fill (grant %0d)", r.ms_grant));
    gA = r.ms_gidx;
    ms_lk_hit_p2 = 1'b1;
    ms_lk_idx_p2 = r.ms_idx;
    ms_free[r.ms_idx] = 1'b0;
    ms_mergeable = '1;
    ms_class = {P_MSHRS{GNT_RO}};
    run_op(.kind(OPK_CORE), .addr(line(36, W_SET)), .core(0), .req(REQ_READ_SHARED));
    expect_park("CLOSING: tracked read against an RO fill", PK_MSHR);
    ms_lk_hit_p2 = 1'b0;
    ms_mergeable = '0;
    ms_class = '0;
    compack(2, gA);
    ms_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(32, W_SET)), .core(0), .req(REQ_WRITE_BACK));
    chk(r.dn && r.rs && r.rs_op == RSP_WRITE_STALE, "CLOSING: WriteBack as outside windows");
    wc_win_state = '0;
    @(negedge clk);
    cf_win_en = '0;
    cf_gen = cf_gen + 1;
    repeat (2) @(negedge clk);

    // Back-to-back misses in different banks take different MSHRs
    $display("tb_isl_tag_pipe: back-to-back allocation");
    ms_seen.delete();
    @(negedge clk);
    fe_op_valid_p1 = 1'b1;
    fe_op_kind_p1  = OPK_CORE;
    fe_op_req_p1   = REQ_READ_SHARED;
    fe_op_core_p1  = 3;
    fe_op_part_p1  = 0;
    fe_op_addr_p1  = line(7, 0);
    @(negedge clk);
    fe_op_addr_p1 = line(7, 1);
    @(negedge clk);
    fe_op_addr_p1 = line(7, 2);
    @(negedge clk);
    fe_op_valid_p1 = 1'b0;
    repeat (8) @(negedge clk);
    chk(ms_seen.size() == 3, $sformatf("back-to-back: three MSHRs (%0d)", ms_seen.size()));
    if (ms_seen.size() == 3)
      chk(ms_seen[0] != ms_seen[1] && ms_seen[1] != ms_seen[2] && ms_seen[0] != ms_seen[2],
          "back-to-back: distinct MSHR indices");

    // Unowed CompAck alone, then in the cycle of a parity error
    $display("tb_isl_tag_pipe: unowed CompAck");
    gfree = -1;
    for (int g = 0; g < P_GRANTS; g++) if (tp_gt_free[g]) gfree = g;
    chk(gfree >= 0, "unowed CompAck: a free grant entry to name");
    err_log.delete();
    @(negedge clk);
    xb_sr_valid[2] = 1'b1;
    xb_sr_op[2*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
    xb_sr_home[2*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'(gfree)};
    @(negedge clk);
    xb_sr_valid = '0;
    repeat (6) @(negedge clk);
    chk(err_log.size() == 1 && err_log[0].kind == ERR_PROTO && err_log[0].info == proto_info(
        2, SRSP_COMP_ACK, 0, HOME_GRANT, gfree), $sformatf(
        "unowed CompAck: one protocol event with its home tag (%0d events, first %h)",
        err_log.size(),
        err_log.size() ? err_log[0].info : 0
        ));

    // The parity error is seen in P3 in the cycle the CompAck reaches the error port
    err_log.delete();
    dut.u_arrays.g_bank[PROTO_SET%4].u_tag_ram.ram_mem[PROTO_SET/4][0] ^= 1'b1;
    ms_free = '1;
    @(negedge clk);
    fe_op_valid_p1 = 1'b1;
    fe_op_kind_p1 = OPK_CORE;
    fe_op_req_p1 = REQ_READ_SHARED;
    fe_op_core_p1 = 1;
    fe_op_part_p1 = 0;
    fe_op_addr_p1 = line(9, PROTO_SET);
    xb_sr_valid[3] = 1'b1;
    xb_sr_op[3*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
    xb_sr_home[3*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'(gfree)};
    @(negedge clk);
    fe_op_valid_p1 = 1'b0;
    xb_sr_valid = '0;
    repeat (8) @(negedge clk);
    chk(
        err_log.size() == 2 && err_log[0].kind == ERR_PARITY && err_log[1].kind == ERR_PROTO &&
        err_log[1].info == proto_info(
        3, SRSP_COMP_ACK, 0, HOME_GRANT, gfree), $sformatf(
        "CompAck beside a parity error: parity then protocol event (%0d events)", err_log.size()));
    chk(err_log.size() == 2 && err_log[0].cycle == err_log[1].cycle - 1,
        "CompAck beside a parity error: protocol event one cycle later");

    // A scan and an action meet a fill still pending in their set
    $display("tb_isl_tag_pipe: maintenance beside a pending fill");
    ms_free = '1;
    sn_free = '1;
    wb_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(20, FILL_SET)), .core(1), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_grant == GNT_E, "pending fill: miss opens an MSHR");
    fill_way  = r.ms_way;
    fill_gidx = r.ms_gidx;
    scan_op(MNT_INVALIDATE, FILL_SET, 5, 5);
    chk(r.mt_ways == 0, $sformatf("pending fill: scan skips the pending way (ways %b)", r.mt_ways));
    act_op(MNT_INVALIDATE, FILL_SET, fill_way, 5, 5);
    chk(r.mt_retry && !r.wb && !r.sn && !r.rel, "pending fill: action on the pending way retries");
    compack(1, fill_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(20, FILL_SET)), .tgt(4'b0010), .grant(GNT_E));
    ms_free = '1;
    scan_op(MNT_INVALIDATE, FILL_SET, 5, 5);
    chk(r.mt_ways == (1 << fill_way), $sformatf(
        "installed fill: scan reports its way (ways %b)", r.mt_ways));

    // RECALL of the owner brings dirty data back into the array
    act_op(MNT_RECALL, FILL_SET, fill_way, 5, 5);
    chk(r.sn && r.sn_op == SNP_INV && r.sn_tgt == 4'b0010 && r.sn_addr == line(20, FILL_SET
        ) && r.sn_way == fill_way && !r.sn_victim && !r.mt_retry && !r.wb, $sformatf(
        "RECALL of the owner: SnpInv to core 1 (tgt %b way %0d)", r.sn_tgt, r.sn_way));
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(line(20, FILL_SET)), .tgt(4'b0010), .snp(SNP_INV),
           .hasdata(1));
    chk(r.dc && r.dc_op == DC_WR && r.dc_way == fill_way, "RECALL completion writes the data");
    scan_op(MNT_RECALL, FILL_SET, 5, 5);
    chk(r.mt_ways == 0, "RECALL completion clears the presence bits");
    scan_op(MNT_CLEAN, FILL_SET, 5, 5);
    chk(r.mt_ways == (1 << fill_way), "RECALL completion leaves the line LLC dirty");

    // A CleanUnique hit promotes its line, so the next miss in the set evicts another way
    // Way 0 of this set still waits for the fill of the back-to-back case, so lines land in 1 up.
    $display("tb_isl_tag_pipe: hit promotion by CleanUnique");
    ms_free = '1;
    for (int t = 1; t < P_WAYS; t++) begin
      run_op(.kind(OPK_CORE), .addr(line(t, HIT_SET)), .core(0), .req(REQ_READ_SHARED));
      chk(r.ms && r.ms_way == t, $sformatf("filling set %0d: way %0d (way %0d)", HIT_SET, t,
                                           r.ms_way));
      compack(0, r.ms_gidx);
      run_op(.kind(OPK_INSTALL), .addr(line(t, HIT_SET)), .tgt(4'b0001), .grant(GNT_S));
      ms_free = '1;
    end
    run_op(.kind(OPK_CORE), .addr(line(1, HIT_SET)), .core(0), .req(REQ_CLEAN_UNIQUE));
    expect_done("CleanUnique hit by the holder");
    chk(r.rs && r.rs_op == RSP_GRANT, "CleanUnique hit by the holder: dataless grant");
    compack(0, r.rs_home[GRANT_W-1:0]);
    run_op(.kind(OPK_CORE), .addr(line(P_WAYS + 1, HIT_SET)), .core(1),
           .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way == 2, $sformatf(
        "miss after the promotion: victim way 2, not the promoted way 1 (way %0d)", r.ms_way));

    // A full-line stash over S holders writes in its own pass and recalls them from an entry
    $display("tb_isl_tag_pipe: one-pass stash recall");
    ms_free = '1;
    sn_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(1, 1)), .core(0), .req(REQ_READ_SHARED));
    chk(r.ms && r.ms_way != 0, "stash recall set: miss avoids the pending way 0");
    compack(0, r.ms_gidx);
    run_op(.kind(OPK_INSTALL), .addr(line(1, 1)), .tgt(4'b0011), .grant(GNT_S));
    ms_free = '1;
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    expect_done("full stash over S holders");
    chk(
        r.sn && !r.sn_victim && r.sn_stash && r.sn_op == SNP_INV && r.sn_tgt == 4'b0011 &&
            r.sn_addr == line(
        1, 1) && r.sn_stag == 33 && !r.sn_wb_valid, $sformatf(
        "full stash over S holders: SnpInv to both from a stash entry (tgt %b)", r.sn_tgt));
    chk(r.dc && r.dc_op == DC_WR && r.dc_addr == line(1, 1) && r.sn_way == r.dc_way,
        "full stash over S holders: line written in the same pass");
    chk(!r.sa && !r.ms && !r.wb && !r.rs && r.rel,
        "full stash over S holders: no acknowledgment at P5, state written");
    fill_way = r.dc_way;
    sn_free  = '1;
    scan_op(MNT_RECALL, 1, 0, 0);
    chk(r.mt_ways == 0, "full stash over S holders: every presence bit cleared");
    scan_op(MNT_CLEAN, 1, 0, 0);
    chk(r.mt_ways == (1 << fill_way), "full stash over S holders: line LLC dirty");

    // A read after the recall finds no holder, so the line is granted E with no snoop
    run_op(.kind(OPK_CORE), .addr(line(1, 1)), .core(2), .req(REQ_READ_SHARED));
    expect_done("read after the stash recall");
    chk(r.dc && r.dc_op == DC_RD && r.dc_grant == GNT_E && !r.sn,
        "read after the stash recall: E with no snoop");
    compack(2, r.dc_home[GRANT_W-1:0]);

    // Over an exclusive owner the stash also takes one pass and clears ownership
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    expect_done("full stash over the owner");
    chk(r.sn && r.sn_stash && r.sn_tgt == 4'b0100 && r.dc && r.dc_op == DC_WR && !r.sa,
        "full stash over the owner: SnpInv to the owner, line written, no ack at P5");
    sn_free = '1;
    run_op(.kind(OPK_CORE), .addr(line(1, 1)), .core(2), .req(REQ_WRITE_BACK));
    chk(r.rs && r.rs_op == RSP_WRITE_STALE && !r.wb,
        "WriteBack after the stash recall: no owner left, WriteStale");

    // A partial stash over a holder still recalls first and merges in a second pass
    run_op(.kind(OPK_CORE), .addr(line(1, 1)), .core(3), .req(REQ_READ_SHARED));
    chk(r.dc && r.dc_grant == GNT_E, "partial stash set-up: core 3 owner");
    compack(3, r.dc_home[GRANT_W-1:0]);
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(0));
    expect_park("partial stash over the owner", PK_LINE);
    chk(r.sn && !r.sn_stash && !r.sn_victim && r.sn_tgt == 4'b1000 && !r.sa,
        "partial stash over the owner: recall entry, no write");
    sn_free = '1;
    run_op(.kind(OPK_SNP_DONE), .addr(line(1, 1)), .tgt(4'b1000), .snp(SNP_INV), .hasdata(1));
    chk(r.dc && r.dc_op == DC_WR && !r.sa, "partial stash recall: returned data written");
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(0));
    expect_done("partial stash replay");
    chk(r.dc && r.dc_op == DC_MERGE && r.sa && !r.sa_err && r.sa_tag == 33 && !r.sn,
        "partial stash replay: merged and acknowledged at P5");

    // A holder that owes CompAck makes even a full stash wait
    run_op(.kind(OPK_CORE), .addr(line(1, 1)), .core(1), .req(REQ_READ_SHARED));
    chk(r.dc && r.dc_grant == GNT_E, "grant park set-up: core 1 owner");
    gA = r.dc_home[GRANT_W-1:0];
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    expect_park("full stash over a holder owing CompAck", PK_GRANT);
    chk(!r.sn, "full stash over a holder owing CompAck: no snoop");
    compack(1, gA);

    // With no snoop entry left the full stash parks on the entries
    sn_free = '0;
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    expect_park("full stash with no snoop entry", PK_SNP);
    chk(!r.sn && !r.dc, "full stash with no snoop entry: nothing written");
    sn_free = '1;

    // The snoop engine acknowledges only in a cycle where P5 does not
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    chk(r.sn && r.sn_stash, "ack sharing set-up: stash recall of core 1");
    sn_free = '1;
    @(negedge clk);
    sn_sa_valid = 1'b1;
    sn_sa_tag   = 6'd5;
    sn_sa_addr  = line(7, 2);
    #1;
    chk(tp_sa_valid && tp_sa_tag == 6'd5 && !tp_sa_err && sn_sa_ready,
        "snoop engine acknowledgment passes with no error when P5 is quiet");
    chk(tp_sa_addr == line(7, 2), "snoop engine acknowledgment passes its line");
    run_op(.kind(OPK_STASH), .addr(line(1, 1)), .full(1));
    chk(r.sa && r.sa_tag == 33 && !r.sa_ready,
        "P5 acknowledgment goes first and holds the snoop engine back");
    chk(r.sa_addr == line(1, 1), "P5 acknowledgment carries its own line");
    #1;
    chk(tp_sa_valid && tp_sa_tag == 6'd5 && sn_sa_ready,
        "snoop engine acknowledgment goes in the next quiet cycle");
    sn_sa_valid  = 1'b0;

    // A snoop release in any stage between lookup and park wakes a line park
    sn_lk_hit_p2 = 1'b1;
    for (int stage = 2; stage <= 5; stage++) begin
      sn_rel_stage = stage;
      run_op(.kind(OPK_CORE), .addr(line(6, 8)), .core(1), .req(REQ_READ_SHARED));
      expect_park($sformatf("line released in P%0d", stage), PK_LINE);
      chk(r.wake, $sformatf("line released in P%0d: park woken", stage));
    end
    sn_rel_stage = 0;
    sn_lk_hit_p2 = 1'b0;
    prefetch_cases();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_tag_pipe FAILED");
    $finish;
  end

endmodule
