// Core crossbar

module isl_xbar (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_beat,
    req_txid,
    req_part,
    req_credit,
    bw_hold,
    xb_rq_valid,
    xb_rq_ready,
    xb_rq_core,
    xb_rq_op,
    xb_rq_addr,
    xb_rq_beat,
    xb_rq_txid,
    xb_rq_part,
    snp_valid,
    snp_op,
    snp_addr,
    snp_limit,
    snp_home,
    snp_credit,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    sn_snp_tgt,
    xb_snp_acc,
    sn_snp_op,
    sn_snp_addr,
    sn_snp_limit,
    sn_snp_home,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    xb_sr_txid,
    wdat_valid,
    wdat_home,
    wdat_beat,
    wdat_last,
    wdat_poison,
    wdat_data,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_home,
    xb_wd_beat,
    xb_wd_last,
    xb_wd_poison,
    xb_wd_data,
    rdat_valid,
    rdat_op,
    rdat_txid,
    rdat_grant,
    rdat_beat,
    rdat_last,
    rdat_poison,
    rdat_home,
    rdat_data,
    ms_rc_tgt,
    xb_rc_acc,
    ms_rc_op,
    ms_rc_txid,
    ms_rc_grant,
    ms_rc_beat,
    ms_rc_last,
    ms_rc_poison,
    ms_rc_home,
    ms_rc_data,
    ms_rf_tgt,
    xb_rf_acc,
    ms_rf_op,
    ms_rf_txid,
    ms_rf_grant,
    ms_rf_beat,
    ms_rf_last,
    ms_rf_poison,
    ms_rf_home,
    ms_rf_data,
    rs_ro_tgt,
    xb_ro_acc,
    rs_ro_op,
    rs_ro_txid,
    rs_ro_grant,
    rs_ro_beat,
    rs_ro_last,
    rs_ro_poison,
    rs_ro_home,
    rs_ro_data,
    xb_err_valid,
    xb_err_kind,
    xb_err_slice,
    xb_err_info,
    xb_err_many,
    xb_tr_valid,
    xb_tr_op,
    xb_tr_addr,
    xb_tr_part
);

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
  `include "isl_regs.vh"

  localparam INFO_W = 16;
  localparam PINFO_CORE_W = INFO_W - PINFO_CORE_LSB;
  localparam BAD_W = 3 * P_CORES;
  localparam [BAD_W-1:0] BAD_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Requests and credits
  input wire [P_CORES-1:0] req_valid;
  input wire [P_CORES*REQ_OP_W-1:0] req_op;
  input wire [P_CORES*LINE_W-1:0] req_addr;
  input wire [P_CORES-1:0] req_beat;
  input wire [P_CORES*TXID_W-1:0] req_txid;
  input wire [P_CORES*PART_W-1:0] req_part;
  output wire [P_CORES-1:0] req_credit;
  input wire [P_SLICES*PARTS-1:0] bw_hold;
  output wire [P_SLICES-1:0] xb_rq_valid;
  input wire [P_SLICES-1:0] xb_rq_ready;
  output wire [P_SLICES*CORE_W-1:0] xb_rq_core;
  output wire [P_SLICES*REQ_OP_W-1:0] xb_rq_op;
  output wire [P_SLICES*LINE_W-1:0] xb_rq_addr;
  output wire [P_SLICES-1:0] xb_rq_beat;
  output wire [P_SLICES*TXID_W-1:0] xb_rq_txid;
  output wire [P_SLICES*PART_W-1:0] xb_rq_part;

  // Snoops and snoop responses
  output wire [P_CORES-1:0] snp_valid;
  output wire [P_CORES*SNP_OP_W-1:0] snp_op;
  output wire [P_CORES*LINE_W-1:0] snp_addr;
  output wire [P_CORES*LINE_W-1:0] snp_limit;
  output wire [P_CORES*HOME_W-1:0] snp_home;
  input wire [P_CORES-1:0] snp_credit;
  input wire [P_CORES-1:0] srsp_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] srsp_op;
  input wire [P_CORES*HOME_W-1:0] srsp_home;
  input wire [P_CORES*TXID_W-1:0] srsp_txid;
  input wire [P_SLICES*P_CORES-1:0] sn_snp_tgt;
  output wire [P_SLICES*P_CORES-1:0] xb_snp_acc;
  input wire [P_SLICES*SNP_OP_W-1:0] sn_snp_op;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_addr;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_limit;
  input wire [P_SLICES*HOME_LOCAL_W-1:0] sn_snp_home;
  output wire [P_SLICES*P_CORES-1:0] xb_sr_valid;
  output wire [P_SLICES*P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  output wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  output wire [P_SLICES*P_CORES*TXID_W-1:0] xb_sr_txid;

  // Write data
  input wire [P_CORES-1:0] wdat_valid;
  input wire [P_CORES*HOME_W-1:0] wdat_home;
  input wire [P_CORES-1:0] wdat_beat;
  input wire [P_CORES-1:0] wdat_last;
  input wire [P_CORES-1:0] wdat_poison;
  input wire [P_CORES*BEAT_BITS-1:0] wdat_data;
  output wire [P_SLICES-1:0] xb_wd_valid;
  output wire [P_SLICES*CORE_W-1:0] xb_wd_core;
  output wire [P_SLICES*HOME_LOCAL_W-1:0] xb_wd_home;
  output wire [P_SLICES-1:0] xb_wd_beat;
  output wire [P_SLICES-1:0] xb_wd_last;
  output wire [P_SLICES-1:0] xb_wd_poison;
  output wire [P_SLICES*BEAT_BITS-1:0] xb_wd_data;

  // Read data and slice lanes
  output wire [P_CORES-1:0] rdat_valid;
  output wire [P_CORES*RSP_OP_W-1:0] rdat_op;
  output wire [P_CORES*TXID_W-1:0] rdat_txid;
  output wire [P_CORES*GNT_W-1:0] rdat_grant;
  output wire [P_CORES-1:0] rdat_beat;
  output wire [P_CORES-1:0] rdat_last;
  output wire [P_CORES-1:0] rdat_poison;
  output wire [P_CORES*HOME_W-1:0] rdat_home;
  output wire [P_CORES*BEAT_BITS-1:0] rdat_data;
  input wire [P_SLICES*P_CORES-1:0] ms_rc_tgt;
  output wire [P_SLICES*P_CORES-1:0] xb_rc_acc;
  input wire [P_SLICES*RSP_OP_W-1:0] ms_rc_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rc_txid;
  input wire [P_SLICES*GNT_W-1:0] ms_rc_grant;
  input wire [P_SLICES-1:0] ms_rc_beat;
  input wire [P_SLICES-1:0] ms_rc_last;
  input wire [P_SLICES-1:0] ms_rc_poison;
  input wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  input wire [P_SLICES*BEAT_BITS-1:0] ms_rc_data;
  input wire [P_SLICES*P_CORES-1:0] ms_rf_tgt;
  output wire [P_SLICES*P_CORES-1:0] xb_rf_acc;
  input wire [P_SLICES*RSP_OP_W-1:0] ms_rf_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rf_txid;
  input wire [P_SLICES*GNT_W-1:0] ms_rf_grant;
  input wire [P_SLICES-1:0] ms_rf_beat;
  input wire [P_SLICES-1:0] ms_rf_last;
  input wire [P_SLICES-1:0] ms_rf_poison;
  input wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  input wire [P_SLICES*BEAT_BITS-1:0] ms_rf_data;
  input wire [P_SLICES*P_CORES-1:0] rs_ro_tgt;
  output wire [P_SLICES*P_CORES-1:0] xb_ro_acc;
  input wire [P_SLICES*RSP_OP_W-1:0] rs_ro_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] rs_ro_txid;
  input wire [P_SLICES*GNT_W-1:0] rs_ro_grant;
  input wire [P_SLICES-1:0] rs_ro_beat;
  input wire [P_SLICES-1:0] rs_ro_last;
  input wire [P_SLICES-1:0] rs_ro_poison;
  input wire [P_SLICES*HOME_LOCAL_W-1:0] rs_ro_home;
  input wire [P_SLICES*BEAT_BITS-1:0] rs_ro_data;

  // Protocol errors to the configuration block
  output reg xb_err_valid;
  output reg [2:0] xb_err_kind;
  output reg [SLICE_W-1:0] xb_err_slice;
  output reg [INFO_W-1:0] xb_err_info;
  output reg xb_err_many;

  // Requests in the port registers, for prefetch training
  output wire [P_CORES-1:0] xb_tr_valid;
  output wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  output wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  output wire [P_CORES*PART_W-1:0] xb_tr_part;

  // Dropped messages per core
  wire [P_CORES-1:0] xq_bad;
  wire [P_CORES*REQ_OP_W-1:0] xq_bad_op;
  wire [P_CORES*TXID_W-1:0] xq_bad_txid;
  wire [P_CORES*SLICE_W-1:0] xq_bad_slice;
  wire [P_CORES-1:0] xs_bad;
  wire [P_CORES*SRSP_OP_W-1:0] xs_bad_op;
  wire [P_CORES*HOME_W-1:0] xs_bad_home;
  wire [P_CORES-1:0] xw_bad;
  wire [P_CORES*HOME_W-1:0] xw_bad_home;

  // Route requests by slice hash
  isl_xbar_req #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_beat(req_beat),
      .req_txid(req_txid),
      .req_part(req_part),
      .req_credit(req_credit),
      .bw_hold(bw_hold),
      .xb_rq_valid(xb_rq_valid),
      .xb_rq_ready(xb_rq_ready),
      .xb_rq_core(xb_rq_core),
      .xb_rq_op(xb_rq_op),
      .xb_rq_addr(xb_rq_addr),
      .xb_rq_beat(xb_rq_beat),
      .xb_rq_txid(xb_rq_txid),
      .xb_rq_part(xb_rq_part),
      .xq_bad(xq_bad),
      .xq_bad_op(xq_bad_op),
      .xq_bad_txid(xq_bad_txid),
      .xq_bad_slice(xq_bad_slice),
      .xb_tr_valid(xb_tr_valid),
      .xb_tr_op(xb_tr_op),
      .xb_tr_addr(xb_tr_addr),
      .xb_tr_part(xb_tr_part)
  );

  // Deliver snoops against credits
  isl_xbar_snp #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .snp_valid(snp_valid),
      .snp_op(snp_op),
      .snp_addr(snp_addr),
      .snp_limit(snp_limit),
      .snp_home(snp_home),
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .srsp_txid(srsp_txid),
      .sn_snp_tgt(sn_snp_tgt),
      .xb_snp_acc(xb_snp_acc),
      .sn_snp_op(sn_snp_op),
      .sn_snp_addr(sn_snp_addr),
      .sn_snp_limit(sn_snp_limit),
      .sn_snp_home(sn_snp_home),
      .xb_sr_valid(xb_sr_valid),
      .xb_sr_op(xb_sr_op),
      .xb_sr_home(xb_sr_home),
      .xb_sr_txid(xb_sr_txid),
      .xs_bad(xs_bad),
      .xs_bad_op(xs_bad_op),
      .xs_bad_home(xs_bad_home)
  );

  // Queue and route write data
  isl_xbar_wdat #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_wdat (
      .clk(clk),
      .rst_n(rst_n),
      .wdat_valid(wdat_valid),
      .wdat_home(wdat_home),
      .wdat_beat(wdat_beat),
      .wdat_last(wdat_last),
      .wdat_poison(wdat_poison),
      .wdat_data(wdat_data),
      .xb_wd_valid(xb_wd_valid),
      .xb_wd_core(xb_wd_core),
      .xb_wd_home(xb_wd_home),
      .xb_wd_beat(xb_wd_beat),
      .xb_wd_last(xb_wd_last),
      .xb_wd_poison(xb_wd_poison),
      .xb_wd_data(xb_wd_data),
      .xw_bad(xw_bad),
      .xw_bad_home(xw_bad_home)
  );

  // Arbitrate read data per core
  isl_xbar_rdat #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_rdat (
      .clk(clk),
      .rst_n(rst_n),
      .rdat_valid(rdat_valid),
      .rdat_op(rdat_op),
      .rdat_txid(rdat_txid),
      .rdat_grant(rdat_grant),
      .rdat_beat(rdat_beat),
      .rdat_last(rdat_last),
      .rdat_poison(rdat_poison),
      .rdat_home(rdat_home),
      .rdat_data(rdat_data),
      .ms_rc_tgt(ms_rc_tgt),
      .xb_rc_acc(xb_rc_acc),
      .ms_rc_op(ms_rc_op),
      .ms_rc_txid(ms_rc_txid),
      .ms_rc_grant(ms_rc_grant),
      .ms_rc_beat(ms_rc_beat),
      .ms_rc_last(ms_rc_last),
      .ms_rc_poison(ms_rc_poison),
      .ms_rc_home(ms_rc_home),
      .ms_rc_data(ms_rc_data),
      .ms_rf_tgt(ms_rf_tgt),
      .xb_rf_acc(xb_rf_acc),
      .ms_rf_op(ms_rf_op),
      .ms_rf_txid(ms_rf_txid),
      .ms_rf_grant(ms_rf_grant),
      .ms_rf_beat(ms_rf_beat),
      .ms_rf_last(ms_rf_last),
      .ms_rf_poison(ms_rf_poison),
      .ms_rf_home(ms_rf_home),
      .ms_rf_data(ms_rf_data),
      .rs_ro_tgt(rs_ro_tgt),
      .xb_ro_acc(xb_ro_acc),
      .rs_ro_op(rs_ro_op),
      .rs_ro_txid(rs_ro_txid),
      .rs_ro_grant(rs_ro_grant),
      .rs_ro_beat(rs_ro_beat),
      .rs_ro_last(rs_ro_last),
      .rs_ro_poison(rs_ro_poison),
      .rs_ro_home(rs_ro_home),
      .rs_ro_data(rs_ro_data)
  );

  // Pick one dropped message to log: requests, then snoop responses, then write data, each
  // from the lowest core
  wire [BAD_W-1:0] xb_bad_all = {xw_bad, xs_bad, xq_bad};
  reg xb_pick_valid;
  reg [2:0] xb_pick_kind;
  reg [SLICE_W-1:0] xb_pick_slice;
  reg [INFO_W-1:0] xb_pick_info;
  reg [3:0] xb_pick_core;
  integer core;

  always @* begin
    xb_pick_valid = 1'b0;
    xb_pick_kind  = ERR_KIND_NO_SLICE;
    xb_pick_slice = {SLICE_W{1'b0}};
    xb_pick_info  = {INFO_W{1'b0}};
    for (core = P_CORES - 1; core >= 0; core = core - 1) begin
      xb_pick_core = core[3:0];
      if (xw_bad[core]) begin
        xb_pick_valid = 1'b1;
        xb_pick_kind = ERR_KIND_NO_SLICE;
        xb_pick_slice = xw_bad_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W];
        xb_pick_info = {INFO_W{1'b0}};
        xb_pick_info[PINFO_CORE_LSB+:PINFO_CORE_W] = xb_pick_core[PINFO_CORE_W-1:0];
        xb_pick_info[PINFO_WDAT] = 1'b1;
        xb_pick_info[HOME_LOCAL_W-1:0] = xw_bad_home[core*HOME_W+:HOME_LOCAL_W];
      end
    end
    for (core = P_CORES - 1; core >= 0; core = core - 1) begin
      xb_pick_core = core[3:0];
      if (xs_bad[core]) begin
        xb_pick_valid = 1'b1;
        xb_pick_kind = ERR_KIND_NO_SLICE;
        xb_pick_slice = xs_bad_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W];
        xb_pick_info = {INFO_W{1'b0}};
        xb_pick_info[PINFO_CORE_LSB+:PINFO_CORE_W] = xb_pick_core[PINFO_CORE_W-1:0];
        xb_pick_info[PINFO_OP_LSB+:SRSP_OP_W] = xs_bad_op[core*SRSP_OP_W+:SRSP_OP_W];
        xb_pick_info[PINFO_SRSP] = 1'b1;
        xb_pick_info[HOME_LOCAL_W-1:0] = xs_bad_home[core*HOME_W+:HOME_LOCAL_W];
      end
    end
    for (core = P_CORES - 1; core >= 0; core = core - 1) begin
      xb_pick_core = core[3:0];
      if (xq_bad[core]) begin
        xb_pick_valid = 1'b1;
        xb_pick_kind = ERR_KIND_NO_CREDIT;
        xb_pick_slice = xq_bad_slice[core*SLICE_W+:SLICE_W];
        xb_pick_info = {
          xb_pick_core,
          1'b0,
          xq_bad_op[core*REQ_OP_W+:REQ_OP_W],
          4'b0000,
          xq_bad_txid[core*TXID_W+:TXID_W]
        };
      end
    end
  end

  // Register the event, with a flag when more than one message was dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_err_valid <= 1'b0;
      xb_err_kind  <= 3'd0;
      xb_err_slice <= {SLICE_W{1'b0}};
      xb_err_info  <= {INFO_W{1'b0}};
      xb_err_many  <= 1'b0;
    end else begin
      xb_err_valid <= xb_pick_valid;
      xb_err_kind  <= xb_pick_kind;
      xb_err_slice <= xb_pick_slice;
      xb_err_info  <= xb_pick_info;
      xb_err_many  <= |(xb_bad_all & (xb_bad_all - BAD_ONE));
    end
  end

endmodule
