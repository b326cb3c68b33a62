// Committed bandwidth limit contract

module isl_cfg_bw_contract (
    clk,
    rst_n,
    cf_gen,
    cf_bw_en,
    cf_bw_rate,
    cf_bw_burst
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
  parameter P_ASSUME = 0;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  localparam LIMITS_W = PARTS + PARTS * BW_RATE_W + PARTS * BW_BURST_W;

  input clk;
  input rst_n;
  input [GEN_W-1:0] cf_gen;
  input [PARTS-1:0] cf_bw_en;
  input [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  input [PARTS*BW_BURST_W-1:0] cf_bw_burst;

  // Keep the previous cycle's limits
  wire [LIMITS_W-1:0] bc_limits = {cf_bw_en, cf_bw_rate, cf_bw_burst};
  reg bc_seen;
  reg [GEN_W-1:0] bc_gen_q;
  reg [LIMITS_W-1:0] bc_limits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_seen <= 1'b0;
    end else begin
      bc_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    bc_gen_q <= cf_gen;
    bc_limits_q <= bc_limits;
  end

  // Limits change only with the generation
  wire bc_hold_ok = !bc_seen || (cf_gen != bc_gen_q) || (bc_limits == bc_limits_q);

  generate
    if (P_ASSUME) begin : g_assume
      always @* begin
        if (rst_n) begin
          assume (bc_hold_ok);
        end
      end
    end else begin : g_assert
`ifdef FORMAL
      always @* begin
        if (rst_n) begin
          assert (bc_hold_ok);
        end
      end
`else
      a_bw_hold :
      assert property (@(posedge clk) disable iff (!rst_n) bc_hold_ok)
      else $error("cfg contract: bandwidth limits changed within generation %0d", cf_gen);
`endif
    end
  endgenerate

endmodule
