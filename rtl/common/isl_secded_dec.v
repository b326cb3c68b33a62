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
  wire        dec_check_hit;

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

  // Match syndrome to a check column
  assign dec_check_hit = (dec_syndrome != 8'd0) && ((dec_syndrome & (dec_syndrome - 8'd1)) == 8'd0);

  // A nonzero syndrome that matches no column is treated as uncorrectable, including odd weights of three or more bits.
  assign dec_single = (|dec_flip) || dec_check_hit;
  assign dec_double = (dec_syndrome != 8'd0) && !dec_single;
  assign dec_data_out = dec_data ^ dec_flip;

endmodule
