// Crossbar request reset equivalence

module isl_xbar_req_equiv (
    clk,
    rst_n,
    req_valid,
    req_op,
    req_addr,
    req_beat,
    req_txid,
    req_part,
    bw_hold,
    xb_rq_ready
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
  input wire [P_CORES-1:0] req_valid;
  input wire [P_CORES*REQ_OP_W-1:0] req_op;
  input wire [P_CORES*LINE_W-1:0] req_addr;
  input wire [P_CORES-1:0] req_beat;
  input wire [P_CORES*TXID_W-1:0] req_txid;
  input wire [P_CORES*PART_W-1:0] req_part;
  input wire [P_SLICES*PARTS-1:0] bw_hold;
  input wire [P_SLICES-1:0] xb_rq_ready;

  // Collect the outputs of each copy
  wire [P_CORES-1:0] original_req_credit;
  wire [P_SLICES-1:0] original_xb_rq_valid;
  wire [P_SLICES*CORE_W-1:0] original_xb_rq_core;
  wire [P_SLICES*REQ_OP_W-1:0] original_xb_rq_op;
  wire [P_SLICES*LINE_W-1:0] original_xb_rq_addr;
  wire [P_SLICES-1:0] original_xb_rq_beat;
  wire [P_SLICES*TXID_W-1:0] original_xb_rq_txid;
  wire [P_SLICES*PART_W-1:0] original_xb_rq_part;
  wire [P_CORES-1:0] original_xq_bad;
  wire [P_CORES*REQ_OP_W-1:0] original_xq_bad_op;
  wire [P_CORES*TXID_W-1:0] original_xq_bad_txid;
  wire [P_CORES*SLICE_W-1:0] original_xq_bad_slice;

  wire [P_CORES-1:0] mutant_req_credit;
  wire [P_SLICES-1:0] mutant_xb_rq_valid;
  wire [P_SLICES*CORE_W-1:0] mutant_xb_rq_core;
  wire [P_SLICES*REQ_OP_W-1:0] mutant_xb_rq_op;
  wire [P_SLICES*LINE_W-1:0] mutant_xb_rq_addr;
  wire [P_SLICES-1:0] mutant_xb_rq_beat;
  wire [P_SLICES*TXID_W-1:0] mutant_xb_rq_txid;
  wire [P_SLICES*PART_W-1:0] mutant_xb_rq_part;
  wire [P_CORES-1:0] mutant_xq_bad;
  wire [P_CORES*REQ_OP_W-1:0] mutant_xq_bad_op;
  wire [P_CORES*TXID_W-1:0] mutant_xq_bad_txid;
  wire [P_CORES*SLICE_W-1:0] mutant_xq_bad_slice;

  isl_xbar_req #(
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
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_beat(req_beat),
      .req_txid(req_txid),
      .req_part(req_part),
      .bw_hold(bw_hold),
      .xb_rq_ready(xb_rq_ready),
      .req_credit(original_req_credit),
      .xb_rq_valid(original_xb_rq_valid),
      .xb_rq_core(original_xb_rq_core),
      .xb_rq_op(original_xb_rq_op),
      .xb_rq_addr(original_xb_rq_addr),
      .xb_rq_beat(original_xb_rq_beat),
      .xb_rq_txid(original_xb_rq_txid),
      .xb_rq_part(original_xb_rq_part),
      .xq_bad(original_xq_bad),
      .xq_bad_op(original_xq_bad_op),
      .xq_bad_txid(original_xq_bad_txid),
      .xq_bad_slice(original_xq_bad_slice)
  );

  isl_xbar_req_mutant #(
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
      .req_valid(req_valid),
      .req_op(req_op),
      .req_addr(req_addr),
      .req_beat(req_beat),
      .req_txid(req_txid),
      .req_part(req_part),
      .bw_hold(bw_hold),
      .xb_rq_ready(xb_rq_ready),
      .req_credit(mutant_req_credit),
      .xb_rq_valid(mutant_xb_rq_valid),
      .xb_rq_core(mutant_xb_rq_core),
      .xb_rq_op(mutant_xb_rq_op),
      .xb_rq_addr(mutant_xb_rq_addr),
      .xb_rq_beat(mutant_xb_rq_beat),
      .xb_rq_txid(mutant_xb_rq_txid),
      .xb_rq_part(mutant_xb_rq_part),
      .xq_bad(mutant_xq_bad),
      .xq_bad_op(mutant_xq_bad_op),
      .xq_bad_txid(mutant_xq_bad_txid),
      .xq_bad_slice(mutant_xq_bad_slice)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // The request fields of a slice port are read only with its valid, and the fields of a
  // dropped request only with its flag.
  integer slice;
  integer core;

  always @* begin
    assert (original_req_credit == mutant_req_credit);
    assert (original_xb_rq_valid == mutant_xb_rq_valid);
    assert (original_xb_rq_core == mutant_xb_rq_core);
    assert (original_xq_bad == mutant_xq_bad);
    assert (original_xq_bad_slice == mutant_xq_bad_slice);
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      if (original_xb_rq_valid[slice]) begin
        assert (original_xb_rq_op[slice*REQ_OP_W+:REQ_OP_W] ==
                mutant_xb_rq_op[slice*REQ_OP_W+:REQ_OP_W]);
        assert (original_xb_rq_addr[slice*LINE_W+:LINE_W] ==
                mutant_xb_rq_addr[slice*LINE_W+:LINE_W]);
        assert (original_xb_rq_beat[slice] == mutant_xb_rq_beat[slice]);
        assert (original_xb_rq_txid[slice*TXID_W+:TXID_W] ==
                mutant_xb_rq_txid[slice*TXID_W+:TXID_W]);
        assert (original_xb_rq_part[slice*PART_W+:PART_W] ==
                mutant_xb_rq_part[slice*PART_W+:PART_W]);
      end
    end
    for (core = 0; core < P_CORES; core = core + 1) begin
      if (original_xq_bad[core]) begin
        assert (original_xq_bad_op[core*REQ_OP_W+:REQ_OP_W] ==
                mutant_xq_bad_op[core*REQ_OP_W+:REQ_OP_W]);
        assert (original_xq_bad_txid[core*TXID_W+:TXID_W] ==
                mutant_xq_bad_txid[core*TXID_W+:TXID_W]);
      end
    end
  end

endmodule
