// Known-value check of control outputs

module isl_tb_known #(
    parameter W = 1
) (
    input logic clk,
    input logic rst_n,
    input longint cycle,
    input logic [W-1:0] known_sig,
    output int known_errors
);

  // Report the first ten cycles with an unknown bit once out of reset
  initial known_errors = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ^known_sig === 1'bx) begin
      known_errors++;
      if (known_errors <= 10) begin
        $error("cycle %0d: control output unknown after reset: %b", cycle, known_sig);
      end
    end
  end

endmodule
