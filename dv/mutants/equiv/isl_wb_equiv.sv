// Writeback unit reset equivalence

module isl_wb_equiv (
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

  // Note the cycles that follow a cycle out of reset
  reg settled = 1'b0;

  always @(posedge clk) settled <= rst_n;

  // Compare the two copies through the miter of the script
  // Every other input of the miter is left open and becomes a free input shared by both copies.
  wire trigger;

  isl_wb_miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (trigger)
  );

  // Check from the second cycle after reset on
  // The lookup answer registers reload in every cycle, and the front end issues no op while
  // the tag walk runs after reset, so only the first cycle after reset may differ.
  always @(posedge clk) begin
    if (rst_n && settled) assert (!trigger);
  end

endmodule
