// Fill RDAT lane output buffer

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

  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = 2;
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

  // Two-slot output buffer
  reg [COUNT_W-1:0] ms_slot_count;
  reg ms_slot_full;
  reg ms_slot_write;
  reg ms_slot_read;
  reg [P_CORES-1:0] ms_slot_tgt0;
  reg [P_CORES-1:0] ms_slot_tgt1;
  reg [MSG_W-1:0] ms_slot_msg0;
  reg [MSG_W-1:0] ms_slot_msg1;

  wire [MSG_W-1:0] ms_beat_msg;
  wire [MSG_W-1:0] ms_lane_msg;
  wire [P_CORES-1:0] ms_head_tgt;
  wire [MSG_W-1:0] ms_head_msg;
  wire ms_lane_bypass;
  wire [P_CORES-1:0] ms_offer_left;
  wire ms_slot_pop;
  wire ms_slot_push;
  wire [P_CORES-1:0] ms_push_tgt;
  wire [COUNT_W-1:0] ms_slot_count_next;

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

  // Offer the older slot, or the new beat when the bypass is on and the buffer is empty
  // Without the bypass every lane output comes from a slot register through a two-way mux,
  // because the slice ports leave no time for a longer select behind them.
  assign ms_lane_bypass = (LANE_BYPASS != 0) && (ms_slot_count == {COUNT_W{1'b0}});
  assign ms_head_tgt = ms_slot_read ? ms_slot_tgt1 : ms_slot_tgt0;
  assign ms_head_msg = ms_slot_read ? ms_slot_msg1 : ms_slot_msg0;
  assign ms_lane_tgt = ms_lane_bypass ? (ms_beat_valid ? ms_beat_tgt : {P_CORES{1'b0}}) :
      ms_head_tgt;
  assign ms_lane_msg = ms_lane_bypass ? ms_beat_msg : ms_head_msg;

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

  // Retire the offered slot once every target took it
  // The accepts move only the read pointer, the level and the target bits, so the crossbar
  // arbitration never reaches a data register enable. A bypassed beat that every target took
  // is not kept.
  assign ms_offer_left = ms_lane_tgt & ~xb_lane_acc;
  assign ms_slot_pop = (ms_slot_count != {COUNT_W{1'b0}}) && (ms_offer_left == {P_CORES{1'b0}});
  assign ms_slot_push = ms_beat_valid && !(ms_lane_bypass && (ms_offer_left == {P_CORES{1'b0}}));
  assign ms_push_tgt = ms_lane_bypass ? ms_offer_left : ms_beat_tgt;
  assign ms_slot_count_next = ms_slot_count + (ms_slot_push ? COUNT_ONE : {COUNT_W{1'b0}}) -
      (ms_slot_pop ? COUNT_ONE : {COUNT_W{1'b0}});

  // Room and waiting cores come from registers only
  // A slot past the level holds no targets, so the OR covers exactly the waiting cores.
  assign ms_lane_room = !ms_slot_full;
  assign ms_lane_pend = ms_slot_tgt0 | ms_slot_tgt1;

  // Step pointers, level and targets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_slot_count <= {COUNT_W{1'b0}};
      ms_slot_full  <= 1'b0;
      ms_slot_write <= 1'b0;
      ms_slot_read  <= 1'b0;
      ms_slot_tgt0  <= {P_CORES{1'b0}};
      ms_slot_tgt1  <= {P_CORES{1'b0}};
    end else begin
      ms_slot_count <= ms_slot_count_next;
      ms_slot_full  <= ms_slot_count_next == COUNT_FULL;
      if (ms_slot_push) ms_slot_write <= !ms_slot_write;
      if (ms_slot_pop) ms_slot_read <= !ms_slot_read;

      // The offered slot keeps the cores that have not taken it, and a push fills the other
      if ((ms_slot_count != {COUNT_W{1'b0}}) && !ms_slot_read) ms_slot_tgt0 <= ms_offer_left;
      else if (ms_slot_push && !ms_slot_write) ms_slot_tgt0 <= ms_push_tgt;
      if ((ms_slot_count != {COUNT_W{1'b0}}) && ms_slot_read) ms_slot_tgt1 <= ms_offer_left;
      else if (ms_slot_push && ms_slot_write) ms_slot_tgt1 <= ms_push_tgt;
    end
  end

  // Load the free slot from the beat bus
  // The slot under the write pointer is free whenever the buffer was not full at the clock,
  // so it takes the bus whether or not a beat arrives and the push only counts it.
  always @(posedge clk) begin
    if (!ms_slot_full && !ms_slot_write) ms_slot_msg0 <= ms_beat_msg;
    if (!ms_slot_full && ms_slot_write) ms_slot_msg1 <= ms_beat_msg;
  end

endmodule
