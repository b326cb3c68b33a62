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

`ifdef ISL_MACROS
  // Square shape, built for its macro choice alone
  wire [255:0] square_rdata;

  isl_ram_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_square (
      .clk      (clk),
      .ram_en   (1'b0),
      .ram_we   (1'b0),
      .ram_addr (8'd0),
      .ram_wdata(256'd0),
      .ram_rdata(square_rdata)
  );

  // Cheapest macro for a shape, counting each macro's bits and 2048 bits of periphery
  function automatic integer cheapest(input integer depth, input integer width);
    integer sizes[5][2];
    integer rows;
    integer cols;
    integer cost;
    integer best;
    sizes = '{'{256, 256}, '{64, 256}, '{2048, 39}, '{256, 32}, '{128, 64}};
    cheapest = 0;
    best = 0;
    for (int m = 0; m < 5; m++) begin
      rows = 0;
      while (rows * sizes[m][0] < depth) rows++;
      cols = 0;
      while (cols * sizes[m][1] < width) cols++;
      cost = rows * cols * (sizes[m][0] * sizes[m][1] + 2048);
      if ((m == 0) || (cost < best)) begin
        cheapest = m;
        best = cost;
      end
    end
  endfunction

  task automatic check_pick(input integer picked, input integer depth, input integer width);
    if (picked != cheapest(depth, width)) begin
      total_failed = total_failed + 1;
      $error("%0dx%0d: macro %0d picked, cheapest is %0d", depth, width, picked,
             cheapest(depth, width));
    end else begin
      total_passed = total_passed + 1;
    end
  endtask
`endif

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
`ifdef ISL_MACROS
    check_pick(u_sp_square.MACRO, 256, 256);
    check_pick(u_sp_single.dut.MACRO, 2048, 39);
    check_pick(u_sp_data.dut.MACRO, 1024, 578);
    check_pick(u_sp_odd.dut.MACRO, 300, 100);
`endif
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
