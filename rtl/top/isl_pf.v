// Stream prefetcher

module isl_pf (
    clk,
    rst_n,
    xb_tr_valid,
    xb_tr_op,
    xb_tr_addr,
    xb_tr_part,
    cf_gen,
    cf_pf_en,
    cf_pf_base,
    cf_pf_limit,
    cf_pf_dist,
    bw_hold,
    fe_pq_ready,
    pf_pq_valid,
    pf_pq_addr,
    pf_pq_part,
    pf_cnt_issue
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
  parameter P_PF_STREAMS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input wire clk;
  input wire rst_n;

  // Crossbar port registers
  input wire [P_CORES-1:0] xb_tr_valid;
  input wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  input wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  input wire [P_CORES*PART_W-1:0] xb_tr_part;

  // Committed settings
  input wire [GEN_W-1:0] cf_gen;
  input wire [PF_REGIONS-1:0] cf_pf_en;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  input wire [PF_DIST_W-1:0] cf_pf_dist;

  // Partitions held per slice, element slice*PARTS+part
  input wire [P_SLICES*PARTS-1:0] bw_hold;

  // Slice prefetch queues
  input wire [P_SLICES-1:0] fe_pq_ready;
  output reg [P_SLICES-1:0] pf_pq_valid;
  output reg [LINE_W-1:0] pf_pq_addr;
  output reg [PART_W-1:0] pf_pq_part;
  output reg pf_cnt_issue;

  /* verilator lint_off UNUSEDSIGNAL */
  wire pf_unused = |{xb_tr_valid, xb_tr_op, xb_tr_addr, xb_tr_part, cf_gen, cf_pf_en, cf_pf_base,
      cf_pf_limit, cf_pf_dist, bw_hold, fe_pq_ready, P_PF_STREAMS[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue nothing yet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_pq_valid <= {P_SLICES{1'b0}};
      pf_pq_addr <= {LINE_W{1'b0}};
      pf_pq_part <= {PART_W{1'b0}};
      pf_cnt_issue <= 1'b0;
    end else begin
      pf_pq_valid <= {P_SLICES{1'b0}};
      pf_pq_addr <= {LINE_W{1'b0}};
      pf_pq_part <= {PART_W{1'b0}};
      pf_cnt_issue <= 1'b0;
    end
  end

endmodule
