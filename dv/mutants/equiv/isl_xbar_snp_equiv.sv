// Crossbar snoop reset equivalence

module isl_xbar_snp_equiv (
    clk,
    rst_n,
    snp_credit,
    srsp_valid,
    srsp_op,
    srsp_home,
    srsp_txid,
    sn_snp_tgt,
    sn_snp_op,
    sn_snp_addr,
    sn_snp_limit,
    sn_snp_home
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

  input wire clk;
  input wire rst_n;
  input wire [P_CORES-1:0] snp_credit;
  input wire [P_CORES-1:0] srsp_valid;
  input wire [P_CORES*SRSP_OP_W-1:0] srsp_op;
  input wire [P_CORES*HOME_W-1:0] srsp_home;
  input wire [P_CORES*TXID_W-1:0] srsp_txid;
  input wire [P_SLICES*P_CORES-1:0] sn_snp_tgt;
  input wire [P_SLICES*SNP_OP_W-1:0] sn_snp_op;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_addr;
  input wire [P_SLICES*LINE_W-1:0] sn_snp_limit;
  input wire [P_SLICES*HOME_LOCAL_W-1:0] sn_snp_home;

  // Collect the outputs of each copy
  wire [P_CORES-1:0] original_snp_valid;
  wire [P_CORES*SNP_OP_W-1:0] original_snp_op;
  wire [P_CORES*LINE_W-1:0] original_snp_addr;
  wire [P_CORES*LINE_W-1:0] original_snp_limit;
  wire [P_CORES*HOME_W-1:0] original_snp_home;
  wire [P_SLICES*P_CORES-1:0] original_xb_snp_acc;
  wire [P_SLICES*P_CORES-1:0] original_xb_sr_valid;
  wire [P_SLICES*P_CORES*SRSP_OP_W-1:0] original_xb_sr_op;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] original_xb_sr_home;
  wire [P_SLICES*P_CORES*TXID_W-1:0] original_xb_sr_txid;
  wire [P_CORES-1:0] original_xs_bad;
  wire [P_CORES*SRSP_OP_W-1:0] original_xs_bad_op;
  wire [P_CORES*HOME_W-1:0] original_xs_bad_home;

  wire [P_CORES-1:0] mutant_snp_valid;
  wire [P_CORES*SNP_OP_W-1:0] mutant_snp_op;
  wire [P_CORES*LINE_W-1:0] mutant_snp_addr;
  wire [P_CORES*LINE_W-1:0] mutant_snp_limit;
  wire [P_CORES*HOME_W-1:0] mutant_snp_home;
  wire [P_SLICES*P_CORES-1:0] mutant_xb_snp_acc;
  wire [P_SLICES*P_CORES-1:0] mutant_xb_sr_valid;
  wire [P_SLICES*P_CORES*SRSP_OP_W-1:0] mutant_xb_sr_op;
  wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] mutant_xb_sr_home;
  wire [P_SLICES*P_CORES*TXID_W-1:0] mutant_xb_sr_txid;
  wire [P_CORES-1:0] mutant_xs_bad;
  wire [P_CORES*SRSP_OP_W-1:0] mutant_xs_bad_op;
  wire [P_CORES*HOME_W-1:0] mutant_xs_bad_home;

  isl_xbar_snp #(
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
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .srsp_txid(srsp_txid),
      .sn_snp_tgt(sn_snp_tgt),
      .sn_snp_op(sn_snp_op),
      .sn_snp_addr(sn_snp_addr),
      .sn_snp_limit(sn_snp_limit),
      .sn_snp_home(sn_snp_home),
      .snp_valid(original_snp_valid),
      .snp_op(original_snp_op),
      .snp_addr(original_snp_addr),
      .snp_limit(original_snp_limit),
      .snp_home(original_snp_home),
      .xb_snp_acc(original_xb_snp_acc),
      .xb_sr_valid(original_xb_sr_valid),
      .xb_sr_op(original_xb_sr_op),
      .xb_sr_home(original_xb_sr_home),
      .xb_sr_txid(original_xb_sr_txid),
      .xs_bad(original_xs_bad),
      .xs_bad_op(original_xs_bad_op),
      .xs_bad_home(original_xs_bad_home)
  );

  isl_xbar_snp_mutant #(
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
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_op(srsp_op),
      .srsp_home(srsp_home),
      .srsp_txid(srsp_txid),
      .sn_snp_tgt(sn_snp_tgt),
      .sn_snp_op(sn_snp_op),
      .sn_snp_addr(sn_snp_addr),
      .sn_snp_limit(sn_snp_limit),
      .sn_snp_home(sn_snp_home),
      .snp_valid(mutant_snp_valid),
      .snp_op(mutant_snp_op),
      .snp_addr(mutant_snp_addr),
      .snp_limit(mutant_snp_limit),
      .snp_home(mutant_snp_home),
      .xb_snp_acc(mutant_xb_snp_acc),
      .xb_sr_valid(mutant_xb_sr_valid),
      .xb_sr_op(mutant_xb_sr_op),
      .xb_sr_home(mutant_xb_sr_home),
      .xb_sr_txid(mutant_xb_sr_txid),
      .xs_bad(mutant_xs_bad),
      .xs_bad_op(mutant_xs_bad_op),
      .xs_bad_home(mutant_xs_bad_home)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // A response opcode and ID are read only with the valid of their lane.
  integer lane;

  always @* begin
    assert (original_snp_valid == mutant_snp_valid);
    assert (original_snp_op == mutant_snp_op);
    assert (original_snp_addr == mutant_snp_addr);
    assert (original_snp_limit == mutant_snp_limit);
    assert (original_snp_home == mutant_snp_home);
    assert (original_xb_snp_acc == mutant_xb_snp_acc);
    assert (original_xb_sr_valid == mutant_xb_sr_valid);
    assert (original_xb_sr_home == mutant_xb_sr_home);
    assert (original_xs_bad == mutant_xs_bad);
    assert (original_xs_bad_op == mutant_xs_bad_op);
    assert (original_xs_bad_home == mutant_xs_bad_home);
    for (lane = 0; lane < P_SLICES * P_CORES; lane = lane + 1) begin
      if (original_xb_sr_valid[lane]) begin
        assert (original_xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W] ==
                mutant_xb_sr_op[lane*SRSP_OP_W+:SRSP_OP_W]);
        assert (original_xb_sr_txid[lane*TXID_W+:TXID_W] == mutant_xb_sr_txid[lane*TXID_W+:TXID_W]);
      end
    end
  end

endmodule
