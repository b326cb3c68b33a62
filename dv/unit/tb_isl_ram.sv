// RAM wrapper unit test

module tb_isl_ram;

  reg clk;
  wire [4:0] done;
  integer passed[0:4];
  integer failed[0:4];
  integer total_passed;
  integer total_failed;
  integer n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Shapes that exercise depth and width tiling
  isl_ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_sp_single (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  isl_ram_sp_check #(
      .DEPTH(1024),
      .WIDTH(578)
  ) u_sp_data (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  isl_ram_sp_check #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_sp_odd (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  isl_ram_2p_check #(
      .DEPTH(40),
      .WIDTH(200)
  ) u_2p_wide (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  isl_ram_2p_check #(
      .DEPTH(256),
      .WIDTH(46)
  ) u_2p_deep (
      .clk   (clk),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  initial begin
`ifdef ISL_MACROS
    $display("tb_isl_ram: macro tiling");
`else
    $display("tb_isl_ram: behavioural arrays");
`endif
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (n = 0; n < 5; n = n + 1) begin
      total_passed = total_passed + passed[n];
      total_failed = total_failed + failed[n];
    end
    if (total_passed < 5000) begin
      total_failed = total_failed + 1;
      $error("too few reads checked");
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_isl_ram: FAIL");
    $display("tb_isl_ram: PASS");
    $finish;
  end

endmodule
