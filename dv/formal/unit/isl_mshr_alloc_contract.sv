// MSHR allocation contract

module isl_mshr_alloc_contract (
    clk,
    rst_n,
    tp_ms_alloc_valid,
    tp_ms_alloc_idx,
    tp_ms_alloc_addr,
    ms_valid,
    ms_hn_onehot,
    ms_addr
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

  input clk;
  input rst_n;
  input tp_ms_alloc_valid;
  input [MSHR_W-1:0] tp_ms_alloc_idx;
  input [LINE_W-1:0] tp_ms_alloc_addr;
  input [P_MSHRS-1:0] ms_valid;
  input [P_MSHRS-1:0] ms_hn_onehot;
  input [LINE_W-1:0] ms_addr[0:P_MSHRS-1];

  // An entry stays live through this cycle unless its last beat frees it now
  wire [P_MSHRS-1:0] ct_live = ms_valid & ~ms_hn_onehot;
  reg ct_dup;
  integer i;

  always @* begin
    ct_dup = 1'b0;
    for (i = 0; i < P_MSHRS; i = i + 1) begin
      if (ct_live[i] && (ms_addr[i] == tp_ms_alloc_addr) && (tp_ms_alloc_idx != i[MSHR_W-1:0]))
        ct_dup = 1'b1;
    end
  end

  // Allocate only a free entry, and only for a line no live entry holds
  wire ct_free_ok = !tp_ms_alloc_valid || !ct_live[tp_ms_alloc_idx];
  wire ct_line_ok = !tp_ms_alloc_valid || !ct_dup;

  generate
    if (P_ASSUME) begin : g_assume
      always @(posedge clk) begin
        if (rst_n) begin
          assume (ct_free_ok);
          assume (ct_line_ok);
        end
      end
    end else begin : g_assert
`ifdef FORMAL
      always @(posedge clk) begin
        if (rst_n) begin
          assert (ct_free_ok);
          assert (ct_line_ok);
        end
      end
`else
      a_alloc_free :
      assert property (@(posedge clk) disable iff (!rst_n) ct_free_ok)
      else $error("mshr contract: allocation into live entry %0d", tp_ms_alloc_idx);

      a_alloc_line :
      assert property (@(posedge clk) disable iff (!rst_n) ct_line_ok)
      else $error("mshr contract: second MSHR for line %h", tp_ms_alloc_addr);
`endif
    end
  endgenerate

endmodule
