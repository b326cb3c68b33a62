// Committed configuration contract

module isl_cfg_gen_contract (
    clk,
    rst_n,
    cf_gen,
    cf_masks,
    cf_pinned,
    cf_win_base,
    cf_win_limit,
    cf_win_en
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

  localparam CONF_W = PARTS * P_WAYS + P_WAYS + 2 * WINDOWS * PAGE_W + WINDOWS;

  input clk;
  input rst_n;
  input [GEN_W-1:0] cf_gen;
  input [PARTS*P_WAYS-1:0] cf_masks;
  input [P_WAYS-1:0] cf_pinned;
  input [WINDOWS*PAGE_W-1:0] cf_win_base;
  input [WINDOWS*PAGE_W-1:0] cf_win_limit;
  input [WINDOWS-1:0] cf_win_en;

  // Keep the previous cycle's committed set
  wire [CONF_W-1:0] ct_conf = {cf_masks, cf_pinned, cf_win_base, cf_win_limit, cf_win_en};
  reg ct_seen;
  reg [GEN_W-1:0] ct_gen_q;
  reg [CONF_W-1:0] ct_conf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_seen <= 1'b0;
    end else begin
      ct_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    ct_gen_q  <= cf_gen;
    ct_conf_q <= ct_conf;
  end

  // A commit bumps the generation by one, and nothing else changes the committed set
  wire ct_step_ok = !ct_seen || (cf_gen == ct_gen_q) || (cf_gen == ct_gen_q + 1'b1);
  wire ct_hold_ok = !ct_seen || (cf_gen != ct_gen_q) || (ct_conf == ct_conf_q);

  generate
    if (P_ASSUME) begin : g_assume
      always @* begin
        if (rst_n) begin
          assume (ct_step_ok);
          assume (ct_hold_ok);
        end
      end
    end else begin : g_assert
`ifdef FORMAL
      always @* begin
        if (rst_n) begin
          assert (ct_step_ok);
          assert (ct_hold_ok);
        end
      end
`else
      a_gen_step :
      assert property (@(posedge clk) disable iff (!rst_n) ct_step_ok)
      else $error("cfg contract: generation moved from %0d to %0d", ct_gen_q, cf_gen);

      a_gen_hold :
      assert property (@(posedge clk) disable iff (!rst_n) ct_hold_ok)
      else $error("cfg contract: committed set changed within generation %0d", cf_gen);
`endif
    end
  endgenerate

endmodule
