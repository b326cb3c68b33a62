// Response buffer

module isl_rsp (
    clk,
    rst_n,
    fe_rs_resv,
    tp_rs_unresv,
    rs_room,
    tp_rs_valid,
    tp_rs_core,
    tp_rs_op,
    tp_rs_txid,
    tp_rs_grant,
    tp_rs_home,
    dc_rs_valid,
    dc_rs_core,
    dc_rs_txid,
    dc_rs_grant,
    dc_rs_home,
    dc_rs_beat,
    dc_rs_data,
    dc_rs_poison,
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

  localparam RS_DEPTH = 16;
  localparam RS_PTR_W = 4;
  localparam RS_COUNT_W = 5;
  localparam RS_ROOM_W = 6;
  localparam [RS_PTR_W-1:0] PTR_ONE = 1;
  localparam [RS_ROOM_W-1:0] ROOM_FULL = RS_DEPTH;
  localparam [RS_ROOM_W-1:0] ROOM_TWO = 2;
  localparam ALIGN_STAGES = 3;
  localparam HDR_W = CORE_W + RSP_OP_W + TXID_W + GNT_W + HOME_LOCAL_W;

  input wire clk;
  input wire rst_n;
  input wire fe_rs_resv;
  input wire [1:0] tp_rs_unresv;
  output reg [RS_ROOM_W-1:0] rs_room;
  input wire tp_rs_valid;
  input wire [CORE_W-1:0] tp_rs_core;
  input wire [RSP_OP_W-1:0] tp_rs_op;
  input wire [TXID_W-1:0] tp_rs_txid;
  input wire [GNT_W-1:0] tp_rs_grant;
  input wire [HOME_LOCAL_W-1:0] tp_rs_home;
  input wire dc_rs_valid;
  input wire [CORE_W-1:0] dc_rs_core;
  input wire [TXID_W-1:0] dc_rs_txid;
  input wire [GNT_W-1:0] dc_rs_grant;
  input wire [HOME_LOCAL_W-1:0] dc_rs_home;
  input wire dc_rs_beat;
  input wire [LINE_BITS-1:0] dc_rs_data;
  input wire [1:0] dc_rs_poison;
  output wire [P_CORES-1:0] rs_ro_tgt;
  input wire [P_CORES-1:0] xb_ro_acc;
  output wire [RSP_OP_W-1:0] rs_ro_op;
  output wire [P_CORES*TXID_W-1:0] rs_ro_txid;
  output wire [GNT_W-1:0] rs_ro_grant;
  output wire rs_ro_beat;
  output wire rs_ro_last;
  output wire rs_ro_poison;
  output wire [HOME_LOCAL_W-1:0] rs_ro_home;
  output wire [BEAT_BITS-1:0] rs_ro_data;

  // Dataless responses delayed to line up with D3
  reg [ALIGN_STAGES-1:0] rs_align_valid;
  reg [ALIGN_STAGES*HDR_W-1:0] rs_align_hdr;
  wire rs_late_valid;
  wire [HDR_W-1:0] rs_late_hdr;

  // Beat slots
  reg [HDR_W-1:0] rs_hdr_mem[0:RS_DEPTH-1];
  reg rs_beat_mem[0:RS_DEPTH-1];
  reg rs_last_mem[0:RS_DEPTH-1];
  reg rs_poison_mem[0:RS_DEPTH-1];
  reg [BEAT_BITS-1:0] rs_data_mem[0:RS_DEPTH-1];
  reg [RS_PTR_W-1:0] rs_wr_ptr;
  reg [RS_PTR_W-1:0] rs_rd_ptr;
  reg [RS_COUNT_W-1:0] rs_count;

  // Data beats in order, critical first
  wire [HDR_W-1:0] rs_data_hdr;
  wire [BEAT_BITS-1:0] rs_first_data;
  wire [BEAT_BITS-1:0] rs_second_data;
  wire rs_first_poison;
  wire rs_second_poison;
  wire [RS_PTR_W-1:0] rs_data_ptr;
  wire [RS_COUNT_W-1:0] rs_push_count;

  // Head
  wire rs_head_valid;
  wire [HDR_W-1:0] rs_head_hdr;
  wire [CORE_W-1:0] rs_head_core;
  wire [TXID_W-1:0] rs_head_txid;
  wire rs_pop;

  // Room update
  wire [RS_ROOM_W-1:0] rs_room_take;
  wire [RS_ROOM_W-1:0] rs_room_give;

  // Align dataless responses with hit data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_align_valid <= {ALIGN_STAGES{1'b0}};
    end else begin
      rs_align_valid <= {rs_align_valid[ALIGN_STAGES-2:0], tp_rs_valid};
    end
  end

  always @(posedge clk) begin
    rs_align_hdr <= {
      rs_align_hdr[(ALIGN_STAGES-1)*HDR_W-1:0],
      tp_rs_core,
      tp_rs_op,
      tp_rs_txid,
      tp_rs_grant,
      tp_rs_home
    };
  end

  assign rs_late_valid = rs_align_valid[ALIGN_STAGES-1];
  assign rs_late_hdr = rs_align_hdr[(ALIGN_STAGES-1)*HDR_W+:HDR_W];

  // Order data beats
  assign rs_data_hdr = {dc_rs_core, RSP_DATA, dc_rs_txid, dc_rs_grant, dc_rs_home};
  assign rs_first_data = dc_rs_beat ? dc_rs_data[BEAT_BITS+:BEAT_BITS] : dc_rs_data[0+:BEAT_BITS];
  assign rs_second_data = dc_rs_beat ? dc_rs_data[0+:BEAT_BITS] : dc_rs_data[BEAT_BITS+:BEAT_BITS];
  assign rs_first_poison = dc_rs_beat ? dc_rs_poison[1] : dc_rs_poison[0];
  assign rs_second_poison = dc_rs_beat ? dc_rs_poison[0] : dc_rs_poison[1];

  // Put a dataless response of the same cycle first
  assign rs_data_ptr = rs_late_valid ? rs_wr_ptr + PTR_ONE : rs_wr_ptr;
  assign rs_push_count = {{(RS_COUNT_W - 1) {1'b0}}, rs_late_valid} +
      {{(RS_COUNT_W - 2) {1'b0}}, dc_rs_valid, 1'b0};

  // Write slots
  always @(posedge clk) begin
    if (rs_late_valid) begin
      rs_hdr_mem[rs_wr_ptr] <= rs_late_hdr;
      rs_beat_mem[rs_wr_ptr] <= 1'b0;
      rs_last_mem[rs_wr_ptr] <= 1'b1;
      rs_poison_mem[rs_wr_ptr] <= 1'b0;
      rs_data_mem[rs_wr_ptr] <= {BEAT_BITS{1'b0}};
    end
    if (dc_rs_valid) begin
      rs_hdr_mem[rs_data_ptr] <= rs_data_hdr;
      rs_beat_mem[rs_data_ptr] <= dc_rs_beat;
      rs_last_mem[rs_data_ptr] <= 1'b0;
      rs_poison_mem[rs_data_ptr] <= rs_first_poison;
      rs_data_mem[rs_data_ptr] <= rs_first_data;
      rs_hdr_mem[rs_data_ptr+PTR_ONE] <= rs_data_hdr;
      rs_beat_mem[rs_data_ptr+PTR_ONE] <= !dc_rs_beat;
      rs_last_mem[rs_data_ptr+PTR_ONE] <= 1'b1;
      rs_poison_mem[rs_data_ptr+PTR_ONE] <= rs_second_poison;
      rs_data_mem[rs_data_ptr+PTR_ONE] <= rs_second_data;
    end
  end

  // Present head to one core
  assign rs_head_valid = (rs_count != {RS_COUNT_W{1'b0}});
  assign rs_head_hdr = rs_hdr_mem[rs_rd_ptr];
  assign rs_head_core = rs_head_hdr[HDR_W-1-:CORE_W];
  assign rs_head_txid = rs_head_hdr[GNT_W+HOME_LOCAL_W+:TXID_W];
  assign rs_ro_op = rs_head_hdr[TXID_W+GNT_W+HOME_LOCAL_W+:RSP_OP_W];
  assign rs_ro_grant = rs_head_hdr[HOME_LOCAL_W+:GNT_W];
  assign rs_ro_home = rs_head_hdr[0+:HOME_LOCAL_W];
  assign rs_ro_txid = {P_CORES{rs_head_txid}};
  assign rs_ro_beat = rs_beat_mem[rs_rd_ptr];
  assign rs_ro_last = rs_last_mem[rs_rd_ptr];
  assign rs_ro_poison = rs_poison_mem[rs_rd_ptr];
  assign rs_ro_data = rs_data_mem[rs_rd_ptr];

  genvar c;
  generate
    for (c = 0; c < P_CORES; c = c + 1) begin : g_tgt
      assign rs_ro_tgt[c] = rs_head_valid && (rs_head_core == c);
    end
  endgenerate

  assign rs_pop = |(rs_ro_tgt & xb_ro_acc);

  // Move pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_wr_ptr <= {RS_PTR_W{1'b0}};
      rs_rd_ptr <= {RS_PTR_W{1'b0}};
      rs_count  <= {RS_COUNT_W{1'b0}};
    end else begin
      rs_wr_ptr <= rs_wr_ptr + rs_push_count[RS_PTR_W-1:0];
      if (rs_pop) rs_rd_ptr <= rs_rd_ptr + PTR_ONE;
      rs_count <= rs_count + rs_push_count - {{(RS_COUNT_W - 1) {1'b0}}, rs_pop};
    end
  end

  // Count free unreserved slots
  assign rs_room_take = fe_rs_resv ? ROOM_TWO : {RS_ROOM_W{1'b0}};
  assign rs_room_give = {{(RS_ROOM_W - 2) {1'b0}}, tp_rs_unresv} +
      {{(RS_ROOM_W - 1) {1'b0}}, rs_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_room <= ROOM_FULL;
    end else begin
      rs_room <= rs_room - rs_room_take + rs_room_give;
    end
  end

endmodule
