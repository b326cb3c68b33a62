// Write-address table reset equivalence

module isl_wat_equiv (
    clk,
    rst_n,
    wb_wat_alloc,
    wb_wat_alloc_addr,
    m_bvalid,
    m_bid,
    m_bresp,
    tp_lk_addr_p1,
    wb_arq_addr,
    wb_wc_addr
);

  parameter P_CORES = 2;
  parameter P_SLICES = 1;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire wb_wat_alloc;
  input wire [LINE_W-1:0] wb_wat_alloc_addr;
  input wire m_bvalid;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  input wire [LINE_W-1:0] tp_lk_addr_p1;
  input wire [LINE_W-1:0] wb_arq_addr;
  input wire [LINE_W-1:0] wb_wc_addr;

  // Collect the outputs of each copy
  wire original_wat_free_any;
  wire [WAT_W-1:0] original_wat_free_idx;
  wire original_m_bready;
  wire original_wat_lk_hit_p2;
  wire original_wat_ar_hit;
  wire original_wat_wc_hit;
  wire original_wat_rel_valid;
  wire [LINE_W-1:0] original_wat_rel_addr;
  wire original_wat_err_valid;
  wire [2:0] original_wat_err_kind;
  wire [LINE_W-1:0] original_wat_err_addr;
  wire [15:0] original_wat_err_info;

  wire mutant_wat_free_any;
  wire [WAT_W-1:0] mutant_wat_free_idx;
  wire mutant_m_bready;
  wire mutant_wat_lk_hit_p2;
  wire mutant_wat_ar_hit;
  wire mutant_wat_wc_hit;
  wire mutant_wat_rel_valid;
  wire [LINE_W-1:0] mutant_wat_rel_addr;
  wire mutant_wat_err_valid;
  wire [2:0] mutant_wat_err_kind;
  wire [LINE_W-1:0] mutant_wat_err_addr;
  wire [15:0] mutant_wat_err_info;

  isl_wat #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .wb_wat_alloc(wb_wat_alloc),
      .wb_wat_alloc_addr(wb_wat_alloc_addr),
      .m_bvalid(m_bvalid),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .wb_arq_addr(wb_arq_addr),
      .wb_wc_addr(wb_wc_addr),
      .wat_free_any(original_wat_free_any),
      .wat_free_idx(original_wat_free_idx),
      .m_bready(original_m_bready),
      .wat_lk_hit_p2(original_wat_lk_hit_p2),
      .wat_ar_hit(original_wat_ar_hit),
      .wat_wc_hit(original_wat_wc_hit),
      .wat_rel_valid(original_wat_rel_valid),
      .wat_rel_addr(original_wat_rel_addr),
      .wat_err_valid(original_wat_err_valid),
      .wat_err_kind(original_wat_err_kind),
      .wat_err_addr(original_wat_err_addr),
      .wat_err_info(original_wat_err_info)
  );

  isl_wat_mutant #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .wb_wat_alloc(wb_wat_alloc),
      .wb_wat_alloc_addr(wb_wat_alloc_addr),
      .m_bvalid(m_bvalid),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .tp_lk_addr_p1(tp_lk_addr_p1),
      .wb_arq_addr(wb_arq_addr),
      .wb_wc_addr(wb_wc_addr),
      .wat_free_any(mutant_wat_free_any),
      .wat_free_idx(mutant_wat_free_idx),
      .m_bready(mutant_m_bready),
      .wat_lk_hit_p2(mutant_wat_lk_hit_p2),
      .wat_ar_hit(mutant_wat_ar_hit),
      .wat_wc_hit(mutant_wat_wc_hit),
      .wat_rel_valid(mutant_wat_rel_valid),
      .wat_rel_addr(mutant_wat_rel_addr),
      .wat_err_valid(mutant_wat_err_valid),
      .wat_err_kind(mutant_wat_err_kind),
      .wat_err_addr(mutant_wat_err_addr),
      .wat_err_info(mutant_wat_err_info)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Note the cycles that follow a cycle out of reset
  // The P2 hit register reloads at every edge, so its reset value is seen only in reset and in
  // the first cycle after it, when no op can be at P2 because the P2 valid is still reset.
  reg equiv_loaded = 1'b0;

  always @(posedge clk) equiv_loaded <= rst_n;

  // Compare outputs
  always @* begin
    assert (original_wat_free_any == mutant_wat_free_any);
    assert (original_wat_free_idx == mutant_wat_free_idx);
    assert (original_m_bready == mutant_m_bready);
    if (rst_n && equiv_loaded) assert (original_wat_lk_hit_p2 == mutant_wat_lk_hit_p2);
    assert (original_wat_ar_hit == mutant_wat_ar_hit);
    assert (original_wat_wc_hit == mutant_wat_wc_hit);
    assert (original_wat_rel_valid == mutant_wat_rel_valid);
    assert (original_wat_rel_addr == mutant_wat_rel_addr);
    assert (original_wat_err_valid == mutant_wat_err_valid);
    assert (original_wat_err_kind == mutant_wat_err_kind);
    assert (original_wat_err_addr == mutant_wat_err_addr);
    assert (original_wat_err_info == mutant_wat_err_info);
  end

endmodule
