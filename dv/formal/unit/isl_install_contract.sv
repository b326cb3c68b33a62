// Fill install contract

module isl_install_contract (
    clk,
    rst_n,
    fe_op_valid_p1,
    fe_op_kind_p1,
    fe_op_grant_p1,
    fe_op_tgt_p1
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
  input fe_op_valid_p1;
  input [OPK_W-1:0] fe_op_kind_p1;
  input [GNT_W-1:0] fe_op_grant_p1;
  input [P_CORES-1:0] fe_op_tgt_p1;

  // An install that grants E names one target core at most
  wire ct_install_e = fe_op_valid_p1 && (fe_op_kind_p1 == OPK_INSTALL) && (fe_op_grant_p1 == GNT_E);
  wire ct_one_ok = !ct_install_e || ((fe_op_tgt_p1 & (fe_op_tgt_p1 - 1'b1)) == {P_CORES{1'b0}});

  generate
    if (P_ASSUME) begin : g_assume
      always @* begin
        if (rst_n) assume (ct_one_ok);
      end
    end else begin : g_assert
`ifdef FORMAL
      always @* begin
        if (rst_n) assert (ct_one_ok);
      end
`else
      a_install_one :
      assert property (@(posedge clk) disable iff (!rst_n) ct_one_ok)
      else $error("install contract: E install to cores %b", fe_op_tgt_p1);
`endif
    end
  endgenerate

endmodule
