// Response unit reset equivalence

module isl_rsp_equiv (
    clk,
    rst_n,
    fe_rs_resv,
    tp_rs_unresv,
    tp_rs_valid,
    tp_rs_core,
    tp_rs_op,
    tp_rs_txid,
    tp_rs_grant,
    tp_rs_home,
    dc_rs_valid,
    dc_rs_core,
    dc_rs_txid,
    dc_rs_grant,
    dc_rs_home,
    dc_rs_beat,
    dc_rs_data,
    dc_rs_poison,
    xb_ro_acc,
    xb_alt_acc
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

  localparam RS_ROOM_W = 6;

  input wire clk;
  input wire rst_n;
  input wire fe_rs_resv;
  input wire [1:0] tp_rs_unresv;
  input wire tp_rs_valid;
  input wire [CORE_W-1:0] tp_rs_core;
  input wire [RSP_OP_W-1:0] tp_rs_op;
  input wire [TXID_W-1:0] tp_rs_txid;
  input wire [GNT_W-1:0] tp_rs_grant;
  input wire [HOME_LOCAL_W-1:0] tp_rs_home;
  input wire dc_rs_valid;
  input wire [CORE_W-1:0] dc_rs_core;
  input wire [TXID_W-1:0] dc_rs_txid;
  input wire [GNT_W-1:0] dc_rs_grant;
  input wire [HOME_LOCAL_W-1:0] dc_rs_home;
  input wire dc_rs_beat;
  input wire [LINE_BITS-1:0] dc_rs_data;
  input wire [1:0] dc_rs_poison;
  input wire [P_CORES-1:0] xb_ro_acc;
  input wire [P_CORES-1:0] xb_alt_acc;

  // Collect the outputs of each copy
  wire [RS_ROOM_W-1:0] original_rs_room;
  wire [P_CORES-1:0] original_rs_ro_tgt;
  wire [RSP_OP_W-1:0] original_rs_ro_op;
  wire [P_CORES*TXID_W-1:0] original_rs_ro_txid;
  wire [GNT_W-1:0] original_rs_ro_grant;
  wire original_rs_ro_beat;
  wire original_rs_ro_last;
  wire original_rs_ro_poison;
  wire [HOME_LOCAL_W-1:0] original_rs_ro_home;
  wire [BEAT_BITS-1:0] original_rs_ro_data;
  wire [P_CORES-1:0] original_rs_alt_tgt;
  wire [RSP_OP_W-1:0] original_rs_alt_op;
  wire [P_CORES*TXID_W-1:0] original_rs_alt_txid;
  wire [GNT_W-1:0] original_rs_alt_grant;
  wire original_rs_alt_beat;
  wire original_rs_alt_last;
  wire original_rs_alt_poison;
  wire [HOME_LOCAL_W-1:0] original_rs_alt_home;
  wire [BEAT_BITS-1:0] original_rs_alt_data;

  wire [RS_ROOM_W-1:0] mutant_rs_room;
  wire [P_CORES-1:0] mutant_rs_ro_tgt;
  wire [RSP_OP_W-1:0] mutant_rs_ro_op;
  wire [P_CORES*TXID_W-1:0] mutant_rs_ro_txid;
  wire [GNT_W-1:0] mutant_rs_ro_grant;
  wire mutant_rs_ro_beat;
  wire mutant_rs_ro_last;
  wire mutant_rs_ro_poison;
  wire [HOME_LOCAL_W-1:0] mutant_rs_ro_home;
  wire [BEAT_BITS-1:0] mutant_rs_ro_data;
  wire [P_CORES-1:0] mutant_rs_alt_tgt;
  wire [RSP_OP_W-1:0] mutant_rs_alt_op;
  wire [P_CORES*TXID_W-1:0] mutant_rs_alt_txid;
  wire [GNT_W-1:0] mutant_rs_alt_grant;
  wire mutant_rs_alt_beat;
  wire mutant_rs_alt_last;
  wire mutant_rs_alt_poison;
  wire [HOME_LOCAL_W-1:0] mutant_rs_alt_home;
  wire [BEAT_BITS-1:0] mutant_rs_alt_data;

  isl_rsp #(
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
      .fe_rs_resv(fe_rs_resv),
      .tp_rs_unresv(tp_rs_unresv),
      .tp_rs_valid(tp_rs_valid),
      .tp_rs_core(tp_rs_core),
      .tp_rs_op(tp_rs_op),
      .tp_rs_txid(tp_rs_txid),
      .tp_rs_grant(tp_rs_grant),
      .tp_rs_home(tp_rs_home),
      .dc_rs_valid(dc_rs_valid),
      .dc_rs_core(dc_rs_core),
      .dc_rs_txid(dc_rs_txid),
      .dc_rs_grant(dc_rs_grant),
      .dc_rs_home(dc_rs_home),
      .dc_rs_beat(dc_rs_beat),
      .dc_rs_data(dc_rs_data),
      .dc_rs_poison(dc_rs_poison),
      .xb_ro_acc(xb_ro_acc),
      .xb_alt_acc(xb_alt_acc),
      .rs_room(original_rs_room),
      .rs_ro_tgt(original_rs_ro_tgt),
      .rs_ro_op(original_rs_ro_op),
      .rs_ro_txid(original_rs_ro_txid),
      .rs_ro_grant(original_rs_ro_grant),
      .rs_ro_beat(original_rs_ro_beat),
      .rs_ro_last(original_rs_ro_last),
      .rs_ro_poison(original_rs_ro_poison),
      .rs_ro_home(original_rs_ro_home),
      .rs_ro_data(original_rs_ro_data),
      .rs_alt_tgt(original_rs_alt_tgt),
      .rs_alt_op(original_rs_alt_op),
      .rs_alt_txid(original_rs_alt_txid),
      .rs_alt_grant(original_rs_alt_grant),
      .rs_alt_beat(original_rs_alt_beat),
      .rs_alt_last(original_rs_alt_last),
      .rs_alt_poison(original_rs_alt_poison),
      .rs_alt_home(original_rs_alt_home),
      .rs_alt_data(original_rs_alt_data)
  );

  isl_rsp_mutant #(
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
      .fe_rs_resv(fe_rs_resv),
      .tp_rs_unresv(tp_rs_unresv),
      .tp_rs_valid(tp_rs_valid),
      .tp_rs_core(tp_rs_core),
      .tp_rs_op(tp_rs_op),
      .tp_rs_txid(tp_rs_txid),
      .tp_rs_grant(tp_rs_grant),
      .tp_rs_home(tp_rs_home),
      .dc_rs_valid(dc_rs_valid),
      .dc_rs_core(dc_rs_core),
      .dc_rs_txid(dc_rs_txid),
      .dc_rs_grant(dc_rs_grant),
      .dc_rs_home(dc_rs_home),
      .dc_rs_beat(dc_rs_beat),
      .dc_rs_data(dc_rs_data),
      .dc_rs_poison(dc_rs_poison),
      .xb_ro_acc(xb_ro_acc),
      .xb_alt_acc(xb_alt_acc),
      .rs_room(mutant_rs_room),
      .rs_ro_tgt(mutant_rs_ro_tgt),
      .rs_ro_op(mutant_rs_ro_op),
      .rs_ro_txid(mutant_rs_ro_txid),
      .rs_ro_grant(mutant_rs_ro_grant),
      .rs_ro_beat(mutant_rs_ro_beat),
      .rs_ro_last(mutant_rs_ro_last),
      .rs_ro_poison(mutant_rs_ro_poison),
      .rs_ro_home(mutant_rs_ro_home),
      .rs_ro_data(mutant_rs_ro_data),
      .rs_alt_tgt(mutant_rs_alt_tgt),
      .rs_alt_op(mutant_rs_alt_op),
      .rs_alt_txid(mutant_rs_alt_txid),
      .rs_alt_grant(mutant_rs_alt_grant),
      .rs_alt_beat(mutant_rs_alt_beat),
      .rs_alt_last(mutant_rs_alt_last),
      .rs_alt_poison(mutant_rs_alt_poison),
      .rs_alt_home(mutant_rs_alt_home),
      .rs_alt_data(mutant_rs_alt_data)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Take only dataless opcodes from the tag pipeline
  // The tag pipeline's decide stage never assigns RSP_DATA to a response, and the response
  // checker asserts the same on this port in simulation.
  always @* begin
    if (tp_rs_valid) assume (tp_rs_op != RSP_DATA);
  end

  // Compare outputs
  // Beat data is read only on an RSP_DATA message.
  always @* begin
    assert (original_rs_room == mutant_rs_room);
    assert (original_rs_ro_tgt == mutant_rs_ro_tgt);
    assert (original_rs_ro_op == mutant_rs_ro_op);
    assert (original_rs_ro_txid == mutant_rs_ro_txid);
    assert (original_rs_ro_grant == mutant_rs_ro_grant);
    assert (original_rs_ro_beat == mutant_rs_ro_beat);
    assert (original_rs_ro_last == mutant_rs_ro_last);
    assert (original_rs_ro_poison == mutant_rs_ro_poison);
    assert (original_rs_ro_home == mutant_rs_ro_home);
    if ((|original_rs_ro_tgt) && (original_rs_ro_op == RSP_DATA))
      assert (original_rs_ro_data == mutant_rs_ro_data);
    assert (original_rs_alt_tgt == mutant_rs_alt_tgt);
    assert (original_rs_alt_op == mutant_rs_alt_op);
    assert (original_rs_alt_txid == mutant_rs_alt_txid);
    assert (original_rs_alt_grant == mutant_rs_alt_grant);
    assert (original_rs_alt_beat == mutant_rs_alt_beat);
    assert (original_rs_alt_last == mutant_rs_alt_last);
    assert (original_rs_alt_poison == mutant_rs_alt_poison);
    assert (original_rs_alt_home == mutant_rs_alt_home);
    if ((|original_rs_alt_tgt) && (original_rs_alt_op == RSP_DATA))
      assert (original_rs_alt_data == mutant_rs_alt_data);
  end

endmodule
