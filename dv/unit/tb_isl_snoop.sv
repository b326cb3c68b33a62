// Snoop engine unit test

module tb_isl_snoop;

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

  localparam SNOOPS = 3000;
  localparam RESET_AT = 1200;
  localparam MAX_CYCLES = 200000;
  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;
  localparam LINES_PER_PAGE = 64;
  localparam RANGE_PCT = 2;
  localparam RANGE_ACK_MAX = 150;

  // Design ports
  logic clk;
  logic rst_n;
  wire [P_SNPS-1:0] sn_free;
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
  logic [LINE_W-1:0] tp_lk_addr_p1;
  wire sn_lk_hit_p2;
  wire [P_WAYS-1:0] sn_lk_wmask_p2;
  wire sn_rel_valid;
  wire [LINE_W-1:0] sn_rel_addr;
  wire [P_CORES-1:0] sn_snp_tgt;
  logic [P_CORES-1:0] xb_snp_acc;
  wire [SNP_OP_W-1:0] sn_snp_op;
  wire [LINE_W-1:0] sn_snp_addr;
  wire [LINE_W-1:0] sn_snp_limit;
  wire [HOME_LOCAL_W-1:0] sn_snp_home;
  logic [P_CORES-1:0] xb_sr_valid;
  logic [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  logic [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  logic xb_wd_valid;
  logic [CORE_W-1:0] xb_wd_core;
  logic [HOME_LOCAL_W-1:0] xb_wd_home;
  logic xb_wd_beat;
  logic xb_wd_last;
  logic xb_wd_poison;
  logic [BEAT_BITS-1:0] xb_wd_data;
  logic wc_rs_valid;
  wire sn_rs_ready;
  logic [SNP_OP_W-1:0] wc_rs_op;
  logic [WIN_IDX_W-1:0] wc_rs_win;
  logic [PAGE_W-1:0] wc_rs_base;
  logic [PAGE_W-1:0] wc_rs_limit;
  wire sn_rs_done;
  wire [WIN_IDX_W-1:0] sn_rs_win;
  wire sn_cp_valid;
  logic fe_cp_ready;
  wire [LINE_W-1:0] sn_cp_addr;
  wire [SNP_OP_W-1:0] sn_cp_op;
  wire [P_CORES-1:0] sn_cp_tgt;
  wire sn_cp_hasdata;
  wire [LINE_BITS-1:0] sn_cp_data;
  wire [1:0] sn_cp_poison;
  wire sn_wb_valid;
  wire [WB_W-1:0] sn_wb_idx;
  wire sn_wb_hasdata;
  wire [LINE_BITS-1:0] sn_wb_data;
  wire [1:0] sn_wb_poison;
  wire sn_sa_valid;
  logic sn_sa_ready;
  wire [STASH_TAG_W-1:0] sn_sa_tag;
  wire [LINE_W-1:0] sn_sa_addr;
  wire sn_snp_wait;
  logic of_snp_sel;
  logic snp_wait_q;
  wire sn_err_valid;
  wire [2:0] sn_err_kind;
  wire [LINE_W-1:0] sn_err_addr;
  wire [15:0] sn_err_info;
  wire sn_err_more;

  isl_snoop #(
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .sn_free             (sn_free),
      .tp_sn_alloc_valid   (tp_sn_alloc_valid),
      .tp_sn_alloc_idx     (tp_sn_alloc_idx),
      .tp_sn_alloc_op      (tp_sn_alloc_op),
      .tp_sn_alloc_tgt     (tp_sn_alloc_tgt),
      .tp_sn_alloc_addr    (tp_sn_alloc_addr),
      .tp_sn_alloc_way     (tp_sn_alloc_way),
      .tp_sn_alloc_victim  (tp_sn_alloc_victim),
      .tp_sn_alloc_wb_valid(tp_sn_alloc_wb_valid),
      .tp_sn_alloc_wb_idx  (tp_sn_alloc_wb_idx),
      .tp_sn_alloc_stash   (tp_sn_alloc_stash),
      .tp_sn_alloc_stag    (tp_sn_alloc_stag),
      .tp_lk_addr_p1       (tp_lk_addr_p1),
      .sn_lk_hit_p2        (sn_lk_hit_p2),
      .sn_lk_wmask_p2      (sn_lk_wmask_p2),
      .sn_rel_valid        (sn_rel_valid),
      .sn_rel_addr         (sn_rel_addr),
      .sn_snp_tgt          (sn_snp_tgt),
      .xb_snp_acc          (xb_snp_acc),
      .sn_snp_op           (sn_snp_op),
      .sn_snp_addr         (sn_snp_addr),
      .sn_snp_limit        (sn_snp_limit),
      .sn_snp_home         (sn_snp_home),
      .sn_snp_wait         (sn_snp_wait),
      .of_snp_sel          (of_snp_sel),
      .xb_sr_valid         (xb_sr_valid),
      .xb_sr_op            (xb_sr_op),
      .xb_sr_home          (xb_sr_home),
      .xb_wd_valid         (xb_wd_valid),
      .xb_wd_core          (xb_wd_core),
      .xb_wd_home          (xb_wd_home),
      .xb_wd_beat          (xb_wd_beat),
      .xb_wd_last          (xb_wd_last),
      .xb_wd_poison        (xb_wd_poison),
      .xb_wd_data          (xb_wd_data),
      .wc_rs_valid         (wc_rs_valid),
      .sn_rs_ready         (sn_rs_ready),
      .wc_rs_op            (wc_rs_op),
      .wc_rs_win           (wc_rs_win),
      .wc_rs_base          (wc_rs_base),
      .wc_rs_limit         (wc_rs_limit),
      .sn_rs_done          (sn_rs_done),
      .sn_rs_win           (sn_rs_win),
      .sn_cp_valid         (sn_cp_valid),
      .fe_cp_ready         (fe_cp_ready),
      .sn_cp_addr          (sn_cp_addr),
      .sn_cp_op            (sn_cp_op),
      .sn_cp_tgt           (sn_cp_tgt),
      .sn_cp_hasdata       (sn_cp_hasdata),
      .sn_cp_data          (sn_cp_data),
      .sn_cp_poison        (sn_cp_poison),
      .sn_wb_valid         (sn_wb_valid),
      .sn_wb_idx           (sn_wb_idx),
      .sn_wb_hasdata       (sn_wb_hasdata),
      .sn_wb_data          (sn_wb_data),
      .sn_wb_poison        (sn_wb_poison),
      .sn_sa_valid         (sn_sa_valid),
      .sn_sa_ready         (sn_sa_ready),
      .sn_sa_tag           (sn_sa_tag),
      .sn_sa_addr          (sn_sa_addr),
      .sn_err_valid        (sn_err_valid),
      .sn_err_kind         (sn_err_kind),
      .sn_err_addr         (sn_err_addr),
      .sn_err_info         (sn_err_info),
      .sn_err_more         (sn_err_more)
  );

  // One snoop entry as the reference model sees it
  localparam ST_FREE = 0;
  localparam ST_NEW = 1;
  localparam ST_OPEN = 2;
  localparam ST_SILENT = 3;

  typedef struct {
    int state;
    logic [SNP_OP_W-1:0] op;
    logic [P_CORES-1:0] tgt;
    logic [LINE_W-1:0] line;
    logic [WAY_W-1:0] way;
    logic victim;
    logic to_wb;
    logic stash;
    logic [STASH_TAG_W-1:0] stag;
    logic [WB_W-1:0] wb_idx;
    int data_core;
    logic [LINE_BITS-1:0] data;
    logic [1:0] poison;
    logic [P_CORES-1:0] snooped;
    logic [P_CORES-1:0] acked;
    int beats_in;
  } entry_t;

  typedef struct {
    int due;
    int idx;
    logic [SRSP_OP_W-1:0] op;
  } srsp_t;

  typedef struct {
    int due;
    int idx;
    int core;
    int beat;
  } wdat_t;

  entry_t ent[P_SNPS];
  srsp_t srsp_q[P_CORES][$];
  wdat_t wdat_q[$];

  logic lk_check;
  logic lk_must_hit;
  logic lk_may_hit;
  logic [P_WAYS-1:0] lk_must_mask;
  logic [P_WAYS-1:0] lk_may_mask;
  logic rel_exp;
  logic [LINE_W-1:0] rel_addr_exp;

  int cycle;
  int errors;
  int checks;
  int made;
  int done;
  int late_data;
  int partial_snp;
  int victims_sent;
  int silent_frees;
  int stash_acks;
  int stash_dropped;
  logic in_reset;

  // Range snoop as the reference model sees it
  logic rs_active;
  logic rs_taken;
  logic [SNP_OP_W-1:0] rs_op;
  logic [WIN_IDX_W-1:0] rs_win;
  logic [LINE_W-1:0] rs_first;
  logic [LINE_W-1:0] rs_last;
  logic [P_CORES-1:0] rs_sent;
  logic [P_CORES-1:0] rs_acked;
  int rs_ack_at[P_CORES];
  int rs_last_ack;
  int rs_hold_core;
  int ranges_made;
  int ranges_done;
  int lines_during_range;
  int line_offers_beside_range;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Lines from a few sets so that set matches are common
  // Expected ERR_PROTO_INFO: core, SRSP op, WDAT, SRSP, then the home tag without its slice
  function automatic logic [15:0] proto_info(input int core, input int op, input bit wdat,
                                             input int kind, input int index);
    return {3'(core), 3'(op), wdat, !wdat, 2'(kind), 6'(index)};
  endfunction

  // Drive one cycle of stray messages and check the event two cycles later
  task automatic stray_cycle(input logic [P_CORES-1:0] line_cores,
                             input logic [P_CORES-1:0] range_cores, input bit beat,
                             input int beat_core, input int beat_kind, input logic [15:0] want,
                             input bit want_more, input string what);
    @(posedge clk);
    #1 idle_inputs();
    for (int c = 0; c < P_CORES; c++) begin
      if (line_cores[c]) begin
        xb_sr_valid[c] = 1'b1;
        xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = SRSP_ACK;
        xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_SNOOP, 6'(c + 1)};
      end
      if (range_cores[c]) begin
        xb_sr_valid[c] = 1'b1;
        xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = SRSP_RANGE_ACK;
        xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_RANGE, 6'(c + 9)};
      end
    end
    if (beat) begin
      xb_wd_valid = 1'b1;
      xb_wd_core  = CORE_W'(beat_core);
      xb_wd_home  = {2'(beat_kind), 6'(beat_core + 17)};
      xb_wd_beat  = 1'b0;
    end
    @(posedge clk);
    #1 idle_inputs();
    @(posedge clk);
    #1;
    checks++;
    if (!sn_err_valid || sn_err_info != want || sn_err_more != want_more)
      fail($sformatf(
           "%s: error %b info %h more %b, expected info %h more %b",
           what,
           sn_err_valid,
           sn_err_info,
           sn_err_more,
           want,
           want_more
           ));
    @(posedge clk);
    #1;
    checks++;
    if (sn_err_valid || sn_free != '1)
      fail($sformatf("%s: event repeated or engine changed", what));
  endtask

  // The lowest core's message is logged, an SRSP message ahead of a beat of the same core, and
  // the event is flagged when further messages were dropped beside it
  task automatic several_dropped();
    int hi;
    hi = P_CORES - 1;
    stray_cycle(P_CORES'(1) << hi, '0, 1'b1, 0, HOME_GRANT, proto_info(0, 0, 1, HOME_GRANT, 17),
                1'b1, "acknowledgment and a beat with a grant home");
    stray_cycle('0, '0, 1'b1, hi, HOME_GRANT, proto_info(hi, 0, 1, HOME_GRANT, hi + 17), 1'b0,
                "beat with a grant home");
    stray_cycle('0, '0, 1'b1, 0, HOME_RANGE, proto_info(0, 0, 1, HOME_RANGE, 17), 1'b0,
                "beat with a range home");
    if (P_CORES > 1) begin
      stray_cycle(P_CORES'(1) << hi, P_CORES'(1), 1'b0, 0, 0, proto_info(
                  0, SRSP_RANGE_ACK, 0, HOME_RANGE, 9), 1'b1,
                  "line acknowledgment beside a lower range acknowledgment");
      stray_cycle(P_CORES'(3), '0, 1'b0, 0, 0, proto_info(0, SRSP_ACK, 0, HOME_SNOOP, 1), 1'b1,
                  "acknowledgments of two cores");
      stray_cycle(P_CORES'(1), '0, 1'b1, 0, HOME_RANGE, proto_info(0, SRSP_ACK, 0, HOME_SNOOP, 1),
                  1'b1, "acknowledgment ahead of a beat of the same core");
    end
  endtask

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    line = '0;
    line[SET_W+:6] = $urandom;
    line[2:0] = $urandom;
    return line;
  endfunction

  // First line of the base page and last line of the limit page
  function automatic logic [LINE_W-1:0] page_first_line(input logic [PAGE_W-1:0] page);
    return LINE_W'(page) * LINES_PER_PAGE;
  endfunction

  function automatic logic [LINE_W-1:0] page_last_line(input logic [PAGE_W-1:0] page);
    return LINE_W'(page) * LINES_PER_PAGE + LINES_PER_PAGE - 1;
  endfunction

  function automatic logic line_open(input logic [LINE_W-1:0] line);
    for (int i = 0; i < P_SNPS; i++)
    if (ent[i].state != ST_FREE && ent[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic stag_open(input logic [STASH_TAG_W-1:0] stag);
    for (int i = 0; i < P_SNPS; i++)
    if (ent[i].state != ST_FREE && ent[i].stash && ent[i].stag == stag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic entry_complete(input int i);
    return (ent[i].acked == ent[i].tgt) && (ent[i].data_core < 0 || ent[i].beats_in == 2);
  endfunction

  // Clear the model after a reset
  task automatic clear_model();
    for (int i = 0; i < P_SNPS; i++) ent[i].state = ST_FREE;
    for (int c = 0; c < P_CORES; c++) srsp_q[c].delete();
    wdat_q.delete();
    lk_check = 1'b0;
    rel_exp = 1'b0;
    rs_active = 1'b0;
    rs_taken = 1'b0;
    rs_sent = '0;
    rs_acked = '0;
    wc_rs_valid = 1'b0;
  endtask

  // Ask for a range snoop now and then, and hold the request until it is taken
  task automatic drive_range();
    if (rs_taken) wc_rs_valid = 1'b0;
    rs_taken = 1'b0;
    if (wc_rs_valid || rs_active || made >= SNOOPS || $urandom % 100 >= RANGE_PCT) return;
    wc_rs_valid = 1'b1;
    wc_rs_op = ($urandom % 2) ? SNP_RANGE_INV : SNP_RANGE_RECALL;
    wc_rs_win = $urandom;
    wc_rs_base = $urandom;
    wc_rs_limit = wc_rs_base + $urandom % 16;
  endtask

  // Take the range snoop into the model at the edge
  task automatic range_edge();
    if (wc_rs_valid && sn_rs_ready) begin
      checks++;
      if (rs_active) fail("range snoop taken while another is in progress");
      rs_active = 1'b1;
      rs_op = wc_rs_op;
      rs_win = wc_rs_win;
      rs_first = page_first_line(wc_rs_base);
      rs_last = page_last_line(wc_rs_limit);
      rs_sent = '0;
      rs_acked = '0;
      rs_hold_core = ($urandom % 2) ? int'($urandom % P_CORES) : -1;
      ranges_made++;
      rs_taken = 1'b1;
    end
  endtask

  task automatic idle_inputs();
    tp_sn_alloc_valid = 1'b0;
    tp_sn_alloc_stash = 1'b0;
    tp_sn_alloc_stag = '0;
    xb_snp_acc = '0;
    of_snp_sel = 1'b0;
    xb_sr_valid = '0;
    xb_wd_valid = 1'b0;
    fe_cp_ready = 1'b0;
    sn_sa_ready = 1'b0;
  endtask

  // Allocate one entry with random targets
  task automatic try_alloc();
    int idx;
    logic [P_SNPS-1:0] candidates;
    entry_t e;
    candidates = sn_free;
    for (int i = 0; i < P_SNPS; i++) if (ent[i].state != ST_FREE) candidates[i] = 1'b0;
    if (candidates == '0 || made >= SNOOPS) return;
    do idx = $urandom % P_SNPS; while (!candidates[idx]);
    do e.line = random_line(); while (line_open(e.line));
    e.op  = ($urandom % 2) ? SNP_INV : SNP_SHARED;
    e.tgt = $urandom;
    if ($urandom % 8 == 0) e.tgt = '0;
    e.way = $urandom;
    e.victim = ($urandom % 10) < 3;
    e.to_wb = e.victim && (($urandom % 10) < 7);

    // A full-line stash over held lines recalls every holder with SnpInv
    e.stash = !e.victim && (($urandom % 10) < 3);
    if (e.stash) begin
      e.op = SNP_INV;
      if (e.tgt == '0) e.tgt = P_CORES'(1) << ($urandom % P_CORES);
      do e.stag = $urandom; while (stag_open(e.stag));
    end else begin
      e.stag = '0;
    end
    e.wb_idx = idx;
    e.data_core = -1;
    if (e.tgt != '0 && $urandom % 2) begin
      do e.data_core = $urandom % P_CORES; while (!e.tgt[e.data_core]);
    end
    for (int w = 0; w < LINE_BITS / 32; w++) e.data[w*32+:32] = $urandom;
    e.poison[0] = ($urandom % 100) < 5;
    e.poison[1] = ($urandom % 100) < 5;
    e.snooped = '0;
    e.acked = '0;
    e.beats_in = 0;
    e.state = ST_NEW;
    ent[idx] = e;
    made++;

    tp_sn_alloc_valid = 1'b1;
    tp_sn_alloc_idx = idx;
    tp_sn_alloc_op = e.op;
    tp_sn_alloc_tgt = e.tgt;
    tp_sn_alloc_addr = e.line;
    tp_sn_alloc_way = e.way;
    tp_sn_alloc_victim = e.victim;
    tp_sn_alloc_wb_valid = e.to_wb;
    tp_sn_alloc_wb_idx = e.wb_idx;
    tp_sn_alloc_stash = e.stash;
    tp_sn_alloc_stag = e.stag;
  endtask

  // Compute the lookup answer expected next cycle
  task automatic set_lookup();
    logic [LINE_W-1:0] line;
    int pick = $urandom % P_SNPS;
    line = (ent[pick].state != ST_FREE && $urandom % 4 != 0) ? ent[pick].line : random_line();
    tp_lk_addr_p1 = line;
    lk_check = 1'b1;
    lk_must_hit = 1'b0;
    lk_may_hit = 1'b0;
    lk_must_mask = '0;
    lk_may_mask = '0;
    for (int i = 0; i < P_SNPS; i++) begin
      if (ent[i].state == ST_OPEN || ent[i].state == ST_SILENT) begin
        if (ent[i].line[SET_W-1:0] == line[SET_W-1:0]) begin
          lk_may_mask[ent[i].way] = 1'b1;
          if (ent[i].state == ST_OPEN) lk_must_mask[ent[i].way] = 1'b1;
        end
        if (ent[i].line == line) begin
          lk_may_hit = 1'b1;
          if (ent[i].state == ST_OPEN) lk_must_hit = 1'b1;
        end
      end
    end
  endtask

  // Drive the response lanes from the L2 models
  task automatic drive_responses();
    for (int c = 0; c < P_CORES; c++) begin
      xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = SRSP_COMP_ACK;
      xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_GRANT, 6'($urandom)};
      if (srsp_q[c].size() > 0 && srsp_q[c][0].due <= cycle) begin
        srsp_t r = srsp_q[c].pop_front();
        xb_sr_valid[c] = 1'b1;
        xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = r.op;
        xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_SNOOP, 6'(r.idx)};
        ent[r.idx].acked[c] = 1'b1;
      end else if (rs_active && rs_sent[c] && !rs_acked[c] && rs_ack_at[c] <= cycle) begin
        xb_sr_valid[c] = 1'b1;
        xb_sr_op[c*SRSP_OP_W+:SRSP_OP_W] = SRSP_RANGE_ACK;
        xb_sr_home[c*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_RANGE, 6'(rs_win)};
        rs_acked[c] = 1'b1;
        rs_last_ack = cycle;
      end else if ($urandom % 20 == 0) begin
        xb_sr_valid[c] = 1'b1;
      end
    end

    // Send one data beat, or another unit's beat now and then
    xb_wd_home   = {HOME_WBUF, 6'($urandom)};
    xb_wd_beat   = $urandom;
    xb_wd_data   = {8{$urandom}};
    xb_wd_poison = 1'b0;
    xb_wd_core   = $urandom;
    for (int q = 0; q < wdat_q.size(); q++) begin
      if (wdat_q[q].due <= cycle && (wdat_q[q].beat == 0 || ent[wdat_q[q].idx].beats_in == 1)) begin
        wdat_t w = wdat_q[q];
        wdat_q.delete(q);
        xb_wd_valid  = 1'b1;
        xb_wd_home   = {HOME_SNOOP, 6'(w.idx)};
        xb_wd_core   = w.core;
        xb_wd_beat   = w.beat;
        xb_wd_last   = (w.beat == 1);
        xb_wd_poison = ent[w.idx].poison[w.beat];
        xb_wd_data   = ent[w.idx].data[w.beat*BEAT_BITS+:BEAT_BITS];
        ent[w.idx].beats_in++;
        if (w.beat == 1 && ent[w.idx].acked == ent[w.idx].tgt) late_data++;
        break;
      end
    end
    if (!xb_wd_valid && $urandom % 20 == 0) xb_wd_valid = 1'b1;
  endtask

  // Check one completion against the model
  task automatic check_result(input int idx, input logic is_wb);
    entry_t e = ent[idx];
    checks++;
    if (!entry_complete(idx))
      fail($sformatf(
           "entry %0d completed early: acked %b of %b, %0d beats", idx, e.acked, e.tgt, e.beats_in
           ));
    if (is_wb) begin
      if (!e.to_wb || sn_wb_idx != e.wb_idx || sn_wb_hasdata != (e.data_core >= 0) ||
          (e.data_core >= 0 && (sn_wb_data != e.data || sn_wb_poison != e.poison)))
        fail($sformatf("victim result for line %h wrong", e.line));
      victims_sent++;
    end else begin
      if (e.stash) fail($sformatf("stash recall of line %h sent a completion op", e.line));
      if (e.victim || sn_cp_addr != e.line || sn_cp_op != e.op || sn_cp_tgt != e.tgt ||
          sn_cp_hasdata != (e.data_core >= 0) ||
          (e.data_core >= 0 && (sn_cp_data != e.data || sn_cp_poison != e.poison)))
        fail($sformatf("completion op for line %h wrong", e.line));
    end
    rel_exp = 1'b1;
    rel_addr_exp = e.line;
    ent[idx].state = ST_FREE;
    done++;
    if (rs_active) lines_during_range++;
  endtask

  // Check every shown snoop was announced a cycle ahead on sn_snp_wait
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      checks++;
      if (sn_snp_tgt != '0 && !snp_wait_q)
        fail($sformatf("snoop to %b shown without sn_snp_wait the cycle before", sn_snp_tgt));
    end
    snp_wait_q <= rst_n && sn_snp_wait;
  end

  // Account for everything that happens at the coming edge
  task automatic observe_edge();
    int cp_idx;
    rel_exp = 1'b0;

    // Snoops delivered to cores
    if (xb_snp_acc != '0 && (sn_snp_tgt & ~xb_snp_acc) != '0) partial_snp++;
    if (sn_snp_home[HOME_IDX_W+:HOME_KIND_W] == HOME_RANGE) begin
      for (int c = 0; c < P_CORES; c++) begin
        if (xb_snp_acc[c]) begin
          checks++;
          if (!rs_active || rs_sent[c] || sn_snp_op != rs_op || sn_snp_addr != rs_first ||
              sn_snp_limit != rs_last || sn_snp_home[HOME_IDX_W-1:0] != HOME_IDX_W'(rs_win))
            fail($sformatf(
                 "range snoop to core %0d: op %0d %h..%h home %h",
                 c,
                 sn_snp_op,
                 sn_snp_addr,
                 sn_snp_limit,
                 sn_snp_home
                 ));
          rs_sent[c]   = 1'b1;
          rs_ack_at[c] = cycle + 1 + $urandom % RANGE_ACK_MAX;
        end
      end
    end
    for (int c = 0; c < P_CORES; c++) begin
      if (sn_snp_home[HOME_IDX_W+:HOME_KIND_W] == HOME_RANGE) break;
      if (rs_active && rs_sent != '1 && xb_snp_acc[c]) line_offers_beside_range++;
      if (xb_snp_acc[c]) begin
        int idx = sn_snp_home[SNP_W-1:0];
        srsp_t r;
        checks++;
        if (ent[idx].state != ST_OPEN || !ent[idx].tgt[c] || ent[idx].snooped[c] ||
            sn_snp_addr != ent[idx].line || sn_snp_op != ent[idx].op ||
            sn_snp_home[HOME_IDX_W+:HOME_KIND_W] != HOME_SNOOP || sn_snp_limit != '0)
          fail($sformatf("snoop to core %0d for entry %0d unexpected", c, idx));
        ent[idx].snooped[c] = 1'b1;
        r.due = cycle + 1 + $urandom % 12;
        r.idx = idx;
        r.op = (ent[idx].data_core == c) ? SRSP_ACK_DATA : SRSP_ACK;
        srsp_q[c].push_back(r);
        if (ent[idx].data_core == c) begin
          wdat_t w;
          w.idx  = idx;
          w.core = c;
          w.beat = 0;
          w.due  = cycle + 1 + $urandom % 25;
          wdat_q.push_back(w);
          w.beat = 1;
          w.due  = w.due + $urandom % 25;
          wdat_q.push_back(w);
        end
      end
    end

    // Results leaving the engine
    if (sn_cp_valid && fe_cp_ready) begin
      cp_idx = -1;
      for (int i = 0; i < P_SNPS; i++)
      if (ent[i].state == ST_OPEN && ent[i].line == sn_cp_addr) cp_idx = i;
      if (cp_idx < 0) fail($sformatf("completion op for unknown line %h", sn_cp_addr));
      else check_result(cp_idx, 1'b0);
    end
    if (sn_sa_valid && sn_sa_ready) begin
      cp_idx = -1;
      for (int i = 0; i < P_SNPS; i++)
      if (ent[i].state == ST_OPEN && ent[i].stash && ent[i].stag == sn_sa_tag) cp_idx = i;
      checks++;
      if (cp_idx < 0) begin
        fail($sformatf("stash acknowledgment with tag %h for no open recall", sn_sa_tag));
      end else begin
        if (!entry_complete(cp_idx))
          fail($sformatf("stash recall %0d acknowledged before every answer and beat", cp_idx));
        if (sn_sa_addr != ent[cp_idx].line)
          fail($sformatf(
               "stash recall %0d acknowledged with line %h, not %h",
               cp_idx,
               sn_sa_addr,
               ent[cp_idx].line
               ));
        if (ent[cp_idx].data_core >= 0) stash_dropped++;
        rel_exp = 1'b1;
        rel_addr_exp = ent[cp_idx].line;
        ent[cp_idx].state = ST_FREE;
        stash_acks++;
        done++;
        if (rs_active) lines_during_range++;
      end
    end
    if (sn_wb_valid) begin
      cp_idx = -1;
      for (int i = 0; i < P_SNPS; i++)
      if (ent[i].state == ST_OPEN && ent[i].to_wb && ent[i].wb_idx == sn_wb_idx) cp_idx = i;
      if (cp_idx < 0) fail("victim result for no complete entry");
      else check_result(cp_idx, 1'b1);
    end

    // Victims without a writeback entry free without a result
    for (int i = 0; i < P_SNPS; i++)
      if (ent[i].state == ST_OPEN && ent[i].victim && !ent[i].to_wb && entry_complete(i))
        ent[i].state = ST_SILENT;
    if (tp_sn_alloc_valid) ent[tp_sn_alloc_idx].state = ST_OPEN;
  endtask

  // Check registered outputs at the start of a cycle
  task automatic check_registered();
    if (lk_check) begin
      checks++;
      if ((lk_must_hit && !sn_lk_hit_p2) || (!lk_may_hit && sn_lk_hit_p2) ||
          ((lk_must_mask & ~sn_lk_wmask_p2) != '0) || ((sn_lk_wmask_p2 & ~lk_may_mask) != '0))
        fail($sformatf(
             "lookup hit %b wmask %h, expected %b..%b %h..%h",
             sn_lk_hit_p2,
             sn_lk_wmask_p2,
             lk_must_hit,
             lk_may_hit,
             lk_must_mask,
             lk_may_mask
             ));
    end
    checks++;
    if (rel_exp) begin
      if (!sn_rel_valid || sn_rel_addr != rel_addr_exp)
        fail($sformatf("release %b %h, expected %h", sn_rel_valid, sn_rel_addr, rel_addr_exp));
    end else if (sn_rel_valid) begin
      int idx = -1;
      for (int i = 0; i < P_SNPS; i++)
      if (ent[i].state == ST_SILENT && ent[i].line == sn_rel_addr) idx = i;
      if (idx < 0) begin
        fail($sformatf("release of line %h with no entry finishing", sn_rel_addr));
      end else begin
        ent[idx].state = ST_FREE;
        silent_frees++;
        done++;
      end
    end
    if (sn_err_valid) fail($sformatf("protocol error reported, info %h", sn_err_info));

    // The range snoop completes one or two cycles after its last acknowledgment
    checks++;
    if (sn_rs_done) begin
      if (!rs_active || rs_acked != '1 || sn_rs_win != rs_win)
        fail($sformatf("range snoop done for window %0d, acknowledged %b", sn_rs_win, rs_acked));
      rs_active = 1'b0;
      ranges_done++;
    end else if (rs_active && rs_acked == '1 && cycle > rs_last_ack + 2) begin
      fail("range snoop not done two cycles after its last acknowledgment");
    end
    if (sn_rs_ready == rs_active)
      fail($sformatf("range ready %b while active %b", sn_rs_ready, rs_active));
    for (int i = 0; i < P_SNPS; i++) begin
      if (ent[i].state == ST_FREE && !sn_free[i]) fail($sformatf("entry %0d not free", i));
      if (ent[i].state == ST_OPEN && sn_free[i]) fail($sformatf("entry %0d free while open", i));
    end
  endtask

  task automatic cycle_body();
    cycle++;
    check_registered();
    idle_inputs();
    if ($urandom % 100 < 40) try_alloc();
    drive_range();
    set_lookup();
    drive_responses();
    fe_cp_ready = ($urandom % 100) < 60;
    sn_sa_ready = ($urandom % 100) < 70;
    of_snp_sel = ($urandom % 100) < 25;
    #2;
    xb_snp_acc = of_snp_sel ? '0 : sn_snp_tgt & P_CORES'({$urandom} & {$urandom});

    // Keep one core short of credits for the range snoop for a while
    if (sn_snp_home[HOME_IDX_W+:HOME_KIND_W] == HOME_RANGE && rs_hold_core >= 0 &&
        $urandom % 64 != 0)
      xb_snp_acc[rs_hold_core] = 1'b0;
    #2;
    observe_edge();
    range_edge();
  endtask

  // Check that reset left every output idle
  task automatic check_reset_state();
    checks++;
    if (sn_free != '1 || sn_snp_tgt != '0 || sn_cp_valid || sn_wb_valid || sn_rel_valid ||
        sn_sa_valid ||
        sn_err_valid || !sn_rs_ready || sn_rs_done)
      fail("outputs not idle after reset");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    made = 0;
    done = 0;
    late_data = 0;
    partial_snp = 0;
    victims_sent = 0;
    silent_frees = 0;
    stash_acks = 0;
    stash_dropped = 0;
    in_reset = 1'b0;
    ranges_made = 0;
    ranges_done = 0;
    lines_during_range = 0;
    line_offers_beside_range = 0;
    rs_last_ack = 0;
    rs_hold_core = -1;
    wc_rs_op = SNP_RANGE_RECALL;
    wc_rs_win = '0;
    wc_rs_base = '0;
    wc_rs_limit = '0;
    tp_lk_addr_p1 = '0;
    xb_sr_op = '0;
    xb_sr_home = '0;
    xb_wd_core = '0;
    xb_wd_home = '0;
    xb_wd_beat = 1'b0;
    xb_wd_last = 1'b0;
    xb_wd_poison = 1'b0;
    xb_wd_data = '0;
    clear_model();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_reset_state();
    $display("tb_isl_snoop: %0d snoops, %0d entries, %0d cores", SNOOPS, P_SNPS, P_CORES);

    // Run traffic with a reset in the middle
    while ((made < SNOOPS || done < made || rs_active || wc_rs_valid) && cycle < MAX_CYCLES) begin
      @(posedge clk);
      #1 cycle_body();
      if (cycle % 2000 == 0)
        $display(
            "tb_isl_snoop: cycle %0d, %0d snoops made, %0d finished, %0d errors",
            cycle,
            made,
            done,
            errors
        );
      if (made == RESET_AT && !in_reset) begin
        in_reset = 1'b1;
        $display("tb_isl_snoop: reset in mid-traffic at cycle %0d with %0d entries open", cycle,
                 made - done);
        @(posedge clk);
        #1 rst_n = 1'b0;
        idle_inputs();
        @(posedge clk);
        #1 check_reset_state();
        done = made;
        if (rs_active) ranges_made--;
        clear_model();
        rst_n = 1'b1;
        cycle_body();
      end
    end

    checks++;
    if (done != made) fail($sformatf("%0d snoops never finished", made - done));
    checks++;
    if (ranges_done != ranges_made || ranges_done == 0 || lines_during_range == 0 ||
        line_offers_beside_range == 0)
      fail($sformatf(
           "%0d of %0d range snoops done, %0d line snoops finished and %0d taken beside them",
           ranges_done,
           ranges_made,
           lines_during_range,
           line_offers_beside_range
           ));
    $display("tb_isl_snoop: %0d range snoops, %0d line snoops finished and %0d taken beside them",
             ranges_done, lines_during_range, line_offers_beside_range);

    // Inject an acknowledgment and a data beat that no entry is owed
    $display("tb_isl_snoop: protocol error injection");
    @(posedge clk);
    #1 idle_inputs();
    xb_sr_valid[P_CORES-1] = 1'b1;
    xb_sr_op[(P_CORES-1)*SRSP_OP_W+:SRSP_OP_W] = SRSP_ACK;
    xb_sr_home[(P_CORES-1)*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_SNOOP, 6'd1};
    @(posedge clk);
    #1 idle_inputs();
    xb_wd_valid = 1'b1;
    xb_wd_core  = '0;
    xb_wd_home  = {HOME_SNOOP, 6'd0};
    xb_wd_beat  = 1'b1;
    @(posedge clk);
    #1 idle_inputs();
    checks++;
    if (!sn_err_valid || sn_err_kind != 3'd5 || sn_err_info != proto_info(
            P_CORES - 1, SRSP_ACK, 0, HOME_SNOOP, 1
        ))
      fail($sformatf(
           "unowed acknowledgment gave error %b kind %0d info %h",
           sn_err_valid,
           sn_err_kind,
           sn_err_info
           ));
    @(posedge clk);
    #1;
    checks++;
    if (!sn_err_valid || sn_err_info != proto_info(0, 0, 1, HOME_SNOOP, 0))
      fail($sformatf("data beat for a free entry gave error %b info %h", sn_err_valid, sn_err_info
           ));
    @(posedge clk);
    #1;
    checks++;
    if (sn_err_valid || sn_free != '1 || sn_cp_valid || sn_wb_valid || sn_snp_tgt != '0)
      fail("dropped messages changed the engine");

    // Drop messages of several cores in one cycle, and beats with a grant or range home
    $display("tb_isl_snoop: several dropped messages in one cycle");
    several_dropped();

    // Announce data from two cores for one line, then complete with the first core's beats
    $display("tb_isl_snoop: second data announcement");
    @(posedge clk);
    #1 idle_inputs();
    tp_sn_alloc_valid = 1'b1;
    tp_sn_alloc_idx = '0;
    tp_sn_alloc_op = SNP_INV;
    tp_sn_alloc_tgt = '0;
    tp_sn_alloc_tgt[0] = 1'b1;
    tp_sn_alloc_tgt[P_CORES-1] = 1'b1;
    tp_sn_alloc_addr = 'h2A;
    tp_sn_alloc_victim = 1'b0;
    tp_sn_alloc_wb_valid = 1'b0;
    @(posedge clk);
    #1 idle_inputs();
    xb_snp_acc = sn_snp_tgt;
    for (int step = 0; step < 6; step++) begin
      @(posedge clk);
      #1 idle_inputs();
      if (step == 0) begin
        xb_sr_valid[0] = 1'b1;
        xb_sr_op[0+:SRSP_OP_W] = SRSP_ACK_DATA;
        xb_sr_home[0+:HOME_LOCAL_W] = {HOME_SNOOP, 6'd0};
      end
      if (step == 1) begin
        xb_sr_valid[P_CORES-1] = 1'b1;
        xb_sr_op[(P_CORES-1)*SRSP_OP_W+:SRSP_OP_W] = SRSP_ACK_DATA;
        xb_sr_home[(P_CORES-1)*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_SNOOP, 6'd0};
      end
      if (step == 2 || step == 3) begin
        xb_wd_valid  = 1'b1;
        xb_wd_core   = '0;
        xb_wd_home   = {HOME_SNOOP, 6'd0};
        xb_wd_beat   = (step == 3);
        xb_wd_last   = (step == 3);
        xb_wd_poison = 1'b0;
        xb_wd_data   = {8{32'hA5A5_0000 + step}};
      end
      if (step == 3) begin
        checks++;
        if (!sn_err_valid || sn_err_info != proto_info(
                P_CORES - 1, SRSP_ACK_DATA, 0, HOME_SNOOP, 0
            ) || sn_err_addr != 'h2A)
          fail($sformatf(
               "second data announcement gave error %b info %h addr %h",
               sn_err_valid,
               sn_err_info,
               sn_err_addr
               ));
      end
    end
    for (int wait_cycles = 0; wait_cycles < 10 && !sn_cp_valid; wait_cycles++) begin
      @(posedge clk);
      #1 idle_inputs();
    end
    fe_cp_ready = 1'b1;
    #1;
    checks++;
    if (!sn_cp_valid || !sn_cp_hasdata || sn_cp_addr != 'h2A ||
        sn_cp_data != {{8{32'hA5A5_0003}}, {8{32'hA5A5_0002}}})
      fail($sformatf(
           "completion after a second announcement: valid %b hasdata %b addr %h",
           sn_cp_valid,
           sn_cp_hasdata,
           sn_cp_addr
           ));
    @(posedge clk);
    #1 idle_inputs();
    // Answer a range acknowledgment that no range snoop is owed
    $display("tb_isl_snoop: range snoop errors");
    xb_sr_valid[1] = 1'b1;
    xb_sr_op[1*SRSP_OP_W+:SRSP_OP_W] = SRSP_RANGE_ACK;
    xb_sr_home[1*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_RANGE, 6'd1};
    @(posedge clk);
    #1 idle_inputs();
    @(posedge clk);
    #1;
    checks++;
    if (!sn_err_valid || sn_err_info != proto_info(
            1, SRSP_RANGE_ACK, 0, HOME_RANGE, 1
        ) || sn_err_addr != rs_first)
      fail($sformatf(
           "unowed range acknowledgment gave error %b info %h addr %h",
           sn_err_valid,
           sn_err_info,
           sn_err_addr
           ));

    // Send one range snoop, answer core 0 twice and the others once
    wc_rs_valid = 1'b1;
    wc_rs_op = SNP_RANGE_RECALL;
    wc_rs_win = WIN_IDX_W'(WINDOWS - 1);
    wc_rs_base = PAGE_W'(5);
    wc_rs_limit = PAGE_W'(7);
    @(posedge clk);
    #1 wc_rs_valid = 1'b0;
    checks++;
    if (sn_rs_ready || sn_snp_tgt != '1 || sn_snp_op != SNP_RANGE_RECALL ||
        sn_snp_addr != LINE_W'(5 * 64) || sn_snp_limit != LINE_W'(7 * 64 + 63) ||
        sn_snp_home != {HOME_RANGE, 6'(WINDOWS - 1)})
      fail($sformatf(
           "range recall offered to %b as op %0d over %h..%h home %h",
           sn_snp_tgt,
           sn_snp_op,
           sn_snp_addr,
           sn_snp_limit,
           sn_snp_home
           ));
    xb_snp_acc = '1;
    @(posedge clk);
    #1 xb_snp_acc = '0;
    for (int c = 0; c <= P_CORES; c++) begin
      idle_inputs();
      xb_sr_valid[c%P_CORES] = 1'b1;
      xb_sr_op[(c%P_CORES)*SRSP_OP_W+:SRSP_OP_W] = SRSP_RANGE_ACK;
      xb_sr_home[(c%P_CORES)*HOME_LOCAL_W+:HOME_LOCAL_W] = {HOME_RANGE, 6'(WINDOWS - 1)};
      if (c == 0) begin
        @(posedge clk);
        #1 idle_inputs();
        xb_sr_valid[0] = 1'b1;
        xb_sr_op[0+:SRSP_OP_W] = SRSP_RANGE_ACK;
        xb_sr_home[0+:HOME_LOCAL_W] = {HOME_RANGE, 6'(WINDOWS - 1)};
      end
      @(posedge clk);
      #1;
      checks++;
      if (sn_rs_done != (c == P_CORES - 1 || (c == P_CORES && P_CORES == 1)) && c < P_CORES)
        fail($sformatf("range done %b after %0d acknowledgments", sn_rs_done, c + 1));
      if (c == 1 && (!sn_err_valid || sn_err_info != proto_info(
              0, SRSP_RANGE_ACK, 0, HOME_RANGE, WINDOWS - 1
          ) || sn_err_addr != LINE_W'(5 * 64)))
        fail($sformatf(
             "second range acknowledgment gave error %b info %h", sn_err_valid, sn_err_info));
      if (c == P_CORES - 1 && sn_rs_win != WIN_IDX_W'(WINDOWS - 1))
        fail($sformatf("range done for window %0d", sn_rs_win));
    end
    idle_inputs();
    @(posedge clk);
    #1;
    checks++;
    if (!sn_rs_ready || sn_rs_done || sn_snp_tgt != '0) fail("range snoop left the engine busy");

    if (late_data == 0) fail("no data beat arrived after the last acknowledgment");
    if (partial_snp == 0) fail("no snoop was taken by only part of its targets");
    if (victims_sent == 0 || silent_frees == 0) fail("victim paths not exercised");
    if (stash_acks == 0 || stash_dropped == 0) fail("stash recall paths not exercised");
    $display("tb_isl_snoop: %0d stash recalls acknowledged, %0d with dropped data", stash_acks,
             stash_dropped);
    $display(
        "tb_isl_snoop: %0d late data beats, %0d partial snoop accepts, %0d victim results, %0d silent frees",
        late_data, partial_snp, victims_sent, silent_frees);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_isl_snoop: FAIL");
    $display("tb_isl_snoop: PASS");
    $finish;
  end

endmodule
