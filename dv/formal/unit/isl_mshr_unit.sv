// MSHR unit proof

module isl_mshr_unit (
    clk,
    rst_n,
    ms_valid,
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

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input clk;
  input rst_n;
  input [P_MSHRS-1:0] ms_valid;
  input [LINE_W-1:0] ms_addr[0:P_MSHRS-1];

  integer i;
  integer j;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Property 4: no two MSHRs for one line
  always @(posedge clk) begin
    if (rst_n) begin
      for (i = 0; i < P_MSHRS; i = i + 1) begin
        for (j = i + 1; j < P_MSHRS; j = j + 1) begin
          assert (!(ms_valid[i] && ms_valid[j] && (ms_addr[i] == ms_addr[j])));
        end
      end
    end
  end

endmodule

bind isl_mshr isl_mshr_unit #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS  (P_SETS),
    .P_WAYS  (P_WAYS),
    .P_MSHRS (P_MSHRS),
    .P_WBS   (P_WBS),
    .P_WATS  (P_WATS),
    .P_SNPS  (P_SNPS),
    .P_WAITS (P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA    (P_PA)
) u_mshr_unit (
    .clk     (clk),
    .rst_n   (rst_n),
    .ms_valid(ms_valid),
    .ms_addr (ms_addr)
);

bind isl_mshr isl_mshr_alloc_contract #(
    .P_CORES (P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS  (P_SETS),
    .P_WAYS  (P_WAYS),
    .P_MSHRS (P_MSHRS),
    .P_WBS   (P_WBS),
    .P_WATS  (P_WATS),
    .P_SNPS  (P_SNPS),
    .P_WAITS (P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA    (P_PA),
    .P_ASSUME(1)
) u_alloc_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .tp_ms_alloc_valid(tp_ms_alloc_valid),
    .tp_ms_alloc_idx  (tp_ms_alloc_idx),
    .tp_ms_alloc_addr (tp_ms_alloc_addr),
    .ms_valid         (ms_valid),
    .ms_hn_onehot     (ms_hn_onehot),
    .ms_addr          (ms_addr)
);
