// Reset at the start of a unit proof

module isl_unit_start (
    clk,
    rst_n
);

  input clk;
  input rst_n;

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

endmodule
