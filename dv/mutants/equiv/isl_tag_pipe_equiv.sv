// Tag pipeline reset equivalence

module isl_tag_pipe_equiv (
    clk
);

  input clk;

  // Hold reset in the first cycle
  // The reset is left open after that, so the proof also covers a later reset.
  wire rst_n;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare the two copies through the miter of the script
  // Every other input of the miter is left open and becomes a free input shared by both copies.
  wire trigger;

  isl_tag_pipe_miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (trigger)
  );

  // Check in every cycle
  always @(posedge clk) begin
    assert (!trigger);
  end

endmodule
