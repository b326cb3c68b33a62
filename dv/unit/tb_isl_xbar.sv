// Crossbar unit testbench

module tb_isl_xbar;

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
  parameter TRAFFIC_CYCLES = 4000;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  localparam WD_BEATS = 2 * (REQ_CREDITS + SNP_CREDITS);

  reg clk;
  reg rst_n;

  // Core side
  reg [P_CORES-1:0] req_valid;
  reg [P_CORES*REQ_OP_W-1:0] req_op;
  reg [P_CORES*LINE_W-1:0] req_addr;
  reg [P_CORES-1:0] req_beat;
  reg [P_CORES*TXID_W-1:0] req_txid;
  reg [P_CORES*PART_W-1:0] req_part;
  wire [P_CORES-1:0] req_credit;
  reg [P_SLICES*PARTS-1:0] bw_hold;
  wire [P_CORES-1:0] rdat_valid;
  wire [P_CORES*RSP_OP_W-1:0] rdat_op;
  wire [P_CORES*TXID_W-1:0] rdat_txid;
  wire [P_CORES*GNT_W-1:0] rdat_grant;
  wire [P_CORES-1:0] rdat_beat;
  wire [P_CORES-1:0] rdat_last;
  wire [P_CORES-1:0] rdat_poison;
  wire [P_CORES*HOME_W-1:0] rdat_home;
  wire [P_CORES*BEAT_BITS-1:0] rdat_data;
  wire [P_CORES-1:0] snp_valid;
  wire [P_CORES*SNP_OP_W-1:0] snp_op;
  wire [P_CORES*LINE_W-1:0] snp_addr;
  wire [P_CORES*LINE_W-1:0] snp_limit;
  wire [P_CORES*HOME_W-1:0] snp_home;
  reg [P_CORES-1:0] snp_credit;
  reg [P_CORES-1:0] srsp_valid;
  reg [P_CORES*SRSP_OP_W-1:0] srsp_op;
  reg [P_CORES*HOME_W-1:0] srsp_home;
  reg [P_CORES*TXID_W-1:0] srsp_txid;
  reg [P_CORES-1:0] wdat_valid;
  reg [P_CORES*HOME_W-1:0] wdat_home;
  reg [P_CORES-1:0] wdat_beat;
  reg [P_CORES-1:0] wdat_last;
  reg [P_CORES-1:0] wdat_poison;
  reg [P_CORES*BEAT_BITS-1:0] wdat_data;

  // Slice side
  wire [P_SLICES-1:0] xb_rq_valid;
  reg [P_SLICES-1:0] xb_rq_ready;
  wire [P_SLICES*CORE_W-1:0] xb_rq_core;
  wire [P_SLICES*REQ_OP_W-1:0] xb_rq_op;
  wire [P_SLICES*LINE_W-1:0] xb_rq_addr;
  wire [P_SLICES-1:0] xb_rq_beat;
  wire [P_SLICES*TXID_W-1:0] xb_rq_txid;
  wire [P_SLICES*PART_W-1:0] xb_rq_part;
  wire [P_SLICES*P_CORES-1:0] xb_sr_valid;
  wire [P_SLICES*P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  wire [P_SLICES*P_CORES*TXID_W-1:0] xb_sr_txid;
  wire [P_SLICES-1:0] xb_wd_valid;
  wire [P_SLICES*CORE_W-1:0] xb_wd_core;
  wire [P_SLICES*HOME_LOCAL_W-1:0] xb_wd_home;
  wire [P_SLICES-1:0] xb_wd_beat;
  wire [P_SLICES-1:0] xb_wd_last;
  wire [P_SLICES-1:0] xb_wd_poison;
  wire [P_SLICES*BEAT_BITS-1:0] xb_wd_data;
  reg [P_SLICES*P_CORES-1:0] sn_snp_tgt;
  wire [P_SLICES*P_CORES-1:0] xb_snp_acc;
  reg [P_SLICES*SNP_OP_W-1:0] sn_snp_op;
  reg [P_SLICES*LINE_W-1:0] sn_snp_addr;
  reg [P_SLICES*LINE_W-1:0] sn_snp_limit;
  reg [P_SLICES*HOME_LOCAL_W-1:0] sn_snp_home;

  // Read data lanes, lane 0 critical, 1 fill, 2 other
  reg [P_SLICES*P_CORES-1:0] lane_tgt[0:2];
  wire [P_SLICES*P_CORES-1:0] lane_acc[0:2];
  reg [P_SLICES*RSP_OP_W-1:0] lane_op[0:2];
  reg [P_SLICES*P_CORES*TXID_W-1:0] lane_txid[0:2];
  reg [P_SLICES*GNT_W-1:0] lane_grant[0:2];
  reg [P_SLICES-1:0] lane_beat[0:2];
  reg [P_SLICES-1:0] lane_last[0:2];
  reg [P_SLICES-1:0] lane_poison[0:2];
  reg [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] lane_home[0:2];
  reg [P_SLICES*BEAT_BITS-1:0] lane_data[0:2];

  // Protocol errors
  wire xb_err_valid;
  wire [2:0] xb_err_kind;
  wire [SLICE_W-1:0] xb_err_slice;
  wire [15:0] xb_err_info;
  wire xb_err_many;

  // Prefetch training taps
  wire [P_CORES-1:0] xb_tr_valid;
  wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  wire [P_CORES*PART_W-1:0] xb_tr_part;

  isl_xbar #(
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
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_op      (req_op),
      .req_addr    (req_addr),
      .req_beat    (req_beat),
      .req_txid    (req_txid),
      .req_part    (req_part),
      .req_credit  (req_credit),
      .bw_hold     (bw_hold),
      .xb_rq_valid (xb_rq_valid),
      .xb_rq_ready (xb_rq_ready),
      .xb_rq_core  (xb_rq_core),
      .xb_rq_op    (xb_rq_op),
      .xb_rq_addr  (xb_rq_addr),
      .xb_rq_beat  (xb_rq_beat),
      .xb_rq_txid  (xb_rq_txid),
      .xb_rq_part  (xb_rq_part),
      .snp_valid   (snp_valid),
      .snp_op      (snp_op),
      .snp_addr    (snp_addr),
      .snp_limit   (snp_limit),
      .snp_home    (snp_home),
      .snp_credit  (snp_credit),
      .srsp_valid  (srsp_valid),
      .srsp_op     (srsp_op),
      .srsp_home   (srsp_home),
      .srsp_txid   (srsp_txid),
      .sn_snp_tgt  (sn_snp_tgt),
      .xb_snp_acc  (xb_snp_acc),
      .sn_snp_op   (sn_snp_op),
      .sn_snp_addr (sn_snp_addr),
      .sn_snp_limit(sn_snp_limit),
      .sn_snp_home (sn_snp_home),
      .xb_sr_valid (xb_sr_valid),
      .xb_sr_op    (xb_sr_op),
      .xb_sr_home  (xb_sr_home),
      .xb_sr_txid  (xb_sr_txid),
      .wdat_valid  (wdat_valid),
      .wdat_home   (wdat_home),
      .wdat_beat   (wdat_beat),
      .wdat_last   (wdat_last),
      .wdat_poison (wdat_poison),
      .wdat_data   (wdat_data),
      .xb_wd_valid (xb_wd_valid),
      .xb_wd_core  (xb_wd_core),
      .xb_wd_home  (xb_wd_home),
      .xb_wd_beat  (xb_wd_beat),
      .xb_wd_last  (xb_wd_last),
      .xb_wd_poison(xb_wd_poison),
      .xb_wd_data  (xb_wd_data),
      .rdat_valid  (rdat_valid),
      .rdat_op     (rdat_op),
      .rdat_txid   (rdat_txid),
      .rdat_grant  (rdat_grant),
      .rdat_beat   (rdat_beat),
      .rdat_last   (rdat_last),
      .rdat_poison (rdat_poison),
      .rdat_home   (rdat_home),
      .rdat_data   (rdat_data),
      .ms_rc_tgt   (lane_tgt[0]),
      .xb_rc_acc   (lane_acc[0]),
      .ms_rc_op    (lane_op[0]),
      .ms_rc_txid  (lane_txid[0]),
      .ms_rc_grant (lane_grant[0]),
      .ms_rc_beat  (lane_beat[0]),
      .ms_rc_last  (lane_last[0]),
      .ms_rc_poison(lane_poison[0]),
      .ms_rc_home  (lane_home[0]),
      .ms_rc_data  (lane_data[0]),
      .ms_rf_tgt   (lane_tgt[1]),
      .xb_rf_acc   (lane_acc[1]),
      .ms_rf_op    (lane_op[1]),
      .ms_rf_txid  (lane_txid[1]),
      .ms_rf_grant (lane_grant[1]),
      .ms_rf_beat  (lane_beat[1]),
      .ms_rf_last  (lane_last[1]),
      .ms_rf_poison(lane_poison[1]),
      .ms_rf_home  (lane_home[1]),
      .ms_rf_data  (lane_data[1]),
      .rs_ro_tgt   (lane_tgt[2]),
      .xb_ro_acc   (lane_acc[2]),
      .rs_ro_op    (lane_op[2]),
      .rs_ro_txid  (lane_txid[2]),
      .rs_ro_grant (lane_grant[2]),
      .rs_ro_beat  (lane_beat[2]),
      .rs_ro_last  (lane_last[2]),
      .rs_ro_poison(lane_poison[2]),
      .rs_ro_home  (lane_home[2][P_SLICES*HOME_LOCAL_W-1:0]),
      .rs_ro_data  (lane_data[2]),
      .xb_err_valid(xb_err_valid),
      .xb_err_kind (xb_err_kind),
      .xb_err_slice(xb_err_slice),
      .xb_err_info (xb_err_info),
      .xb_err_many (xb_err_many),
      .xb_tr_valid (xb_tr_valid),
      .xb_tr_op    (xb_tr_op),
      .xb_tr_addr  (xb_tr_addr),
      .xb_tr_part  (xb_tr_part)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Scoreboard
  integer passed;
  integer failed;
  reg traffic_on;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $error("tb_isl_xbar: %s", what);
    end
  endtask

  // Reference slice hash, computed bit by bit
  function automatic [SLICE_W-1:0] ref_slice(input [LINE_W-1:0] line);
    reg [SLICE_W-1:0] fold;
    integer bit_index;
    fold = '0;
    if (P_SLICES > 1) begin
      for (bit_index = 0; bit_index < LINE_W; bit_index = bit_index + 1)
      fold[bit_index%SLICE_W] = fold[bit_index%SLICE_W] ^ line[bit_index];
    end
    return fold;
  endfunction

  // Request expectations per core and slice
  typedef struct packed {
    logic [REQ_OP_W-1:0] op;
    logic [LINE_W-1:0]   addr;
    logic                beat;
    logic [TXID_W-1:0]   txid;
    logic [PART_W-1:0]   part;
  } req_t;

  // Reads and the other requests of a core leave in two queues per slice
  function automatic integer queue_of(input [REQ_OP_W-1:0] op);
    return ((op == REQ_READ_SHARED) || (op == REQ_READ_UNIQUE)) ? 0 : 1;
  endfunction

  req_t exp_req[P_CORES][P_SLICES][2][$];
  req_t exp_tr[P_CORES][$];
  integer tr_seen;
  integer req_credits_held[P_CORES];
  integer req_credit_pulses[P_CORES];
  integer req_sent[P_CORES];
  integer req_taken;

  // Directed request for the latency check
  integer edge_count;
  integer probe_core;
  integer probe_sent;
  integer probe_latency;
  reg [LINE_W-1:0] probe_addr;
  reg [PART_W-1:0] probe_part;

  // Held partitions: random during traffic, else as a directed case sets them
  reg [P_SLICES*PARTS-1:0] set_hold;
  reg [P_SLICES*PARTS-1:0] hold_q;
  reg [P_SLICES-1:0] rq_free_q;
  integer hold_bit;
  integer hold_watch;
  integer hold_released;
  integer held_waits;

  // Directed requests, and the edge at which each transaction ID reached a slice
  req_t directed[P_CORES][$];
  integer arrived[P_CORES][1<<TXID_W];

  // Snoop expectations per core
  typedef struct packed {
    logic [SNP_OP_W-1:0] op;
    logic [LINE_W-1:0]   addr;
    logic [LINE_W-1:0]   limit;
    logic [HOME_W-1:0]   home;
  } snp_t;

  bit exp_snp_valid[P_CORES];
  snp_t exp_snp[P_CORES];
  integer snp_owed[P_CORES];
  integer snp_llc_credits[P_CORES];
  integer snp_delivered;

  // Snoop response expectations, one cycle deep
  reg [P_SLICES*P_CORES-1:0] exp_sr_valid;
  reg [P_SLICES*P_CORES*SRSP_OP_W-1:0] exp_sr_op;
  reg [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] exp_sr_home;
  reg [P_SLICES*P_CORES*TXID_W-1:0] exp_sr_txid;
  integer sr_delivered;
  integer sr_accepts;

  // Stash offers to one core, sent while the core keeps its SNP credits back
  integer stash_core;
  integer stash_left;
  integer stash_delivered;
  reg hold_credits;

  // Line snoops to the offered core from slice 0, and slow credit return
  integer line_left;
  integer line_delivered;
  integer credit_gap;

  // Write data expectations per core
  typedef struct packed {
    logic [HOME_W-1:0]    home;
    logic                 beat;
    logic                 last;
    logic                 poison;
    logic [BEAT_BITS-1:0] data;
  } wd_t;

  wd_t exp_wd[P_CORES][$];
  integer wd_delivered;

  // Read data expectations per core
  typedef struct packed {
    logic [RSP_OP_W-1:0]  op;
    logic [TXID_W-1:0]    txid;
    logic [GNT_W-1:0]     grant;
    logic                 beat;
    logic                 last;
    logic                 poison;
    logic [HOME_W-1:0]    home;
    logic [BEAT_BITS-1:0] data;
  } rd_t;

  bit exp_rd_valid[P_CORES];
  rd_t exp_rd[P_CORES];
  integer rd_delivered;

  function automatic [BEAT_BITS-1:0] random_beat();
    reg [BEAT_BITS-1:0] value;
    integer word;
    for (word = 0; word < BEAT_BITS / 32; word = word + 1) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic [LINE_W-1:0] random_line();
    reg [63:0] value;
    value = {$urandom, $urandom};
    return value[LINE_W-1:0];
  endfunction

  // Protocol error expectations, in the order the messages were sent
  typedef struct packed {
    logic [2:0]         kind;
    logic [SLICE_W-1:0] slice;
    logic [15:0]        info;
  } err_t;

  err_t exp_err[$];
  integer errors_seen;
  integer burst_core;
  integer burst_left;
  integer bad_srsp_core;
  integer bad_wdat_core;
  reg hold_ready;

  always @(posedge clk) begin
    if (rst_n && xb_err_valid) begin
      err_t want;
      errors_seen = errors_seen + 1;
      check(!xb_err_many, "several protocol errors reported for one message");
      if (exp_err.size() == 0) begin
        check(0, $sformatf("unexpected protocol error kind %0d info %04h", xb_err_kind, xb_err_info
              ));
      end else begin
        want = exp_err.pop_front();
        check({xb_err_kind, xb_err_slice, xb_err_info} == want, $sformatf(
              "protocol error kind %0d slice %0d info %04h, expected %0d %0d %04h",
              xb_err_kind,
              xb_err_slice,
              xb_err_info,
              want.kind,
              want.slice,
              want.info
              ));
      end
    end
  end

  // Offers taken at the last rising edge, cleared at the next falling edge
  reg [P_SLICES*P_CORES-1:0] snp_taken;
  reg [P_SLICES*P_CORES-1:0] lane_taken[0:2];

  // Sample the design at each rising edge
  integer core;
  integer slice;
  integer lane;

  always @(posedge clk) begin
    edge_count = edge_count + 1;
    if (rst_n) begin
      // A read newly offered to a slice was of a partition that slice did not hold
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        if (rq_free_q[slice] && xb_rq_valid[slice] && (queue_of(
                xb_rq_op[slice*REQ_OP_W+:REQ_OP_W]
            ) == 0)) begin
          check(!hold_q[slice*PARTS+xb_rq_part[slice*PART_W+:PART_W]], $sformatf(
                "slice %0d took a read of held partition %0d from core %0d",
                slice,
                xb_rq_part[slice*PART_W+:PART_W],
                xb_rq_core[slice*CORE_W+:CORE_W]
                ));
        end
        for (core = 0; core < P_CORES; core = core + 1) begin
          if ((exp_req[core][slice][0].size() != 0) &&
              bw_hold[slice*PARTS+exp_req[core][slice][0][0].part])
            held_waits = held_waits + 1;
        end
      end
      if ((hold_watch >= 0) && hold_q[hold_watch] && !bw_hold[hold_watch])
        hold_released = edge_count;
      rq_free_q = ~xb_rq_valid | xb_rq_ready;
      hold_q = bw_hold;

      // Requests reaching slices
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        if (xb_rq_valid[slice] && xb_rq_ready[slice]) begin
          req_t   got;
          req_t   want;
          integer from;
          from = xb_rq_core[slice*CORE_W+:CORE_W];
          got.op = xb_rq_op[slice*REQ_OP_W+:REQ_OP_W];
          got.addr = xb_rq_addr[slice*LINE_W+:LINE_W];
          got.beat = xb_rq_beat[slice];
          got.txid = xb_rq_txid[slice*TXID_W+:TXID_W];
          got.part = xb_rq_part[slice*PART_W+:PART_W];
          if (exp_req[from][slice][queue_of(got.op)].size() == 0) begin
            check(0, $sformatf("slice %0d got an unexpected request from core %0d", slice, from));
          end else begin
            want = exp_req[from][slice][queue_of(got.op)].pop_front();
            check(got == want, $sformatf(
                  "slice %0d request from core %0d out of order or wrong", slice, from));
          end
          arrived[from][got.txid] = edge_count;
          req_taken = req_taken + 1;
          if ((probe_sent >= 0) && (from == probe_core) && (got.addr == probe_addr)) begin
            probe_latency = edge_count - probe_sent - 1;
            probe_sent = -1;
          end
        end
      end

      // Credits returned to cores
      for (core = 0; core < P_CORES; core = core + 1) begin
        if (req_credit[core]) begin
          req_credits_held[core]  = req_credits_held[core] + 1;
          req_credit_pulses[core] = req_credit_pulses[core] + 1;
          check(req_credits_held[core] <= REQ_CREDITS, $sformatf(
                "core %0d holds more than %0d REQ credits", core, REQ_CREDITS));
        end
      end

      // Snoops delivered, then new acceptances
      for (core = 0; core < P_CORES; core = core + 1) begin
        check(snp_valid[core] == exp_snp_valid[core], $sformatf(
              "core %0d snoop valid %0b, expected %0b", core, snp_valid[core], exp_snp_valid[core]
              ));
        if (snp_valid[core] && exp_snp_valid[core]) begin
          check(
              {snp_op[core*SNP_OP_W+:SNP_OP_W], snp_addr[core*LINE_W+:LINE_W],
                 snp_limit[core*LINE_W+:LINE_W], snp_home[core*HOME_W+:HOME_W]} == exp_snp[core],
              $sformatf("core %0d snoop fields", core));
          if (snp_op[core*SNP_OP_W+:SNP_OP_W] == SNP_STASH) begin
            check(snp_llc_credits[core] >= 2, $sformatf(
                  "core %0d SnpStash sent with %0d SNP credits", core, snp_llc_credits[core]));
            stash_delivered = stash_delivered + 1;
          end else if (core == stash_core) begin
            line_delivered = line_delivered + 1;
          end
          snp_llc_credits[core] = snp_llc_credits[core] - 1;
          check(snp_llc_credits[core] >= 0, $sformatf("core %0d snoop without credit", core));
          snp_owed[core] = snp_owed[core] + 1;
          snp_delivered  = snp_delivered + 1;
        end
        exp_snp_valid[core] = 1'b0;
        if (snp_credit[core]) snp_llc_credits[core] = snp_llc_credits[core] + 1;
      end
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        for (core = 0; core < P_CORES; core = core + 1) begin
          if (xb_snp_acc[slice*P_CORES+core]) begin
            check(sn_snp_tgt[slice*P_CORES+core], "snoop accepted for an untargeted core");
            check(!exp_snp_valid[core], $sformatf("core %0d took two snoops in a cycle", core));
            exp_snp_valid[core] = 1'b1;
            exp_snp[core] = {
              sn_snp_op[slice*SNP_OP_W+:SNP_OP_W],
              sn_snp_addr[slice*LINE_W+:LINE_W],
              sn_snp_limit[slice*LINE_W+:LINE_W],
              slice[SLICE_W-1:0],
              sn_snp_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]
            };
          end
        end
      end
      snp_taken = xb_snp_acc;

      // Snoop responses on slice lanes
      check(xb_sr_valid == exp_sr_valid, "snoop response lanes valid");
      for (lane = 0; lane < P_SLICES * P_CORES; lane = lane + 1) begin
        if (xb_sr_valid[lane] && exp_sr_valid[lane]) begin
          check(
              (xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] == exp_sr_op[lane*SRSP_OP_W+:SRSP_OP_W]) &&
                (xb_sr_home[lane*HOME_LOCAL_W+:HOME_LOCAL_W] ==
                 exp_sr_home[lane*HOME_LOCAL_W+:HOME_LOCAL_W]) &&
                (xb_sr_txid[lane*TXID_W+:TXID_W] == exp_sr_txid[lane*TXID_W+:TXID_W]),
              $sformatf("snoop response lane %0d fields", lane));
          sr_delivered = sr_delivered + 1;
          if (exp_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] == SRSP_STASH_ACCEPT)
            sr_accepts = sr_accepts + 1;
        end
      end
      exp_sr_valid = '0;
      for (core = 0; core < P_CORES; core = core + 1) begin
        // A response naming a slice that does not exist is dropped
        if (srsp_valid[core] && (srsp_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W] < P_SLICES)) begin
          slice = srsp_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W];
          exp_sr_valid[slice*P_CORES+core] = 1'b1;
          exp_sr_op[(slice*P_CORES+core)*SRSP_OP_W+:SRSP_OP_W] = srsp_op[core*SRSP_OP_W+:SRSP_OP_W];
          exp_sr_home[(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W] =
              srsp_home[core*HOME_W+:HOME_LOCAL_W];
          exp_sr_txid[(slice*P_CORES+core)*TXID_W+:TXID_W] = srsp_txid[core*TXID_W+:TXID_W];
        end
      end

      // Write data beats reaching slices, in order per core
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        if (xb_wd_valid[slice]) begin
          wd_t want;
          integer from;
          from = xb_wd_core[slice*CORE_W+:CORE_W];
          if (exp_wd[from].size() == 0) begin
            check(0, $sformatf("slice %0d got an unexpected beat from core %0d", slice, from));
          end else begin
            want = exp_wd[from].pop_front();
            check(
                (want.home[HOME_W-1-:SLICE_W] == slice) &&
                  (want.home[HOME_LOCAL_W-1:0] == xb_wd_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]) &&
                  (want.beat == xb_wd_beat[slice]) && (want.last == xb_wd_last[slice]) &&
                  (want.poison == xb_wd_poison[slice]) &&
                  (want.data == xb_wd_data[slice*BEAT_BITS+:BEAT_BITS]),
                $sformatf("slice %0d beat from core %0d wrong or out of order", slice, from));
            wd_delivered = wd_delivered + 1;
          end
        end
      end

      // Read data delivered, then new acceptances
      for (core = 0; core < P_CORES; core = core + 1) begin
        check(
            rdat_valid[core] == exp_rd_valid[core], $sformatf(
            "core %0d read data valid %0b, expected %0b", core, rdat_valid[core], exp_rd_valid[core]
            ));
        if (rdat_valid[core] && exp_rd_valid[core]) begin
          check(
              {rdat_op[core*RSP_OP_W+:RSP_OP_W], rdat_txid[core*TXID_W+:TXID_W],
                 rdat_grant[core*GNT_W+:GNT_W], rdat_beat[core], rdat_last[core],
                 rdat_poison[core], rdat_home[core*HOME_W+:HOME_W],
                 rdat_data[core*BEAT_BITS+:BEAT_BITS]} == exp_rd[core],
              $sformatf("core %0d read data fields", core));
          rd_delivered = rd_delivered + 1;
        end
        exp_rd_valid[core] = 1'b0;
      end
      for (core = 0; core < P_CORES; core = core + 1) begin
        bit crit_offered;
        bit fill_offered;
        crit_offered = 1'b0;
        fill_offered = 1'b0;
        for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
          crit_offered = crit_offered | lane_tgt[0][slice*P_CORES+core];
          fill_offered = fill_offered | lane_tgt[1][slice*P_CORES+core];
        end
        for (lane = 0; lane < 3; lane = lane + 1) begin
          for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
            if (lane_acc[lane][slice*P_CORES+core]) begin
              rd_t want;
              reg [HOME_LOCAL_W-1:0] local_home;
              check(lane_tgt[lane][slice*P_CORES+core], "read data accepted for untargeted core");
              check(!exp_rd_valid[core], $sformatf("core %0d took two lanes in a cycle", core));
              check(
                  (lane == 0) || ((lane == 1) && !crit_offered) ||
                    ((lane == 2) && !crit_offered && !fill_offered),
                  $sformatf("core %0d lane class order", core));
              local_home = (lane == 2) ? lane_home[2][slice*HOME_LOCAL_W+:HOME_LOCAL_W] :
                  lane_home[lane][(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W];
              want.op = lane_op[lane][slice*RSP_OP_W+:RSP_OP_W];
              want.txid = lane_txid[lane][(slice*P_CORES+core)*TXID_W+:TXID_W];
              want.grant = lane_grant[lane][slice*GNT_W+:GNT_W];
              want.beat = lane_beat[lane][slice];
              want.last = lane_last[lane][slice];
              want.poison = lane_poison[lane][slice];
              want.data = lane_data[lane][slice*BEAT_BITS+:BEAT_BITS];
              if ((want.op == RSP_WRITE_GO) ||
                  (((want.op == RSP_DATA) || (want.op == RSP_GRANT)) &&
                   ((want.grant == GNT_S) || (want.grant == GNT_E))))
                want.home = {slice[SLICE_W-1:0], local_home};
              else want.home = '0;
              exp_rd_valid[core] = 1'b1;
              exp_rd[core] = want;
            end
          end
        end
      end
      for (lane = 0; lane < 3; lane = lane + 1) lane_taken[lane] = lane_acc[lane];
    end
  end

  // Drive new stimulus at each falling edge
  always @(negedge clk) begin
    sn_snp_tgt = sn_snp_tgt & ~snp_taken;
    snp_taken  = '0;
    for (lane = 0; lane < 3; lane = lane + 1) begin
      lane_tgt[lane]   = lane_tgt[lane] & ~lane_taken[lane];
      lane_taken[lane] = '0;
    end
    req_valid  <= '0;
    snp_credit <= '0;
    srsp_valid <= '0;
    wdat_valid <= '0;
    if (rst_n) begin
      xb_rq_ready <= hold_ready ? '0 : traffic_on ? P_SLICES'($urandom) : '1;

      // Hold partitions for a while at random during traffic
      if (traffic_on) begin
        for (hold_bit = 0; hold_bit < P_SLICES * PARTS; hold_bit = hold_bit + 1) begin
          if (bw_hold[hold_bit] ? ($urandom % 8 == 0) : ($urandom % 64 == 0))
            bw_hold[hold_bit] <= !bw_hold[hold_bit];
        end
      end else begin
        bw_hold <= set_hold;
      end

      for (core = 0; core < P_CORES; core = core + 1) begin
        // Requests of a directed case
        if (!traffic_on && (directed[core].size() != 0) && (probe_sent != -2) &&
            (burst_left == 0)) begin
          req_t pick;
          pick = directed[core].pop_front();
          req_valid[core] <= 1'b1;
          req_op[core*REQ_OP_W+:REQ_OP_W] <= pick.op;
          req_addr[core*LINE_W+:LINE_W] <= pick.addr;
          req_beat[core] <= pick.beat;
          req_txid[core*TXID_W+:TXID_W] <= pick.txid;
          req_part[core*PART_W+:PART_W] <= pick.part;
          exp_req[core][ref_slice(pick.addr)][queue_of(pick.op)].push_back(pick);
          exp_tr[core].push_back(pick);
          req_credits_held[core] = req_credits_held[core] - 1;
        end

        // Request timed from port to slice
        if ((core == probe_core) && (probe_sent == -2)) begin
          req_t pick;
          pick = '0;
          pick.addr = probe_addr;
          pick.part = probe_part;
          req_valid[core] <= 1'b1;
          req_op[core*REQ_OP_W+:REQ_OP_W] <= pick.op;
          req_addr[core*LINE_W+:LINE_W] <= pick.addr;
          req_beat[core] <= pick.beat;
          req_txid[core*TXID_W+:TXID_W] <= pick.txid;
          req_part[core*PART_W+:PART_W] <= pick.part;
          exp_req[core][ref_slice(pick.addr)][queue_of(pick.op)].push_back(pick);
          exp_tr[core].push_back(pick);
          req_credits_held[core] = req_credits_held[core] - 1;
          probe_sent = edge_count;
        end

        // Burst that runs past the credits held
        if ((core == burst_core) && (burst_left > 0)) begin
          req_t pick;
          pick.op   = $urandom % 5;
          pick.addr = random_line();
          pick.beat = $urandom;
          pick.txid = $urandom;
          pick.part = $urandom;
          req_valid[core] <= 1'b1;
          req_op[core*REQ_OP_W+:REQ_OP_W] <= pick.op;
          req_addr[core*LINE_W+:LINE_W] <= pick.addr;
          req_beat[core] <= pick.beat;
          req_txid[core*TXID_W+:TXID_W] <= pick.txid;
          req_part[core*PART_W+:PART_W] <= pick.part;
          if (req_credits_held[core] > 0) begin
            exp_req[core][ref_slice(pick.addr)][queue_of(pick.op)].push_back(pick);
            exp_tr[core].push_back(pick);
            req_credits_held[core] = req_credits_held[core] - 1;
          end else begin
            exp_err.push_back({
                              ERR_KIND_NO_CREDIT,
                              ref_slice(pick.addr),
                              4'(core),
                              1'b0,
                              pick.op,
                              4'b0000,
                              pick.txid
                              });
          end
          burst_left = burst_left - 1;
        end

        // Snoop response and write data beat naming a slice that does not exist
        if (core == bad_srsp_core) begin
          reg [HOME_W-1:0] home;
          reg [SRSP_OP_W-1:0] op;
          home = {SLICE_W'(P_SLICES), HOME_LOCAL_W'($urandom)};
          op   = $urandom;
          srsp_valid[core] <= 1'b1;
          srsp_op[core*SRSP_OP_W+:SRSP_OP_W] <= op;
          srsp_home[core*HOME_W+:HOME_W] <= home;
          srsp_txid[core*TXID_W+:TXID_W] <= $urandom;
          exp_err.push_back({
                            ERR_KIND_NO_SLICE,
                            home[HOME_W-1-:SLICE_W],
                            3'(core),
                            op,
                            2'b01,
                            home[HOME_LOCAL_W-1:0]
                            });
          bad_srsp_core = -1;
        end
        if (core == bad_wdat_core) begin
          reg [HOME_W-1:0] home;
          home = {SLICE_W'(P_SLICES), HOME_LOCAL_W'($urandom)};
          wdat_valid[core] <= 1'b1;
          wdat_home[core*HOME_W+:HOME_W] <= home;
          wdat_beat[core] <= 1'b0;
          wdat_last[core] <= 1'b0;
          wdat_poison[core] <= 1'b0;
          wdat_data[core*BEAT_BITS+:BEAT_BITS] <= random_beat();
          exp_err.push_back({
                            ERR_KIND_NO_SLICE,
                            home[HOME_W-1-:SLICE_W],
                            3'(core),
                            3'b000,
                            2'b10,
                            home[HOME_LOCAL_W-1:0]
                            });
          bad_wdat_core = -1;
        end

        // Requests against credits, the last credit kept for WriteBack and Evict
        if (traffic_on && (req_credits_held[core] > 0) && ($urandom % 3 == 0)) begin
          req_t pick;
          pick.op   = $urandom % 5;
          pick.addr = ($urandom % 4 == 0) ? {{(LINE_W - 4) {1'b0}}, 4'(core)} : random_line();
          pick.beat = $urandom;
          pick.txid = $urandom;
          pick.part = $urandom;
          if ((req_credits_held[core] > 1) || (pick.op == REQ_WRITE_BACK) ||
              (pick.op == REQ_EVICT)) begin
            req_valid[core] <= 1'b1;
            req_op[core*REQ_OP_W+:REQ_OP_W] <= pick.op;
            req_addr[core*LINE_W+:LINE_W] <= pick.addr;
            req_beat[core] <= pick.beat;
            req_txid[core*TXID_W+:TXID_W] <= pick.txid;
            req_part[core*PART_W+:PART_W] <= pick.part;
            exp_req[core][ref_slice(pick.addr)][queue_of(pick.op)].push_back(pick);
            exp_tr[core].push_back(pick);
            req_credits_held[core] = req_credits_held[core] - 1;
            req_sent[core] = req_sent[core] + 1;
          end
        end

        // Snoop credits returned by the core
        if (!hold_credits && (snp_owed[core] > 0) &&
            ((credit_gap == 0) ? ($urandom % 4 == 0) : (edge_count % credit_gap == 0))) begin
          snp_credit[core] <= 1'b1;
          snp_owed[core] = snp_owed[core] - 1;
        end

        // Snoop responses
        if (traffic_on && ($urandom % 3 == 0)) begin
          srsp_valid[core] <= 1'b1;
          srsp_op[core*SRSP_OP_W+:SRSP_OP_W] <= $urandom;
          srsp_home[core*HOME_W+:HOME_W] <= {
            SLICE_W'($urandom % P_SLICES), HOME_LOCAL_W'($urandom)
          };
          srsp_txid[core*TXID_W+:TXID_W] <= $urandom;
        end

        // Write data within the queue room
        if (traffic_on && (exp_wd[core].size() < WD_BEATS - 2) && ($urandom % 2 == 0)) begin
          wd_t beat;
          beat.home   = {SLICE_W'($urandom % P_SLICES), HOME_LOCAL_W'($urandom)};
          beat.beat   = $urandom;
          beat.last   = $urandom;
          beat.poison = $urandom;
          beat.data   = random_beat();
          wdat_valid[core] <= 1'b1;
          wdat_home[core*HOME_W+:HOME_W] <= beat.home;
          wdat_beat[core] <= beat.beat;
          wdat_last[core] <= beat.last;
          wdat_poison[core] <= beat.poison;
          wdat_data[core*BEAT_BITS+:BEAT_BITS] <= beat.data;
          exp_wd[core].push_back(beat);
        end
      end

      // New snoop and read data offers once the previous one is done
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        // Line snoop shown in place of a waiting offer, which is shown again later
        if ((line_left > 0) && (slice == 0)) begin
          if ((sn_snp_tgt[slice*P_CORES+:P_CORES] != 0) &&
              (sn_snp_op[slice*SNP_OP_W+:SNP_OP_W] == SNP_STASH))
            stash_left = stash_left + 1;
          sn_snp_tgt[slice*P_CORES+:P_CORES] <= P_CORES'(1) << stash_core;
          sn_snp_op[slice*SNP_OP_W+:SNP_OP_W] <= SNP_INV;
          sn_snp_addr[slice*LINE_W+:LINE_W] <= random_line();
          sn_snp_limit[slice*LINE_W+:LINE_W] <= '0;
          sn_snp_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W] <= {HOME_SNOOP, HOME_IDX_W'($urandom % 8)};
          line_left = line_left - 1;
        end else if ((stash_left > 0) && (sn_snp_tgt[slice*P_CORES+:P_CORES] == 0)) begin
          sn_snp_tgt[slice*P_CORES+:P_CORES] <= P_CORES'(1) << stash_core;
          sn_snp_op[slice*SNP_OP_W+:SNP_OP_W] <= SNP_STASH;
          sn_snp_addr[slice*LINE_W+:LINE_W] <= random_line();
          sn_snp_limit[slice*LINE_W+:LINE_W] <= '0;
          sn_snp_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W] <= {HOME_SNOOP, HOME_IDX_W'($urandom % 8)};
          stash_left = stash_left - 1;
        end
        if (traffic_on && (sn_snp_tgt[slice*P_CORES+:P_CORES] == 0) && ($urandom % 4 == 0)) begin
          sn_snp_tgt[slice*P_CORES+:P_CORES] <= P_CORES'($urandom) | P_CORES'(1);
          sn_snp_op[slice*SNP_OP_W+:SNP_OP_W] <= $urandom % (SNP_STASH + 1);
          sn_snp_addr[slice*LINE_W+:LINE_W] <= random_line();
          sn_snp_limit[slice*LINE_W+:LINE_W] <= random_line();
          sn_snp_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W] <= $urandom;
        end
        for (lane = 0; lane < 3; lane = lane + 1) begin
          if (traffic_on && (lane_tgt[lane][slice*P_CORES+:P_CORES] == 0) &&
              ($urandom % (lane + 2) == 0)) begin
            lane_tgt[lane][slice*P_CORES+:P_CORES] <= P_CORES'($urandom) | P_CORES'(1);
            lane_op[lane][slice*RSP_OP_W+:RSP_OP_W] <= $urandom % 6;
            lane_grant[lane][slice*GNT_W+:GNT_W] <= $urandom;
            lane_beat[lane][slice] <= $urandom;
            lane_last[lane][slice] <= $urandom;
            lane_poison[lane][slice] <= $urandom;
            lane_data[lane][slice*BEAT_BITS+:BEAT_BITS] <= random_beat();
            for (core = 0; core < P_CORES; core = core + 1) begin
              lane_txid[lane][(slice*P_CORES+core)*TXID_W+:TXID_W] <= $urandom;
              lane_home[lane][(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W] <= $urandom;
            end
          end
        end
      end
    end
  end

  // Clear stimulus and scoreboard state
  task automatic reset_state();
    for (core = 0; core < P_CORES; core = core + 1) begin
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        exp_req[core][slice][0].delete();
        exp_req[core][slice][1].delete();
      end
      exp_tr[core].delete();
      directed[core].delete();
      exp_wd[core].delete();
      req_credits_held[core] = 0;
      req_credit_pulses[core] = 0;
      req_sent[core] = 0;
      exp_snp_valid[core] = 1'b0;
      exp_rd_valid[core] = 1'b0;
      snp_owed[core] = SNP_CREDITS;
      snp_llc_credits[core] = 0;
    end
    exp_sr_valid = '0;
    snp_taken = '0;
    for (lane = 0; lane < 3; lane = lane + 1) lane_taken[lane] = '0;
    exp_sr_op = '0;
    exp_sr_home = '0;
    exp_sr_txid = '0;
    sn_snp_tgt = '0;
    sn_snp_op = '0;
    sn_snp_addr = '0;
    sn_snp_limit = '0;
    sn_snp_home = '0;
    for (lane = 0; lane < 3; lane = lane + 1) begin
      lane_tgt[lane] = '0;
      lane_op[lane] = '0;
      lane_txid[lane] = '0;
      lane_grant[lane] = '0;
      lane_beat[lane] = '0;
      lane_last[lane] = '0;
      lane_poison[lane] = '0;
      lane_home[lane] = '0;
      lane_data[lane] = '0;
    end
    req_valid = '0;
    req_op = '0;
    req_addr = '0;
    req_beat = '0;
    req_txid = '0;
    req_part = '0;
    snp_credit = '0;
    srsp_valid = '0;
    srsp_op = '0;
    srsp_home = '0;
    srsp_txid = '0;
    wdat_valid = '0;
    wdat_home = '0;
    wdat_beat = '0;
    wdat_last = '0;
    wdat_poison = '0;
    wdat_data = '0;
    xb_rq_ready = '0;
    bw_hold = '0;
    set_hold = '0;
    hold_q = '0;
    rq_free_q = '0;
  endtask

  // Check that every queue drained
  task automatic check_drained(input string phase);
    integer left;
    left = 0;
    for (core = 0; core < P_CORES; core = core + 1) begin
      for (slice = 0; slice < P_SLICES; slice = slice + 1)
      left = left + exp_req[core][slice][0].size() + exp_req[core][slice][1].size();
      left = left + exp_wd[core].size() + exp_tr[core].size();
      check(req_credits_held[core] == REQ_CREDITS, $sformatf(
            "%s: core %0d holds %0d REQ credits after drain", phase, core, req_credits_held[core]));
    end
    check(left == 0, $sformatf("%s: %0d requests or beats never arrived", phase, left));
    check(sn_snp_tgt == 0, $sformatf("%s: snoop offers left", phase));
    for (lane = 0; lane < 3; lane = lane + 1)
      check(lane_tgt[lane] == 0, $sformatf("%s: read data lane %0d offers left", phase, lane));
  endtask

  // Check each training tap against the credited requests in the order sent
  always @(posedge clk) begin
    if (rst_n) begin
      for (int tap = 0; tap < P_CORES; tap = tap + 1) begin
        if (xb_tr_valid[tap]) begin
          tr_seen = tr_seen + 1;
          if (exp_tr[tap].size() == 0) begin
            check(1'b0, $sformatf("core %0d training tap valid with no credited request", tap));
          end else begin
            req_t sent;
            sent = exp_tr[tap].pop_front();
            check(
                (xb_tr_op[tap*REQ_OP_W+:REQ_OP_W] == sent.op) &&
                  (xb_tr_addr[tap*LINE_W+:LINE_W] == sent.addr) &&
                  (xb_tr_part[tap*PART_W+:PART_W] == sent.part),
                $sformatf(
                "core %0d training tap op %0d line %h part %0d, sent op %0d line %h part %0d",
                tap,
                xb_tr_op[tap*REQ_OP_W+:REQ_OP_W],
                xb_tr_addr[tap*LINE_W+:LINE_W],
                xb_tr_part[tap*PART_W+:PART_W],
                sent.op,
                sent.addr,
                sent.part
                ));
          end
        end
      end
    end
  end

  // Draw a line that the slice hash sends to the given slice
  function automatic [LINE_W-1:0] line_for(input integer home);
    reg [LINE_W-1:0] line;
    do line = random_line(); while (ref_slice(line) != home);
    return line;
  endfunction

  // Queue a directed request
  task automatic send(input integer from, input [REQ_OP_W-1:0] op, input integer home,
                      input integer part, input integer txid);
    req_t pick;
    pick.op   = op;
    pick.addr = line_for(home);
    pick.beat = 1'b0;
    pick.txid = txid;
    pick.part = part;
    directed[from].push_back(pick);
  endtask

  // A read of a held partition waits at the head of its queue, and the core's later reads to
  // that slice wait behind it, while its other requests and other cores' reads go on
  task automatic hold_case();
    integer held_core;
    integer other_core;
    integer held_slice;
    integer far_slice;
    integer held_part;
    integer free_part;
    integer first;
    integer second;
    integer txid;

    held_core  = 2 % P_CORES;
    other_core = (held_core + 1) % P_CORES;
    held_slice = P_SLICES - 1;
    far_slice  = 0;
    held_part  = 5;
    free_part  = 2;
    for (core = 0; core < P_CORES; core = core + 1)
      for (txid = 0; txid < (1 << TXID_W); txid = txid + 1) arrived[core][txid] = -1;

    // Hold one partition in one slice before the requests arrive
    @(negedge clk);
    set_hold = '0;
    set_hold[held_slice*PARTS+held_part] = 1'b1;
    hold_watch = held_slice * PARTS + held_part;
    hold_released = -1;
    repeat (2) @(negedge clk);

    send(held_core, REQ_READ_SHARED, held_slice, held_part, 1);
    send(held_core, REQ_WRITE_BACK, held_slice, held_part, 2);
    send(held_core, REQ_EVICT, held_slice, held_part, 3);
    send(held_core, REQ_READ_UNIQUE, held_slice, free_part, 4);
    send(held_core, REQ_CLEAN_UNIQUE, held_slice, held_part, 5);
    if (P_SLICES > 1) send(held_core, REQ_READ_SHARED, far_slice, held_part, 6);
    send(other_core, REQ_READ_SHARED, held_slice, free_part, 1);
    send(other_core, REQ_READ_UNIQUE, held_slice, held_part, 2);
    send(other_core, REQ_EVICT, held_slice, free_part, 3);
    repeat (40) @(negedge clk);

    check((arrived[held_core][1] < 0) && (arrived[held_core][4] < 0),
          "a held read, or a later read behind it, reached the slice");
    check((arrived[held_core][2] >= 0) && (arrived[held_core][3] >= 0),
          "WriteBack or Evict waited behind a held read of the same core");
    check(arrived[held_core][5] >= 0, "CleanUnique waited behind a held read of the same core");
    if (P_SLICES > 1)
      check(arrived[held_core][6] >= 0, "read of a held partition to another slice waited");
    check((arrived[other_core][1] >= 0) && (arrived[other_core][3] >= 0),
          "another core's read of an unheld partition, or its Evict, waited");
    check(arrived[other_core][2] < 0,
          "another core's read of the held partition reached the slice");
    check(req_credits_held[held_core] == REQ_CREDITS - 2, $sformatf(
          "core %0d holds %0d REQ credits with two reads waiting",
          held_core,
          req_credits_held[held_core]
          ));
    check(req_credits_held[other_core] == REQ_CREDITS - 1, $sformatf(
          "core %0d holds %0d REQ credits with one read waiting",
          other_core,
          req_credits_held[other_core]
          ));

    // Release the hold: both held reads go in the next two cycles, then the read behind one
    set_hold = '0;
    repeat (8) @(negedge clk);
    first  = arrived[held_core][1];
    second = arrived[other_core][2];
    check(hold_released > 0, "hold never seen released");
    check(
        ((first == hold_released + 1) && (second == hold_released + 2)) ||
            ((first == hold_released + 2) && (second == hold_released + 1)),
        $sformatf(
        "released reads reached the slice at edges %0d and %0d, hold cleared at %0d",
        first,
        second,
        hold_released
        ));
    check((arrived[held_core][4] > first) && (arrived[held_core][4] <= hold_released + 3),
          "the read behind a released read did not follow it");
    hold_watch = -1;
  endtask

  // Run traffic, reset in mid-traffic, run again
  integer cycle;
  integer round;

  initial begin
    passed = 0;
    failed = 0;
    req_taken = 0;
    tr_seen = 0;
    snp_delivered = 0;
    sr_delivered = 0;
    wd_delivered = 0;
    rd_delivered = 0;
    traffic_on = 1'b0;
    edge_count = 0;
    probe_core = -1;
    probe_sent = -1;
    errors_seen = 0;
    burst_core = -1;
    burst_left = 0;
    bad_srsp_core = -1;
    bad_wdat_core = -1;
    hold_ready = 1'b0;
    hold_watch = -1;
    hold_released = -1;
    held_waits = 0;
    sr_accepts = 0;
    stash_core = 0;
    stash_left = 0;
    stash_delivered = 0;
    hold_credits = 1'b0;
    line_left = 0;
    line_delivered = 0;
    credit_gap = 0;
    rst_n = 1'b1;
    reset_state();

    // Start high so a two-state start still sees a reset edge
    #1 rst_n = 1'b0;

    for (round = 0; round < 2; round = round + 1) begin
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;

      // Credits come back one per cycle after reset
      repeat (REQ_CREDITS + 4) @(posedge clk);
      for (core = 0; core < P_CORES; core = core + 1)
      check(req_credit_pulses[core] == REQ_CREDITS, $sformatf(
            "round %0d: core %0d got %0d REQ credits after reset",
            round,
            core,
            req_credit_pulses[core]
            ));
      $display("tb_isl_xbar: round %0d credits after reset checked", round);

      // Port to slice in two cycles when the queues are empty, and in the second round with
      // every other partition held in every slice
      probe_core = (round + 3) % P_CORES;
      probe_addr = random_line();
      probe_part = (round == 0) ? 0 : 3;
      if (round != 0) begin
        @(negedge clk);
        set_hold = '1;
        set_hold[ref_slice(probe_addr)*PARTS+probe_part] = 1'b0;
        repeat (2) @(negedge clk);
      end
      probe_latency = -1;
      probe_sent = -2;
      repeat (8) @(posedge clk);
      check(
          probe_latency == 2, $sformatf(
          "round %0d: request reached its slice after %0d cycles, expected 2", round, probe_latency
          ));
      $display("tb_isl_xbar: round %0d request latency %0d cycles", round, probe_latency);
      @(negedge clk);
      set_hold = '0;
      repeat (2) @(negedge clk);

      traffic_on = 1'b1;
      for (cycle = 0; cycle < TRAFFIC_CYCLES; cycle = cycle + 1) begin
        @(posedge clk);
        if (cycle % 1000 == 999)
          $display(
              "tb_isl_xbar: round %0d cycle %0d: %0d requests, %0d snoops, %0d responses, %0d beats, %0d read data",
              round,
              cycle + 1,
              req_taken,
              snp_delivered,
              sr_delivered,
              wd_delivered,
              rd_delivered
          );
      end

      if (round == 0) begin
        // Reset in mid-traffic
        @(negedge clk);
        rst_n = 1'b0;
        traffic_on = 1'b0;
        reset_state();
        $display("tb_isl_xbar: reset in mid-traffic");
      end else begin
        @(negedge clk);
        traffic_on = 1'b0;
        repeat (400) @(posedge clk);
        check_drained("final drain");
        check(exp_err.size() == 0 && errors_seen == 0, "protocol errors during legal traffic");
        check(sr_accepts > 0, "no StashAccept answer steered during traffic");
        check(held_waits > 0, "no read waited for a held partition during traffic");
        $display("tb_isl_xbar: %0d cycles of a read waiting at a held partition", held_waits);

        // Stash offers to one core are held once its SNP credits are spent
        $display("tb_isl_xbar: SnpStash against SNP credits");
        @(negedge clk);
        hold_credits = 1'b1;
        stash_core = 6 % P_CORES;
        stash_delivered = 0;
        stash_left = 3 * SNP_CREDITS;
        repeat (60) @(negedge clk);
        check(stash_delivered == SNP_CREDITS - 1, $sformatf(
              "%0d SnpStash delivered with %0d SNP credits held", stash_delivered, SNP_CREDITS));
        check(sn_snp_tgt != 0, "no SnpStash left waiting for a credit");

        // A line snoop takes the kept credit while the offers wait
        $display("tb_isl_xbar: line snoop on the last SNP credit");
        line_delivered = 0;
        line_left = 1;
        repeat (8) @(negedge clk);
        check(line_delivered == 1, "line snoop not sent on the last SNP credit");
        check(stash_delivered == SNP_CREDITS - 1, "SnpStash sent on the last SNP credit");

        // Credits come back slowly, offers go one at a time and line snoops still pass
        $display("tb_isl_xbar: SnpStash with slow SNP credit return");
        credit_gap   = 23;
        hold_credits = 1'b0;
        for (cycle = 0; cycle < 2; cycle = cycle + 1) begin
          repeat (3 * 23) @(negedge clk);
          line_delivered = 0;
          line_left = 1;
          repeat (8) @(negedge clk);
          check(line_delivered == 1, "line snoop waited while offers took the credits");
        end
        check(sn_snp_tgt != 0, "offers drained faster than the slow credits allow");
        credit_gap = 0;
        repeat (300) @(negedge clk);
        check(stash_delivered == 3 * SNP_CREDITS, $sformatf(
              "%0d of %0d SnpStash delivered after the credits came back",
              stash_delivered,
              3 * SNP_CREDITS
              ));
        check_drained("after SnpStash");

        // Request sent with no credit left
        $display("tb_isl_xbar: protocol errors");
        @(negedge clk);
        hold_ready = 1'b1;
        burst_core = 5 % P_CORES;
        burst_left = REQ_CREDITS + 1;
        repeat (REQ_CREDITS + 8) @(negedge clk);
        hold_ready = 1'b0;
        repeat (100) @(negedge clk);
        check(errors_seen == 1, $sformatf("%0d errors for one request without a credit", errors_seen
              ));

        // Messages naming a slice that does not exist, where the home field allows one
        if (P_SLICES < (1 << SLICE_W)) begin
          bad_srsp_core = 1;
          repeat (6) @(negedge clk);
          bad_wdat_core = P_CORES - 1;
          repeat (6) @(negedge clk);
          bad_srsp_core = 0;
          repeat (6) @(negedge clk);
          bad_wdat_core = 0;
          repeat (40) @(negedge clk);
          check(errors_seen == 5, $sformatf(
                "%0d errors after four misrouted messages", errors_seen - 1));
        end
        check(exp_err.size() == 0, $sformatf("%0d protocol errors never reported", exp_err.size()));
        check_drained("after protocol errors");

        // Bandwidth hold of one partition in one slice
        $display("tb_isl_xbar: held reads");
        hold_case();
        repeat (20) @(negedge clk);
        check_drained("after held reads");
      end
    end

    $display(
        "tb_isl_xbar: %0d requests (%0d trained), %0d snoops, %0d responses (%0d StashAccept), %0d beats, %0d read data",
        req_taken, tr_seen, snp_delivered, sr_delivered, sr_accepts, wd_delivered, rd_delivered);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_xbar: FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (2 * TRAFFIC_CYCLES + 2000));
    $fatal(1, "tb_isl_xbar: watchdog expired");
  end

endmodule
