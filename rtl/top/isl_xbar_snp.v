// Crossbar snoop and snoop response paths

module isl_xbar_snp (
    clk,
    rst_n,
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
    xs_bad,
    xs_bad_op,
    xs_bad_home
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

  localparam CREDIT_W = $clog2(SNP_CREDITS + 1);
  localparam [SLICE_W:0] SLICE_COUNT = P_SLICES;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_TWO = 2;

  // Snoop message fields
  localparam MSG_W = SNP_OP_W + 2 * LINE_W + HOME_LOCAL_W;
  localparam HOME_LSB = 0;
  localparam LIMIT_LSB = HOME_LSB + HOME_LOCAL_W;
  localparam ADDR_LSB = LIMIT_LSB + LINE_W;
  localparam OP_LSB = ADDR_LSB + LINE_W;

  input wire clk;
  input wire rst_n;

  // Core snoop ports
  output reg [P_CORES-1:0] snp_valid;
  output reg [P_CORES*SNP_OP_W-1:0] snp_op;
  output reg [P_CORES*LINE_W-1:0] snp_addr;
  output reg [P_CORES*LINE_W-1:0] snp_limit;
  output reg [P_CORES*HOME_W-1:0] snp_home;
  input wire [P_CORES-1:0] snp_credit;

  // Core snoop response ports
  input wire [P_CORES-1:0] srsp_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] srsp_op;
  input wire [P_CORES*HOME_W-1:0] srsp_home;
  input wire [P_CORES*TXID_W-1:0] srsp_txid;

  // Slice snoop offers
  input wire [P_SLICES*P_CORES-1:0] sn_snp_tgt;
  output wire [P_SLICES*P_CORES-1:0] xb_snp_acc;
  input wire [P_SLICES*SNP_OP_W-1:0] sn_snp_op;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_addr;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_limit;
  input wire [P_SLICES*HOME_LOCAL_W-1:0] sn_snp_home;

  // Slice snoop response lanes, indexed slice*P_CORES+core
  output reg [P_SLICES*P_CORES-1:0] xb_sr_valid;
  output reg [P_SLICES*P_CORES*SRSP_OP_W-1:0] xb_sr_op;
  output reg [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] xb_sr_home;
  output reg [P_SLICES*P_CORES*TXID_W-1:0] xb_sr_txid;

  // Snoop responses dropped because their home names no slice
  output reg [P_CORES-1:0] xs_bad;
  output reg [P_CORES*SRSP_OP_W-1:0] xs_bad_op;
  output reg [P_CORES*HOME_W-1:0] xs_bad_home;

  // Credits that can be spent in this cycle, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_CORES*CREDIT_W-1:0] xb_snp_credits;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar core;
  genvar slice;

  generate
    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      reg                    credit_in_d1;
      reg     [CREDIT_W-1:0] credit_held;
      wire    [P_SLICES-1:0] arb_req;
      wire    [P_SLICES-1:0] arb_gnt;
      wire                   take = |arb_gnt;
      wire                   credit_some;
      wire                   credit_pair;
      reg     [   MSG_W-1:0] pick_snp;
      reg     [ SLICE_W-1:0] pick_slice;
      integer                pick;

      assign xb_snp_credits[core*CREDIT_W+:CREDIT_W] = credit_held +
          (credit_in_d1 ? CREDIT_ONE : {CREDIT_W{1'b0}});

      // Count snoop credits held for this core
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_in_d1 <= 1'b0;
          credit_held  <= {CREDIT_W{1'b0}};
        end else begin
          credit_in_d1 <= snp_credit[core];
          credit_held  <= credit_held + (credit_in_d1 ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
              (take ? CREDIT_ONE : {CREDIT_W{1'b0}});
        end
      end

      // Arbitrate over slices offering to this core
      // A credit registered at the port can be spent in the cycle after, before it reaches the
      // count. An L2 stash offer asks for two credits, so the last one always stays free for a
      // line or range snoop however slowly the core returns them.
      assign credit_some = (credit_held != {CREDIT_W{1'b0}}) || credit_in_d1;
      assign credit_pair = (credit_held >= CREDIT_TWO) ||
          ((credit_held != {CREDIT_W{1'b0}}) && credit_in_d1);

      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_offer
        wire offer_stash = sn_snp_op[slice*SNP_OP_W+:SNP_OP_W] == SNP_STASH;

        assign arb_req[slice] = sn_snp_tgt[slice*P_CORES+core] &&
            (offer_stash ? credit_pair : credit_some);
        assign xb_snp_acc[slice*P_CORES+core] = arb_gnt[slice];
      end

      isl_rr_arb #(
          .N(P_SLICES)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (arb_req),
          .arb_gnt    (arb_gnt),
          .arb_advance(take)
      );

      // Select the granted offer
      always @* begin
        pick_snp   = {MSG_W{1'b0}};
        pick_slice = {SLICE_W{1'b0}};
        for (pick = 0; pick < P_SLICES; pick = pick + 1) begin
          if (arb_gnt[pick]) begin
            pick_snp = pick_snp | {
              sn_snp_op[pick*SNP_OP_W+:SNP_OP_W],
              sn_snp_addr[pick*LINE_W+:LINE_W],
              sn_snp_limit[pick*LINE_W+:LINE_W],
              sn_snp_home[pick*HOME_LOCAL_W+:HOME_LOCAL_W]
            };
            pick_slice = pick_slice | pick[SLICE_W-1:0];
          end
        end
      end

      // Load the snoop output register, fields zero when idle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snp_valid[core] <= 1'b0;
          snp_op[core*SNP_OP_W+:SNP_OP_W] <= {SNP_OP_W{1'b0}};
          snp_addr[core*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          snp_limit[core*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          snp_home[core*HOME_W+:HOME_W] <= {HOME_W{1'b0}};
        end else begin
          snp_valid[core] <= take;
          snp_op[core*SNP_OP_W+:SNP_OP_W] <= pick_snp[OP_LSB+:SNP_OP_W];
          snp_addr[core*LINE_W+:LINE_W] <= pick_snp[ADDR_LSB+:LINE_W];
          snp_limit[core*LINE_W+:LINE_W] <= pick_snp[LIMIT_LSB+:LINE_W];
          snp_home[core*HOME_W+:HOME_W] <= {pick_slice, pick_snp[HOME_LSB+:HOME_LOCAL_W]};
        end
      end

      // Steer the snoop response to its home slice
      wire [SLICE_W-1:0] srsp_slice = srsp_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xs_bad[core] <= 1'b0;
          xs_bad_op[core*SRSP_OP_W+:SRSP_OP_W] <= {SRSP_OP_W{1'b0}};
          xs_bad_home[core*HOME_W+:HOME_W] <= {HOME_W{1'b0}};
        end else begin
          xs_bad[core] <= srsp_valid[core] && ({1'b0, srsp_slice} >= SLICE_COUNT);
          xs_bad_op[core*SRSP_OP_W+:SRSP_OP_W] <= srsp_op[core*SRSP_OP_W+:SRSP_OP_W];
          xs_bad_home[core*HOME_W+:HOME_W] <= srsp_home[core*HOME_W+:HOME_W];
        end
      end

      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_lane
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            xb_sr_valid[slice*P_CORES+core] <= 1'b0;
            xb_sr_op[(slice*P_CORES+core)*SRSP_OP_W+:SRSP_OP_W] <= {SRSP_OP_W{1'b0}};
            xb_sr_home[(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W] <= {HOME_LOCAL_W{1'b0}};
            xb_sr_txid[(slice*P_CORES+core)*TXID_W+:TXID_W] <= {TXID_W{1'b0}};
          end else begin
            xb_sr_valid[slice*P_CORES+core] <= srsp_valid[core] && (srsp_slice == slice);
            xb_sr_op[(slice*P_CORES+core)*SRSP_OP_W+:SRSP_OP_W] <=
                srsp_op[core*SRSP_OP_W+:SRSP_OP_W];
            xb_sr_home[(slice*P_CORES+core)*HOME_LOCAL_W+:HOME_LOCAL_W] <=
                srsp_home[core*HOME_W+:HOME_LOCAL_W];
            xb_sr_txid[(slice*P_CORES+core)*TXID_W+:TXID_W] <= srsp_txid[core*TXID_W+:TXID_W];
          end
        end
      end
    end
  endgenerate

endmodule
