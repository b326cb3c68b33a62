// SECDED unit test

module tb_isl_secded;

  localparam WORDS = 12;
  localparam CODE_BITS = 72;

  reg  [63:0] data;
  wire [ 7:0] check;
  reg  [71:0] codeword;
  reg  [71:0] received;
  wire [63:0] data_out;
  wire        single;
  wire        double;

  isl_secded_enc u_enc (
      .enc_data (data),
      .enc_check(check)
  );

  isl_secded_dec u_dec (
      .dec_data    (received[63:0]),
      .dec_check   (received[71:64]),
      .dec_data_out(data_out),
      .dec_single  (single),
      .dec_double  (double)
  );

  integer word;
  integer i;
  integer j;
  integer passed;
  integer failed;
  integer seed_value;

  task automatic expect_result(input [63:0] expected, input exp_single, input exp_double,
                               input integer bit_a, input integer bit_b);
    begin
      #1;
      if (data_out === expected && single === exp_single && double === exp_double) begin
        passed = passed + 1;
      end else begin
        failed = failed + 1;
        if (failed < 20)
          $error(
              "word %h flips %0d,%0d: out %h single %b double %b",
              expected,
              bit_a,
              bit_b,
              data_out,
              single,
              double
          );
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    for (word = 0; word < WORDS; word = word + 1) begin
      // Pick edge patterns first, then random words
      case (word)
        0: data = 64'h0;
        1: data = {64{1'b1}};
        2: data = 64'h5555_5555_5555_5555;
        default: data = {$urandom, $urandom};
      endcase
      #1 codeword = {check, data};

      // Clean word
      received = codeword;
      expect_result(data, 1'b0, 1'b0, -1, -1);

      // Every single-bit error is corrected
      for (i = 0; i < CODE_BITS; i = i + 1) begin
        received = codeword ^ (72'd1 << i);
        expect_result(data, 1'b1, 1'b0, i, -1);
      end

      // Every double-bit error is detected
      for (i = 0; i < CODE_BITS; i = i + 1) begin
        for (j = i + 1; j < CODE_BITS; j = j + 1) begin
          received = codeword ^ (72'd1 << i) ^ (72'd1 << j);
          #1;
          if (double === 1'b1 && single === 1'b0) passed = passed + 1;
          else begin
            failed = failed + 1;
            if (failed < 20)
              $error("word %h flips %0d,%0d: single %b double %b", data, i, j, single, double);
          end
        end
      end
      $display("tb_isl_secded: word %0d (%h) done, %0d passed, %0d failed", word, data, passed,
               failed);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_secded: FAIL");
    $display("tb_isl_secded: PASS");
    $finish;
  end

endmodule
