// Tag pipeline reset equivalence

module isl_tag_pipe_equiv (
    clk
);

  input clk;

  // Hold reset for the first cycle only
  reg rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q <= 1'b1;
  end

  // Compare the two copies through the miter of the script
  // Every other input of the miter is left open and becomes a free input shared by both copies.
  wire trigger;

  isl_tag_pipe_miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_q),
      .trigger (trigger)
  );

  // Check in every cycle
  always @(posedge clk) begin
    assert (!trigger);
  end

endmodule
