// Round-robin arbiter

module isl_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] arb_req,
    output wire [N-1:0] arb_gnt,
    input  wire         arb_advance
);

  localparam [N-1:0] ONE = 1;

  // Hold requesters above the last winner
  reg  [N-1:0] arb_mask;

  wire [N-1:0] arb_req_masked = arb_req & arb_mask;
  wire [N-1:0] arb_gnt_masked = arb_req_masked & (~arb_req_masked + ONE);
  wire [N-1:0] arb_gnt_plain = arb_req & (~arb_req + ONE);

  assign arb_gnt = (|arb_req_masked) ? arb_gnt_masked : arb_gnt_plain;

  // Move pointer past the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (arb_advance && (|arb_req)) begin
      arb_mask <= ~(arb_gnt | (arb_gnt - ONE));
    end
  end

endmodule
