// Reset synchronizer checker

module isl_rst_sync_sva (
    input wire clk,
    input wire rst_n_in,
    input wire rst_n_out
);

  // Check assertion and release
  a_assert_at_once :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out)
  else $error("isl_rst_sync: output released during reset");

  a_release_late :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, 1) && $past(rst_n_in, 2))
  else $error("isl_rst_sync: released too early");

endmodule

bind isl_rst_sync isl_rst_sync_sva u_isl_rst_sync_sva (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
