// Writeback unit reset equivalence

module isl_wb_equiv (
    clk
);

  input clk;

  // Hold reset for the first cycle only
  reg rst_q = 1'b0;
  reg [1:0] settle = 2'd0;

  always @(posedge clk) begin
    rst_q <= 1'b1;
    if (settle != 2'd3) settle <= settle + 2'd1;
  end

  // Compare the two copies through the miter of the script
  // Every other input of the miter is left open and becomes a free input shared by both copies.
  wire trigger;

  isl_wb_miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_q),
      .trigger (trigger)
  );

  // Check from the second cycle after reset on
  // The lookup answer registers reload in every cycle, and the front end issues no op while
  // the tag walk runs after reset, so only the first cycle after reset may differ.
  always @(posedge clk) begin
    if (settle >= 2'd2) assert (!trigger);
  end

endmodule
