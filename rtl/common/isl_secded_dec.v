// SECDED decoder

module isl_secded_dec (
    input  wire [63:0] dec_data,
    input  wire [ 7:0] dec_check,
    output wire [63:0] dec_data_out,
    output wire        dec_single,
    output wire        dec_double
);

  `include "isl_secded.vh"

  wire [ 7:0] dec_check_calc;
  wire [ 7:0] dec_syndrome;
  wire [63:0] dec_flip;

  genvar i;

  // Recompute checks
  isl_secded_enc u_enc (
      .enc_data (dec_data),
      .enc_check(dec_check_calc)
  );

  assign dec_syndrome = dec_check_calc ^ dec_check;

  // Match syndrome to a data column
  generate
    for (i = 0; i < 64; i = i + 1) begin : g_flip
      localparam [7:0] COL = secded_col(i);
      assign dec_flip[i] = (dec_syndrome == COL);
    end
  endgenerate

  // Correct one flipped data bit
  assign dec_data_out = dec_data ^ dec_flip;

  // Look up single-bit syndromes
  // The match is read from a table of the 256 syndromes rather than from the 64 column
  // compares, which keeps it short on the poison path into the response queue.
  localparam [255:0] SINGLE_TABLE = secded_single_table(0);

  assign dec_single = SINGLE_TABLE[dec_syndrome];

  // A nonzero syndrome that matches no column is treated as uncorrectable, including odd weights of three or more bits.
  assign dec_double = (dec_syndrome != 8'd0) && !dec_single;

endmodule
