// SECDED encoder

module isl_secded_enc (
    input  wire [63:0] enc_data,
    output wire [ 7:0] enc_check
);

  `include "isl_secded.vh"

  genvar j;

  // Compute check bits
  generate
    for (j = 0; j < 8; j = j + 1) begin : g_check
      localparam [63:0] ROW = secded_row(j);
      assign enc_check[j] = ^(enc_data & ROW);
    end
  endgenerate

endmodule
