// Reset synchronizer checker

module isl_rst_sync_sva (
    input wire clk,
    input wire rst_n_in,
    input wire rst_n_out
);

  // Skip the first sampled edge
  // Flops whose reset was already low at power-up take it only at the first clock edge in
  // simulation, so their values before that edge are not the design's.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Check assertion and release
  a_assert_at_once :
  assert property (@(posedge clk) started && !rst_n_in |-> !rst_n_out)
  else $error("isl_rst_sync: output released during reset");

  a_release_late :
  assert property (@(posedge clk) started && $rose(rst_n_out) |-> $past(rst_n_in, 1) && $past(rst_n_in, 2))
  else $error("isl_rst_sync: released too early");

endmodule

bind isl_rst_sync isl_rst_sync_sva u_isl_rst_sync_sva (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
