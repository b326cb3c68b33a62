// Crossbar read data path

module isl_xbar_rdat (
    clk,
    rst_n,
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
    rs_ro_data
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

  // Lanes per core: critical, fill and other lanes of every slice
  localparam LANES = 3 * P_SLICES;

  // Message fields as seen by one core
  localparam MSG_W = RSP_OP_W + TXID_W + GNT_W + 3 + HOME_W + BEAT_BITS;
  localparam DATA_LSB = 0;
  localparam HOME_LSB = DATA_LSB + BEAT_BITS;
  localparam POISON_LSB = HOME_LSB + HOME_W;
  localparam LAST_LSB = POISON_LSB + 1;
  localparam BEAT_LSB = LAST_LSB + 1;
  localparam GRANT_LSB = BEAT_LSB + 1;
  localparam TXID_LSB = GRANT_LSB + GNT_W;
  localparam OP_LSB = TXID_LSB + TXID_W;

  input wire clk;
  input wire rst_n;

  // Core read data ports
  output reg [P_CORES-1:0] rdat_valid;
  output reg [P_CORES*RSP_OP_W-1:0] rdat_op;
  output reg [P_CORES*TXID_W-1:0] rdat_txid;
  output reg [P_CORES*GNT_W-1:0] rdat_grant;
  output reg [P_CORES-1:0] rdat_beat;
  output reg [P_CORES-1:0] rdat_last;
  output reg [P_CORES-1:0] rdat_poison;
  output reg [P_CORES*HOME_W-1:0] rdat_home;
  output reg [P_CORES*BEAT_BITS-1:0] rdat_data;

  // Critical fill lanes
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

  // Other fill lanes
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

  // Response unit lanes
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

  // Home tag as the core sees it, needed only for tracked grants and WriteGo
  function [HOME_W-1:0] home_tag;
    input [RSP_OP_W-1:0] op;
    input [GNT_W-1:0] grant;
    input [SLICE_W-1:0] slice_idx;
    input [HOME_LOCAL_W-1:0] local_home;
    begin
      if ((op == RSP_WRITE_GO) ||
          (((op == RSP_DATA) || (op == RSP_GRANT)) && ((grant == GNT_S) || (grant == GNT_E))))
        home_tag = {slice_idx, local_home};
      else home_tag = {HOME_W{1'b0}};
    end
  endfunction

  genvar core;
  genvar slice;

  generate
    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      wire    [   P_SLICES-1:0] crit_req;
      wire    [   P_SLICES-1:0] fill_req;
      wire    [   P_SLICES-1:0] other_req;
      wire    [   P_SLICES-1:0] crit_gnt;
      wire    [   P_SLICES-1:0] fill_gnt;
      wire    [   P_SLICES-1:0] other_gnt;
      wire    [LANES*MSG_W-1:0] lane_msg;
      wire                      crit_any = |crit_req;
      wire                      fill_any = |fill_req;
      wire                      other_any = |other_req;
      wire                      take = crit_any || fill_any || other_any;
      wire    [      LANES-1:0] lane_sel;
      reg     [      MSG_W-1:0] pick_msg;
      integer                   pick;

      // Gather this core's view of every lane
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_lane
        assign crit_req[slice] = ms_rc_tgt[slice*P_CORES+core];
        assign fill_req[slice] = ms_rf_tgt[slice*P_CORES+core];
        assign other_req[slice] = rs_ro_tgt[slice*P_CORES+core];

        assign lane_msg[slice*MSG_W+:MSG_W] = {
          ms_rc_op[slice*RSP_OP_W+:RSP_OP_W],
          ms_rc_txid[(slice*P_CORES+core)*TXID_W+:TXID_W],
          ms_rc_grant[slice*GNT_W+:GNT_W],
          ms_rc_beat[slice],
          ms_rc_last[slice],
          ms_rc_poison[slice],
          home_tag(
              ms_rc_op[slice*RSP_OP_W+:RSP_OP_W],
              ms_rc_grant[slice*GNT_W+:GNT_W],
              slice[SLICE_W-1:0],
              ms_rc_home[(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W]
          ),
          ms_rc_data[slice*BEAT_BITS+:BEAT_BITS]
        };
        assign lane_msg[(P_SLICES+slice)*MSG_W+:MSG_W] = {
          ms_rf_op[slice*RSP_OP_W+:RSP_OP_W],
          ms_rf_txid[(slice*P_CORES+core)*TXID_W+:TXID_W],
          ms_rf_grant[slice*GNT_W+:GNT_W],
          ms_rf_beat[slice],
          ms_rf_last[slice],
          ms_rf_poison[slice],
          home_tag(
              ms_rf_op[slice*RSP_OP_W+:RSP_OP_W],
              ms_rf_grant[slice*GNT_W+:GNT_W],
              slice[SLICE_W-1:0],
              ms_rf_home[(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W]
          ),
          ms_rf_data[slice*BEAT_BITS+:BEAT_BITS]
        };
        assign lane_msg[(2*P_SLICES+slice)*MSG_W+:MSG_W] = {
          rs_ro_op[slice*RSP_OP_W+:RSP_OP_W],
          rs_ro_txid[(slice*P_CORES+core)*TXID_W+:TXID_W],
          rs_ro_grant[slice*GNT_W+:GNT_W],
          rs_ro_beat[slice],
          rs_ro_last[slice],
          rs_ro_poison[slice],
          home_tag(
              rs_ro_op[slice*RSP_OP_W+:RSP_OP_W],
              rs_ro_grant[slice*GNT_W+:GNT_W],
              slice[SLICE_W-1:0],
              rs_ro_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W]
          ),
          rs_ro_data[slice*BEAT_BITS+:BEAT_BITS]
        };

        assign xb_rc_acc[slice*P_CORES+core] = lane_sel[slice];
        assign xb_rf_acc[slice*P_CORES+core] = lane_sel[P_SLICES+slice];
        assign xb_ro_acc[slice*P_CORES+core] = lane_sel[2*P_SLICES+slice];
      end

      // Arbitrate within each class
      isl_rr_arb #(
          .N(P_SLICES)
      ) u_crit_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (crit_req),
          .arb_gnt    (crit_gnt),
          .arb_advance(crit_any)
      );

      isl_rr_arb #(
          .N(P_SLICES)
      ) u_fill_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (fill_req),
          .arb_gnt    (fill_gnt),
          .arb_advance(fill_any && !crit_any)
      );

      isl_rr_arb #(
          .N(P_SLICES)
      ) u_other_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (other_req),
          .arb_gnt    (other_gnt),
          .arb_advance(other_any && !crit_any && !fill_any)
      );

      // Prefer critical, then fill beats
      assign lane_sel = crit_any ? {{(2 * P_SLICES) {1'b0}}, crit_gnt} :
          fill_any ? {{P_SLICES{1'b0}}, fill_gnt, {P_SLICES{1'b0}}} :
          {other_gnt, {(2 * P_SLICES) {1'b0}}};

      always @* begin
        pick_msg = {MSG_W{1'b0}};
        for (pick = 0; pick < LANES; pick = pick + 1) begin
          if (lane_sel[pick]) pick_msg = pick_msg | lane_msg[pick*MSG_W+:MSG_W];
        end
      end

      wire [RSP_OP_W-1:0] pick_op = pick_msg[OP_LSB+:RSP_OP_W];
      wire [GNT_W-1:0] pick_grant = pick_msg[GRANT_LSB+:GNT_W];

      // Fields load every cycle and read zero when idle, which keeps the grant off the enables
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rdat_valid[core] <= 1'b0;
          rdat_op[core*RSP_OP_W+:RSP_OP_W] <= {RSP_OP_W{1'b0}};
          rdat_txid[core*TXID_W+:TXID_W] <= {TXID_W{1'b0}};
          rdat_grant[core*GNT_W+:GNT_W] <= {GNT_W{1'b0}};
          rdat_beat[core] <= 1'b0;
          rdat_last[core] <= 1'b0;
          rdat_poison[core] <= 1'b0;
          rdat_home[core*HOME_W+:HOME_W] <= {HOME_W{1'b0}};
        end else begin
          rdat_valid[core] <= take;
          rdat_op[core*RSP_OP_W+:RSP_OP_W] <= pick_op;
          rdat_txid[core*TXID_W+:TXID_W] <= pick_msg[TXID_LSB+:TXID_W];
          rdat_grant[core*GNT_W+:GNT_W] <= pick_grant;
          rdat_beat[core] <= pick_msg[BEAT_LSB];
          rdat_last[core] <= pick_msg[LAST_LSB];
          rdat_poison[core] <= pick_msg[POISON_LSB];
          rdat_home[core*HOME_W+:HOME_W] <= pick_msg[HOME_LSB+:HOME_W];
        end
      end

      always @(posedge clk) begin
        rdat_data[core*BEAT_BITS+:BEAT_BITS] <= pick_msg[DATA_LSB+:BEAT_BITS];
      end
    end
  endgenerate

endmodule
