// Range snoop contract

module isl_range_snoop_contract (
    clk,
    rst_n,
    wc_rs_valid,
    sn_rs_ready,
    wc_rs_win,
    sn_rs_done,
    sn_rs_win
);

  parameter WINDOWS = 2;
  parameter WIN_IDX_W = 1;
  parameter P_ASSUME = 0;

  input clk;
  input rst_n;
  input wc_rs_valid;
  input sn_rs_ready;
  input [WIN_IDX_W-1:0] wc_rs_win;
  input sn_rs_done;
  input [WIN_IDX_W-1:0] sn_rs_win;

  // Follow the range snoop from acceptance to completion
  reg ct_open;
  reg [WIN_IDX_W-1:0] ct_win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_open <= 1'b0;
      ct_win  <= {WIN_IDX_W{1'b0}};
    end else begin
      if (sn_rs_done) ct_open <= 1'b0;
      if (wc_rs_valid && sn_rs_ready) begin
        ct_open <= 1'b1;
        ct_win  <= wc_rs_win;
      end
    end
  end

  // Completion comes only for the accepted snoop, and names its window
  wire ct_done_ok = !sn_rs_done || (ct_open && (sn_rs_win == ct_win));

  generate
    if (P_ASSUME) begin : g_assume
      always @* begin
        if (rst_n) assume (ct_done_ok);
      end
    end else begin : g_assert
`ifdef FORMAL
      always @* begin
        if (rst_n) assert (ct_done_ok);
      end
`else
      a_done_accepted :
      assert property (@(posedge clk) disable iff (!rst_n) ct_done_ok)
      else $error("range snoop contract: completion for window %0d without its snoop", sn_rs_win);
`endif
    end
  endgenerate

endmodule
