// Crossbar read data reset equivalence

module isl_xbar_rdat_equiv (
    clk,
    rst_n,
    ms_rc_tgt,
    ms_rc_op,
    ms_rc_txid,
    ms_rc_grant,
    ms_rc_beat,
    ms_rc_last,
    ms_rc_poison,
    ms_rc_home,
    ms_rc_data,
    ms_rf_tgt,
    ms_rf_op,
    ms_rf_txid,
    ms_rf_grant,
    ms_rf_beat,
    ms_rf_last,
    ms_rf_poison,
    ms_rf_home,
    ms_rf_data,
    rs_ro_tgt,
    rs_ro_op,
    rs_ro_txid,
    rs_ro_grant,
    rs_ro_beat,
    rs_ro_last,
    rs_ro_poison,
    rs_ro_home,
    rs_ro_data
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
  input wire [P_SLICES*P_CORES-1:0] ms_rc_tgt;
  input wire [P_SLICES*RSP_OP_W-1:0] ms_rc_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rc_txid;
  input wire [P_SLICES*GNT_W-1:0] ms_rc_grant;
  input wire [P_SLICES-1:0] ms_rc_beat;
  input wire [P_SLICES-1:0] ms_rc_last;
  input wire [P_SLICES-1:0] ms_rc_poison;
  input wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rc_home;
  input wire [P_SLICES*BEAT_BITS-1:0] ms_rc_data;
  input wire [P_SLICES*P_CORES-1:0] ms_rf_tgt;
  input wire [P_SLICES*RSP_OP_W-1:0] ms_rf_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] ms_rf_txid;
  input wire [P_SLICES*GNT_W-1:0] ms_rf_grant;
  input wire [P_SLICES-1:0] ms_rf_beat;
  input wire [P_SLICES-1:0] ms_rf_last;
  input wire [P_SLICES-1:0] ms_rf_poison;
  input wire [P_SLICES*P_CORES*HOME_LOCAL_W-1:0] ms_rf_home;
  input wire [P_SLICES*BEAT_BITS-1:0] ms_rf_data;
  input wire [P_SLICES*P_CORES-1:0] rs_ro_tgt;
  input wire [P_SLICES*RSP_OP_W-1:0] rs_ro_op;
  input wire [P_SLICES*P_CORES*TXID_W-1:0] rs_ro_txid;
  input wire [P_SLICES*GNT_W-1:0] rs_ro_grant;
  input wire [P_SLICES-1:0] rs_ro_beat;
  input wire [P_SLICES-1:0] rs_ro_last;
  input wire [P_SLICES-1:0] rs_ro_poison;
  input wire [P_SLICES*HOME_LOCAL_W-1:0] rs_ro_home;
  input wire [P_SLICES*BEAT_BITS-1:0] rs_ro_data;

  // Collect the outputs of each copy
  wire [P_CORES-1:0] original_rdat_valid;
  wire [P_CORES*RSP_OP_W-1:0] original_rdat_op;
  wire [P_CORES*TXID_W-1:0] original_rdat_txid;
  wire [P_CORES*GNT_W-1:0] original_rdat_grant;
  wire [P_CORES-1:0] original_rdat_beat;
  wire [P_CORES-1:0] original_rdat_last;
  wire [P_CORES-1:0] original_rdat_poison;
  wire [P_CORES*HOME_W-1:0] original_rdat_home;
  wire [P_CORES*BEAT_BITS-1:0] original_rdat_data;
  wire [P_SLICES*P_CORES-1:0] original_xb_rc_acc;
  wire [P_SLICES*P_CORES-1:0] original_xb_rf_acc;
  wire [P_SLICES*P_CORES-1:0] original_xb_ro_acc;

  wire [P_CORES-1:0] mutant_rdat_valid;
  wire [P_CORES*RSP_OP_W-1:0] mutant_rdat_op;
  wire [P_CORES*TXID_W-1:0] mutant_rdat_txid;
  wire [P_CORES*GNT_W-1:0] mutant_rdat_grant;
  wire [P_CORES-1:0] mutant_rdat_beat;
  wire [P_CORES-1:0] mutant_rdat_last;
  wire [P_CORES-1:0] mutant_rdat_poison;
  wire [P_CORES*HOME_W-1:0] mutant_rdat_home;
  wire [P_CORES*BEAT_BITS-1:0] mutant_rdat_data;
  wire [P_SLICES*P_CORES-1:0] mutant_xb_rc_acc;
  wire [P_SLICES*P_CORES-1:0] mutant_xb_rf_acc;
  wire [P_SLICES*P_CORES-1:0] mutant_xb_ro_acc;

  isl_xbar_rdat #(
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
      .ms_rc_tgt(ms_rc_tgt),
      .ms_rc_op(ms_rc_op),
      .ms_rc_txid(ms_rc_txid),
      .ms_rc_grant(ms_rc_grant),
      .ms_rc_beat(ms_rc_beat),
      .ms_rc_last(ms_rc_last),
      .ms_rc_poison(ms_rc_poison),
      .ms_rc_home(ms_rc_home),
      .ms_rc_data(ms_rc_data),
      .ms_rf_tgt(ms_rf_tgt),
      .ms_rf_op(ms_rf_op),
      .ms_rf_txid(ms_rf_txid),
      .ms_rf_grant(ms_rf_grant),
      .ms_rf_beat(ms_rf_beat),
      .ms_rf_last(ms_rf_last),
      .ms_rf_poison(ms_rf_poison),
      .ms_rf_home(ms_rf_home),
      .ms_rf_data(ms_rf_data),
      .rs_ro_tgt(rs_ro_tgt),
      .rs_ro_op(rs_ro_op),
      .rs_ro_txid(rs_ro_txid),
      .rs_ro_grant(rs_ro_grant),
      .rs_ro_beat(rs_ro_beat),
      .rs_ro_last(rs_ro_last),
      .rs_ro_poison(rs_ro_poison),
      .rs_ro_home(rs_ro_home),
      .rs_ro_data(rs_ro_data),
      .rdat_valid(original_rdat_valid),
      .rdat_op(original_rdat_op),
      .rdat_txid(original_rdat_txid),
      .rdat_grant(original_rdat_grant),
      .rdat_beat(original_rdat_beat),
      .rdat_last(original_rdat_last),
      .rdat_poison(original_rdat_poison),
      .rdat_home(original_rdat_home),
      .rdat_data(original_rdat_data),
      .xb_rc_acc(original_xb_rc_acc),
      .xb_rf_acc(original_xb_rf_acc),
      .xb_ro_acc(original_xb_ro_acc)
  );

  isl_xbar_rdat_mutant #(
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
      .ms_rc_tgt(ms_rc_tgt),
      .ms_rc_op(ms_rc_op),
      .ms_rc_txid(ms_rc_txid),
      .ms_rc_grant(ms_rc_grant),
      .ms_rc_beat(ms_rc_beat),
      .ms_rc_last(ms_rc_last),
      .ms_rc_poison(ms_rc_poison),
      .ms_rc_home(ms_rc_home),
      .ms_rc_data(ms_rc_data),
      .ms_rf_tgt(ms_rf_tgt),
      .ms_rf_op(ms_rf_op),
      .ms_rf_txid(ms_rf_txid),
      .ms_rf_grant(ms_rf_grant),
      .ms_rf_beat(ms_rf_beat),
      .ms_rf_last(ms_rf_last),
      .ms_rf_poison(ms_rf_poison),
      .ms_rf_home(ms_rf_home),
      .ms_rf_data(ms_rf_data),
      .rs_ro_tgt(rs_ro_tgt),
      .rs_ro_op(rs_ro_op),
      .rs_ro_txid(rs_ro_txid),
      .rs_ro_grant(rs_ro_grant),
      .rs_ro_beat(rs_ro_beat),
      .rs_ro_last(rs_ro_last),
      .rs_ro_poison(rs_ro_poison),
      .rs_ro_home(rs_ro_home),
      .rs_ro_data(rs_ro_data),
      .rdat_valid(mutant_rdat_valid),
      .rdat_op(mutant_rdat_op),
      .rdat_txid(mutant_rdat_txid),
      .rdat_grant(mutant_rdat_grant),
      .rdat_beat(mutant_rdat_beat),
      .rdat_last(mutant_rdat_last),
      .rdat_poison(mutant_rdat_poison),
      .rdat_home(mutant_rdat_home),
      .rdat_data(mutant_rdat_data),
      .xb_rc_acc(mutant_xb_rc_acc),
      .xb_rf_acc(mutant_xb_rf_acc),
      .xb_ro_acc(mutant_xb_ro_acc)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // A response opcode is read only with the valid of its core.
  integer core;

  always @* begin
    assert (original_rdat_valid == mutant_rdat_valid);
    assert (original_rdat_txid == mutant_rdat_txid);
    assert (original_rdat_grant == mutant_rdat_grant);
    assert (original_rdat_beat == mutant_rdat_beat);
    assert (original_rdat_last == mutant_rdat_last);
    assert (original_rdat_poison == mutant_rdat_poison);
    assert (original_rdat_home == mutant_rdat_home);
    assert (original_rdat_data == mutant_rdat_data);
    assert (original_xb_rc_acc == mutant_xb_rc_acc);
    assert (original_xb_rf_acc == mutant_xb_rf_acc);
    assert (original_xb_ro_acc == mutant_xb_ro_acc);
    for (core = 0; core < P_CORES; core = core + 1) begin
      if (original_rdat_valid[core]) begin
        assert (original_rdat_op[core*RSP_OP_W+:RSP_OP_W] ==
                mutant_rdat_op[core*RSP_OP_W+:RSP_OP_W]);
      end
    end
  end

endmodule
