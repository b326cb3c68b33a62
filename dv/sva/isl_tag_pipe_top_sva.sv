// Tag pipeline covers of the top level

module isl_tag_pipe_top_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       tp_pf_drop,
    input logic [2:0] tp_pf_drop_reason
);

  localparam [2:0] PFD_WB = 3'd7;

  // Cover the drop for want of a writeback entry
  // Only the top-level testbench compiles this file, so the coverage report shows the drop
  // reached there and not only in the unit testbench, whose cover shares a source line.
  c_top_pf_drop_wb :
  cover property (@(posedge clk) disable iff (!rst_n) tp_pf_drop && (tp_pf_drop_reason == PFD_WB));

endmodule

bind isl_tag_pipe isl_tag_pipe_top_sva u_tag_pipe_top_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .tp_pf_drop       (tp_pf_drop),
    .tp_pf_drop_reason(tp_pf_drop_reason)
);
