// Arbiter, encoder and hash unit test

module tb_isl_misc;

  localparam ARB_N = 5;
  localparam PE_N = 8;
  localparam PE_WIDE_N = 32;
  localparam HASH_PA = 40;
  localparam LINE_W = HASH_PA - 6;

  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Round-robin arbiter
  reg  [ARB_N-1:0] arb_req;
  wire [ARB_N-1:0] arb_gnt;
  reg              arb_advance;

  isl_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (arb_req),
      .arb_gnt    (arb_gnt),
      .arb_advance(arb_advance)
  );

  // Priority encoders
  reg  [PE_N-1:0] pe_vec;
  wire            pe_any;
  wire [     2:0] pe_idx;
  wire [PE_N-1:0] pe_onehot;

  isl_prio_enc #(
      .N(PE_N)
  ) u_pe (
      .pe_vec   (pe_vec),
      .pe_any   (pe_any),
      .pe_idx   (pe_idx),
      .pe_onehot(pe_onehot)
  );

  reg  [PE_WIDE_N-1:0] pe_wide_vec;
  wire                 pe_wide_any;
  wire [          4:0] pe_wide_idx;
  wire [PE_WIDE_N-1:0] pe_wide_onehot;

  isl_prio_enc #(
      .N(PE_WIDE_N)
  ) u_pe_wide (
      .pe_vec   (pe_wide_vec),
      .pe_any   (pe_wide_any),
      .pe_idx   (pe_wide_idx),
      .pe_onehot(pe_wide_onehot)
  );

  // Slice hashes at one, two and four slices
  reg  [LINE_W-1:0] hash_line;
  wire [       0:0] hash_one;
  wire [       0:0] hash_two;
  wire [       1:0] hash_four;

  isl_slice_hash #(
      .P_SLICES(1),
      .P_PA    (HASH_PA)
  ) u_hash_one (
      .hash_line (hash_line),
      .hash_slice(hash_one)
  );

  isl_slice_hash #(
      .P_SLICES(2),
      .P_PA    (HASH_PA)
  ) u_hash_two (
      .hash_line (hash_line),
      .hash_slice(hash_two)
  );

  isl_slice_hash #(
      .P_SLICES(4),
      .P_PA    (HASH_PA)
  ) u_hash_four (
      .hash_line (hash_line),
      .hash_slice(hash_four)
  );

  int passed;
  int failed;
  int last_winner;
  int expect_idx;
  int grants[ARB_N];

  task automatic check(input bit ok, input string msg);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $error("%s", msg);
    end
  endtask

  // Lowest set bit, searched one index at a time
  function automatic int lowest(input bit [63:0] vec, input int n);
    for (int i = 0; i < n; i++) if (vec[i]) return i;
    return -1;
  endfunction

  // Next requester after the last winner, wrapping around
  function automatic int rr_expect(input bit [ARB_N-1:0] req, input int last);
    for (int k = 1; k <= ARB_N; k++) if (req[(last+k)%ARB_N]) return (last + k) % ARB_N;
    return -1;
  endfunction

  // Fold address bits into slice bits one by one
  function automatic int hash_expect(input bit [LINE_W-1:0] line, input int slice_bits);
    int h;
    h = 0;
    for (int i = 0; i < LINE_W; i++) if (line[i]) h = h ^ (1 << (i % slice_bits));
    return h;
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    arb_req = '0;
    arb_advance = 1'b0;
    pe_vec = '0;
    pe_wide_vec = '0;
    hash_line = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // Check every 8-bit vector
    for (int v = 0; v < 256; v++) begin
      pe_vec = v;
      #1;
      expect_idx = lowest(v, PE_N);
      check(pe_any == (v != 0), $sformatf("prio_enc %h: any %b", v, pe_any));
      if (v != 0) begin
        check(pe_idx == expect_idx && pe_onehot == (8'd1 << expect_idx), $sformatf(
              "prio_enc %h: index %0d onehot %h", v, pe_idx, pe_onehot));
      end
    end
    $display("tb_isl_misc: 8-bit encoder done, %0d passed, %0d failed", passed, failed);

    // Check random 32-bit vectors
    for (int n = 0; n < 2000; n++) begin
      pe_wide_vec = $urandom & $urandom;
      if (n % 7 == 0) pe_wide_vec = 32'h8000_0000 >> ($urandom % 32);
      #1;
      expect_idx = lowest(pe_wide_vec, PE_WIDE_N);
      check(pe_wide_any == (pe_wide_vec != 0), "wide prio_enc any");
      if (pe_wide_vec != 0)
        check(pe_wide_idx == expect_idx && pe_wide_onehot == (32'd1 << expect_idx), $sformatf(
              "wide prio_enc %h: index %0d", pe_wide_vec, pe_wide_idx));
    end
    $display("tb_isl_misc: 32-bit encoder done, %0d passed, %0d failed", passed, failed);

    // Check hashes of random lines
    for (int n = 0; n < 2000; n++) begin
      hash_line = {$urandom, $urandom};
      if (n < LINE_W) hash_line = {{(LINE_W - 1) {1'b0}}, 1'b1} << n;
      #1;
      check(hash_one == 0, "one-slice hash not zero");
      check(hash_two == hash_expect(hash_line, 1), $sformatf("two-slice hash of %h", hash_line));
      check(hash_four == hash_expect(hash_line, 2), $sformatf("four-slice hash of %h", hash_line));
    end
    $display("tb_isl_misc: slice hash done, %0d passed, %0d failed", passed, failed);

    // Check round-robin order against a pointer model
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    last_winner = ARB_N - 1;
    for (int n = 0; n < 5000; n++) begin
      @(negedge clk);
      arb_req = (n % 50 < 25) ? {ARB_N{1'b1}} : $urandom;
      arb_advance = ($urandom % 4) != 0;
      #1;
      expect_idx = rr_expect(arb_req, last_winner);
      if (arb_req == 0) check(arb_gnt == 0, "grant without request");
      else begin
        check(arb_gnt == (1 << expect_idx), $sformatf(
              "arbiter req %b after %0d: grant %b, expected %0d",
              arb_req,
              last_winner,
              arb_gnt,
              expect_idx
              ));
        if (arb_advance) begin
          last_winner = expect_idx;
          grants[expect_idx]++;
        end
      end
    end
    for (int i = 0; i < ARB_N; i++)
    check(grants[i] > 500, $sformatf("requester %0d won only %0d times", i, grants[i]));
    $display("tb_isl_misc: arbiter done, %0d passed, %0d failed", passed, failed);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isl_misc: FAIL");
    $display("tb_isl_misc: PASS");
    $finish;
  end

endmodule
