// Window controller unit proof

module isl_win_ctl_unit (
    clk,
    rst_n,
    tp_act_win_en,
    wc_state,
    wc_win_state,
    wc_win_recalled,
    wc_rs_valid,
    sn_rs_ready,
    wc_rs_op,
    wc_rs_win,
    sn_rs_done,
    sn_rs_win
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
  parameter WIN_IDX_W = 1;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input clk;
  input rst_n;
  input [WINDOWS-1:0] tp_act_win_en;
  input [WINDOWS*WIN_ST_W-1:0] wc_state;
  input [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  input [WINDOWS-1:0] wc_win_recalled;
  input wc_rs_valid;
  input sn_rs_ready;
  input [SNP_OP_W-1:0] wc_rs_op;
  input [WIN_IDX_W-1:0] wc_rs_win;
  input sn_rs_done;
  input [WIN_IDX_W-1:0] sn_rs_win;

  integer w;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Follow the accepted range snoop, and note which window's invalidate completed
  reg rs_open;
  reg [WIN_IDX_W-1:0] rs_win;
  reg [SNP_OP_W-1:0] rs_op;
  reg [WINDOWS-1:0] inv_done_q;
  reg [WINDOWS*WIN_ST_W-1:0] state_q;
  reg seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_open <= 1'b0;
      rs_win <= {WIN_IDX_W{1'b0}};
      rs_op <= SNP_RANGE_RECALL;
      inv_done_q <= {WINDOWS{1'b0}};
      state_q <= {WINDOWS * WIN_ST_W{1'b0}};
      seen <= 1'b0;
    end else begin
      if (sn_rs_done) rs_open <= 1'b0;
      if (wc_rs_valid && sn_rs_ready) begin
        rs_open <= 1'b1;
        rs_win  <= wc_rs_win;
        rs_op   <= wc_rs_op;
      end
      for (w = 0; w < WINDOWS; w = w + 1) begin
        inv_done_q[w] <= sn_rs_done && rs_open && (rs_win == w) && (rs_op == SNP_RANGE_INV);
      end
      state_q <= wc_state;
      seen <= 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      for (w = 0; w < WINDOWS; w = w + 1) begin
        // A window shows OPEN only while enabled, and only once its recall has finished
        if (wc_win_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPEN) begin
          assert (tp_act_win_en[w]);
          assert (wc_win_recalled[w]);
        end

        // A closing window becomes closed only as the invalidate of its own range completes
        if (seen && (state_q[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSING) &&
            (wc_state[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSED))
          assert (inv_done_q[w]);

        // A window leaves CLOSED only towards OPENING
        if (seen && (state_q[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSED))
          assert ((wc_state[w*WIN_ST_W+:WIN_ST_W] == WIN_CLOSED) ||
              (wc_state[w*WIN_ST_W+:WIN_ST_W] == WIN_OPENING));
      end
    end
  end

endmodule

bind isl_win_ctl isl_win_ctl_unit #(
    .P_CORES  (P_CORES),
    .P_SLICES (P_SLICES),
    .P_SETS   (P_SETS),
    .P_WAYS   (P_WAYS),
    .P_MSHRS  (P_MSHRS),
    .P_WBS    (P_WBS),
    .P_WATS   (P_WATS),
    .P_SNPS   (P_SNPS),
    .P_WAITS  (P_WAITS),
    .P_GRANTS (P_GRANTS),
    .P_PA     (P_PA),
    .WIN_IDX_W(WIN_IDX_W)
) u_win_ctl_unit (
    .clk            (clk),
    .rst_n          (rst_n),
    .tp_act_win_en  (tp_act_win_en),
    .wc_state       (wc_state),
    .wc_win_state   (wc_win_state),
    .wc_win_recalled(wc_win_recalled),
    .wc_rs_valid    (wc_rs_valid),
    .sn_rs_ready    (sn_rs_ready),
    .wc_rs_op       (wc_rs_op),
    .wc_rs_win      (wc_rs_win),
    .sn_rs_done     (sn_rs_done),
    .sn_rs_win      (sn_rs_win)
);

bind isl_win_ctl isl_range_snoop_contract #(
    .WINDOWS  (WINDOWS),
    .WIN_IDX_W(WIN_IDX_W),
    .P_ASSUME (1)
) u_rs_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .wc_rs_valid(wc_rs_valid),
    .sn_rs_ready(sn_rs_ready),
    .wc_rs_win  (wc_rs_win),
    .sn_rs_done (sn_rs_done),
    .sn_rs_win  (sn_rs_win)
);
