// Grant table

module isl_grant_tab (
    clk,
    rst_n,
    gt_lk_valid_p1,
    gt_lk_addr_p1,
    gt_lk_match_p2,
    gt_lk_smatch_p2,
    gt_ent_core,
    gt_ent_way,
    gt_free,
    gt_freed,
    gt_alloc_valid,
    gt_alloc_idx,
    gt_alloc_addr,
    gt_alloc_core,
    gt_alloc_way,
    gt_drop_valid,
    gt_drop,
    xb_sr_valid,
    xb_sr_op,
    xb_sr_home,
    gt_proto_valid,
    gt_proto_info,
    gt_proto_more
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

  localparam INFO_W = 16;
  localparam INFO_CORE_W = INFO_W - PINFO_CORE_LSB;

  input clk;
  input rst_n;
  input gt_lk_valid_p1;
  input [LINE_W-1:0] gt_lk_addr_p1;
  output reg [P_GRANTS-1:0] gt_lk_match_p2;
  output reg [P_GRANTS-1:0] gt_lk_smatch_p2;
  output [P_GRANTS*CORE_W-1:0] gt_ent_core;
  output [P_GRANTS*WAY_W-1:0] gt_ent_way;
  output [P_GRANTS-1:0] gt_free;
  output [P_GRANTS-1:0] gt_freed;
  input gt_alloc_valid;
  input [GRANT_W-1:0] gt_alloc_idx;
  input [LINE_W-1:0] gt_alloc_addr;
  input [CORE_W-1:0] gt_alloc_core;
  input [WAY_W-1:0] gt_alloc_way;
  input gt_drop_valid;
  input [P_GRANTS-1:0] gt_drop;
  input [P_CORES-1:0] xb_sr_valid;
  input [P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  input [P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  output reg gt_proto_valid;
  output reg [INFO_W-1:0] gt_proto_info;
  output reg gt_proto_more;

  reg [P_GRANTS-1:0] gt_valid;
  reg [LINE_W-1:0] gt_addr[0:P_GRANTS-1];
  reg [CORE_W-1:0] gt_core[0:P_GRANTS-1];
  reg [WAY_W-1:0] gt_way[0:P_GRANTS-1];
  reg [P_GRANTS-1:0] gt_ack_hit;
  reg [P_CORES-1:0] gt_ack_bad;
  reg gt_bad_any;
  wire gt_bad_several;
  reg [INFO_W-1:0] gt_bad_info;
  wire [P_GRANTS-1:0] gt_lk_match;
  wire [P_GRANTS-1:0] gt_lk_smatch;

  integer e;
  integer c;

  // Register CompAck lanes, so that no port reaches the wake logic in the same cycle
  reg [P_CORES-1:0] gt_ack;
  reg [P_CORES*HOME_IDX_W-1:0] gt_ack_idx;
  wire [P_CORES-1:0] gt_lane_ack;

  genvar l;
  generate
    for (l = 0; l < P_CORES; l = l + 1) begin : g_lane
      wire [HOME_KIND_W-1:0] kind = xb_sr_home[l*HOME_LOCAL_W+HOME_IDX_W+:HOME_KIND_W];
      assign gt_lane_ack[l] = xb_sr_valid[l] &&
          (xb_sr_op[l*SRSP_OP_W+:SRSP_OP_W] == SRSP_COMP_ACK) && (kind == HOME_GRANT);

      always @(posedge clk) begin
        if (gt_lane_ack[l])
          gt_ack_idx[l*HOME_IDX_W+:HOME_IDX_W] <= xb_sr_home[l*HOME_LOCAL_W+:HOME_IDX_W];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_ack <= {P_CORES{1'b0}};
    end else begin
      gt_ack <= gt_lane_ack;
    end
  end

  // Match CompAcks to entries
  always @* begin
    gt_ack_hit  = {P_GRANTS{1'b0}};
    gt_ack_bad  = {P_CORES{1'b0}};
    gt_bad_any  = 1'b0;
    gt_bad_info = {INFO_W{1'b0}};
    for (c = 0; c < P_CORES; c = c + 1) begin
      if (gt_ack[c]) gt_ack_bad[c] = 1'b1;
      for (e = 0; e < P_GRANTS; e = e + 1) begin
        if (gt_ack[c] && gt_valid[e] && (gt_ack_idx[c*HOME_IDX_W+:HOME_IDX_W] == e[HOME_IDX_W-1:0]) &&
            (gt_core[e] == c[CORE_W-1:0])) begin
          gt_ack_hit[e] = 1'b1;
          gt_ack_bad[c] = 1'b0;
        end
      end
    end
    for (c = P_CORES - 1; c >= 0; c = c - 1) begin
      if (gt_ack_bad[c]) begin
        gt_bad_any = 1'b1;
        gt_bad_info = {INFO_W{1'b0}};
        gt_bad_info[PINFO_CORE_LSB+:INFO_CORE_W] = c[INFO_CORE_W-1:0];
        gt_bad_info[PINFO_OP_LSB+:SRSP_OP_W] = SRSP_COMP_ACK;
        gt_bad_info[PINFO_SRSP] = 1'b1;
        gt_bad_info[HOME_IDX_W+:HOME_KIND_W] = HOME_GRANT;
        gt_bad_info[HOME_IDX_W-1:0] = gt_ack_idx[c*HOME_IDX_W+:HOME_IDX_W];
      end
    end
  end

  // Flag CompAcks of several cores dropped in one cycle
  assign gt_bad_several = (gt_ack_bad & (gt_ack_bad - 1'b1)) != {P_CORES{1'b0}};

  assign gt_freed = gt_valid & (gt_ack_hit | (gt_drop_valid ? gt_drop : {P_GRANTS{1'b0}}));
  assign gt_free = ~gt_valid;

  // Compare lookup line and set
  genvar g;
  generate
    for (g = 0; g < P_GRANTS; g = g + 1) begin : g_ent
      assign gt_lk_match[g] = gt_valid[g] && (gt_addr[g] == gt_lk_addr_p1);
      assign gt_lk_smatch[g] = gt_valid[g] && (gt_addr[g][SET_W-1:0] == gt_lk_addr_p1[SET_W-1:0]);
      assign gt_ent_core[g*CORE_W+:CORE_W] = gt_core[g];
      assign gt_ent_way[g*WAY_W+:WAY_W] = gt_way[g];
    end
  endgenerate

  // Register lookup answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_lk_match_p2  <= {P_GRANTS{1'b0}};
      gt_lk_smatch_p2 <= {P_GRANTS{1'b0}};
    end else if (gt_lk_valid_p1) begin
      gt_lk_match_p2  <= gt_lk_match & ~gt_freed;
      gt_lk_smatch_p2 <= gt_lk_smatch & ~gt_freed;
    end
  end

  // Track entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_valid <= {P_GRANTS{1'b0}};
      gt_proto_valid <= 1'b0;
      gt_proto_info <= {INFO_W{1'b0}};
      gt_proto_more <= 1'b0;
    end else begin
      for (e = 0; e < P_GRANTS; e = e + 1) begin
        if (gt_freed[e]) gt_valid[e] <= 1'b0;
        if (gt_alloc_valid && (gt_alloc_idx == e[GRANT_W-1:0])) gt_valid[e] <= 1'b1;
      end
      gt_proto_valid <= gt_bad_any;
      gt_proto_more  <= gt_bad_several;
      if (gt_bad_any) gt_proto_info <= gt_bad_info;
    end
  end

  // Store entry contents
  always @(posedge clk) begin
    if (gt_alloc_valid) begin
      gt_addr[gt_alloc_idx] <= gt_alloc_addr;
      gt_core[gt_alloc_idx] <= gt_alloc_core;
      gt_way[gt_alloc_idx]  <= gt_alloc_way;
    end
  end

endmodule
