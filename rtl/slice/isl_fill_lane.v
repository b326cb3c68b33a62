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
  reg [P_CORES-1:0] ms_acc_d1;

  wire [MSG_W-1:0] ms_beat_msg;
  reg [MSG_W-1:0] ms_lane_msg;
  reg [P_CORES-1:0] ms_lane_tgt_mux;
  wire [P_CORES-1:0] ms_head_left;
  wire ms_skid_pop;
  wire ms_skid_push;
  wire [COUNT_W-1:0] ms_kept_count;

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

  // Retire the head with last cycle's accepts
  // The accept vector is only registered here, so the crossbar arbitration never reaches the
  // skid controls. A head that every target took shows no targets and leaves at once.
  assign ms_head_left = ms_skid_tgt0 & ~ms_acc_d1;
  assign ms_skid_pop = (ms_skid_count != {COUNT_W{1'b0}}) && (ms_head_left == {P_CORES{1'b0}});
  assign ms_kept_count = ms_skid_count - {{(COUNT_W - 1) {1'b0}}, ms_skid_pop};
  assign ms_lane_room = (ms_kept_count != SKID_DEPTH[COUNT_W-1:0]);
  assign ms_skid_push = ms_beat_valid;

  // Entries past the count hold no targets, so the OR covers exactly the waiting cores.
  assign ms_lane_pend = ms_head_left | ms_skid_tgt1;

  // Offer the oldest kept entry, or the new beat when the bypass is on
  always @* begin
    if (ms_kept_count == {COUNT_W{1'b0}}) begin
      ms_lane_tgt_mux = ((LANE_BYPASS != 0) && ms_beat_valid) ? ms_beat_tgt : {P_CORES{1'b0}};
      ms_lane_msg = (LANE_BYPASS != 0) ? ms_beat_msg : ms_skid_msg0;
    end else if (ms_skid_pop) begin
      ms_lane_tgt_mux = ms_skid_tgt1;
      ms_lane_msg = ms_skid_msg1;
    end else begin
      ms_lane_tgt_mux = ms_head_left;
      ms_lane_msg = ms_skid_msg0;
    end
  end

  assign ms_lane_tgt = ms_lane_tgt_mux;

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

  // Update count, targets and accepts
  // Every beat enters the skid, because whether its targets took it is known only next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_skid_count <= {COUNT_W{1'b0}};
      ms_skid_tgt0  <= {P_CORES{1'b0}};
      ms_skid_tgt1  <= {P_CORES{1'b0}};
      ms_acc_d1     <= {P_CORES{1'b0}};
    end else begin
      ms_skid_count <= ms_kept_count + {{(COUNT_W - 1) {1'b0}}, ms_skid_push};
      ms_acc_d1 <= xb_lane_acc;
      case (ms_kept_count)
        2'd0: begin
          ms_skid_tgt0 <= ms_skid_push ? ms_beat_tgt : {P_CORES{1'b0}};
          ms_skid_tgt1 <= {P_CORES{1'b0}};
        end
        2'd1: begin
          ms_skid_tgt0 <= ms_skid_pop ? ms_skid_tgt1 : ms_head_left;
          ms_skid_tgt1 <= ms_skid_push ? ms_beat_tgt : {P_CORES{1'b0}};
        end
        default: begin
          ms_skid_tgt0 <= ms_head_left;
        end
      endcase
    end
  end

  // Move message payloads
  always @(posedge clk) begin
    case (ms_kept_count)
      2'd0: begin
        if (ms_skid_push) ms_skid_msg0 <= ms_beat_msg;
      end
      2'd1: begin
        if (ms_skid_pop) ms_skid_msg0 <= ms_skid_msg1;
        if (ms_skid_push) ms_skid_msg1 <= ms_beat_msg;
      end
      default: begin
      end
    endcase
  end

endmodule
