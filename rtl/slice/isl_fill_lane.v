// Fill RDAT lane with skid

module isl_fill_lane (
    clk,
    rst_n,
    ms_beat_valid,
    ms_beat_tgt,
    ms_beat_op,
    ms_beat_txid,
    ms_beat_grant,
    ms_beat_idx,
    ms_beat_last,
    ms_beat_poison,
    ms_beat_home,
    ms_beat_data,
    ms_lane_room,
    ms_lane_pend,
    ms_lane_tgt,
    xb_lane_acc,
    ms_lane_op,
    ms_lane_txid,
    ms_lane_grant,
    ms_lane_beat,
    ms_lane_last,
    ms_lane_poison,
    ms_lane_home,
    ms_lane_data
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
  parameter LANE_BYPASS = 1;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam SKID_DEPTH = 2;
  localparam COUNT_W = 2;
  localparam MSG_W = RSP_OP_W + P_CORES * TXID_W + GNT_W + 3 + P_CORES * HOME_LOCAL_W + BEAT_BITS;

  input wire clk;
  input wire rst_n;
  input wire ms_beat_valid;
  input wire [P_CORES-1:0] ms_beat_tgt;
  input wire [RSP_OP_W-1:0] ms_beat_op;
  input wire [P_CORES*TXID_W-1:0] ms_beat_txid;
  input wire [GNT_W-1:0] ms_beat_grant;
  input wire ms_beat_idx;
  input wire ms_beat_last;
  input wire ms_beat_poison;
  input wire [P_CORES*HOME_LOCAL_W-1:0] ms_beat_home;
  input wire [BEAT_BITS-1:0] ms_beat_data;
  output wire ms_lane_room;
  output wire [P_CORES-1:0] ms_lane_pend;
  output wire [P_CORES-1:0] ms_lane_tgt;
  input wire [P_CORES-1:0] xb_lane_acc;
  output wire [RSP_OP_W-1:0] ms_lane_op;
  output wire [P_CORES*TXID_W-1:0] ms_lane_txid;
  output wire [GNT_W-1:0] ms_lane_grant;
  output wire ms_lane_beat;
  output wire ms_lane_last;
  output wire ms_lane_poison;
  output wire [P_CORES*HOME_LOCAL_W-1:0] ms_lane_home;
  output wire [BEAT_BITS-1:0] ms_lane_data;

  reg [COUNT_W-1:0] ms_skid_count;
  reg [P_CORES-1:0] ms_skid_tgt0;
  reg [P_CORES-1:0] ms_skid_tgt1;
  reg [MSG_W-1:0] ms_skid_msg0;
  reg [MSG_W-1:0] ms_skid_msg1;

  wire [MSG_W-1:0] ms_beat_msg;
  wire [MSG_W-1:0] ms_lane_msg;
  wire ms_lane_bypass;
  wire [P_CORES-1:0] ms_offer_left;
  wire ms_skid_pop;
  wire ms_skid_push;

  // Pack the message
  assign ms_beat_msg = {
    ms_beat_op,
    ms_beat_txid,
    ms_beat_grant,
    ms_beat_idx,
    ms_beat_last,
    ms_beat_poison,
    ms_beat_home,
    ms_beat_data
  };

  // Offer the head entry, or the new beat when the bypass is on and the skid is empty
  // Without the bypass every lane output comes straight from a skid register, because the
  // slice ports leave no time for a select behind them.
  assign ms_lane_bypass = (LANE_BYPASS != 0) && (ms_skid_count == {COUNT_W{1'b0}});
  assign ms_lane_tgt = ms_lane_bypass ? (ms_beat_valid ? ms_beat_tgt : {P_CORES{1'b0}}) :
      ms_skid_tgt0;
  assign ms_lane_msg = ms_lane_bypass ? ms_beat_msg : ms_skid_msg0;

  assign {
    ms_lane_op,
    ms_lane_txid,
    ms_lane_grant,
    ms_lane_beat,
    ms_lane_last,
    ms_lane_poison,
    ms_lane_home,
    ms_lane_data
  } = ms_lane_msg;

  // Retire the offered entry once every target took it
  // The accepts only steer the skid registers at the clock edge, so the crossbar arbitration
  // never reaches a lane output. A bypassed beat that every target took is not kept.
  assign ms_offer_left = ms_lane_tgt & ~xb_lane_acc;
  assign ms_skid_pop = (ms_skid_count != {COUNT_W{1'b0}}) && (ms_offer_left == {P_CORES{1'b0}});
  assign ms_skid_push = ms_beat_valid && !(ms_lane_bypass && (ms_offer_left == {P_CORES{1'b0}}));

  // Count only registers, so room never waits for the accepts
  assign ms_lane_room = (ms_skid_count != SKID_DEPTH[COUNT_W-1:0]);

  // Entries past the count hold no targets, so the OR covers exactly the waiting cores.
  assign ms_lane_pend = ms_skid_tgt0 | ms_skid_tgt1;

  // Update count and targets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_skid_count <= {COUNT_W{1'b0}};
      ms_skid_tgt0  <= {P_CORES{1'b0}};
      ms_skid_tgt1  <= {P_CORES{1'b0}};
    end else begin
      case (ms_skid_count)
        2'd0: begin
          ms_skid_count <= {{(COUNT_W - 1) {1'b0}}, ms_skid_push};
          if (!ms_skid_push) ms_skid_tgt0 <= {P_CORES{1'b0}};
          else if (ms_lane_bypass) ms_skid_tgt0 <= ms_offer_left;
          else ms_skid_tgt0 <= ms_beat_tgt;
        end
        2'd1: begin
          if (ms_skid_pop) begin
            ms_skid_count <= {{(COUNT_W - 1) {1'b0}}, ms_skid_push};
            ms_skid_tgt0  <= ms_skid_push ? ms_beat_tgt : {P_CORES{1'b0}};
          end else begin
            ms_skid_count <= ms_skid_push ? 2'd2 : 2'd1;
            ms_skid_tgt0  <= ms_offer_left;
            ms_skid_tgt1  <= ms_skid_push ? ms_beat_tgt : {P_CORES{1'b0}};
          end
        end
        default: begin
          // A full skid offers no room, so no beat arrives here
          if (ms_skid_pop) begin
            ms_skid_count <= 2'd1;
            ms_skid_tgt0  <= ms_skid_tgt1;
            ms_skid_tgt1  <= {P_CORES{1'b0}};
          end else begin
            ms_skid_tgt0 <= ms_offer_left;
          end
        end
      endcase
    end
  end

  // Move message payloads
  // An entry past the count is free, so it takes the beat bus whether or not a beat arrives.
  always @(posedge clk) begin
    if ((ms_skid_count == {COUNT_W{1'b0}}) || ms_skid_pop) begin
      ms_skid_msg0 <= (ms_skid_count == 2'd2) ? ms_skid_msg1 : ms_beat_msg;
    end
    if (ms_skid_count != 2'd2) ms_skid_msg1 <= ms_beat_msg;
  end

endmodule
