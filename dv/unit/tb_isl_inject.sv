// RAM probe unit test

module tb_isl_inject;
  import isl_tb_inject_pkg::*;

  localparam int SP_DEPTH = 64;
  localparam int SP_WIDTH = 40;
  localparam int SP_WIDE = 578;
  localparam int TP_DEPTH = 32;
  localparam int TP_WIDTH = 46;

  logic clk;
  logic sp_en;
  logic sp_we;
  logic [5:0] sp_addr;
  logic [SP_WIDE-1:0] sp_wdata[3];
  logic [SP_WIDE-1:0] sp_rdata[3];
  logic tp_wr_en;
  logic [4:0] tp_wr_addr;
  logic [TP_WIDTH-1:0] tp_wr_data[2];
  logic tp_rd_en;
  logic [4:0] tp_rd_addr;
  logic [TP_WIDTH-1:0] tp_rd_data[2];
  int unsigned passed;
  int unsigned failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Two RAMs of one shape, so that a probe that reaches the wrong instance shows
  isl_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp_a (
      .clk      (clk),
      .ram_en   (sp_en),
      .ram_we   (sp_we),
      .ram_addr (sp_addr),
      .ram_wdata(sp_wdata[0][SP_WIDTH-1:0]),
      .ram_rdata(sp_rdata[0][SP_WIDTH-1:0])
  );

  isl_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp_b (
      .clk      (clk),
      .ram_en   (sp_en),
      .ram_we   (sp_we),
      .ram_addr (sp_addr),
      .ram_wdata(sp_wdata[1][SP_WIDTH-1:0]),
      .ram_rdata(sp_rdata[1][SP_WIDTH-1:0])
  );

  isl_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDE)
  ) u_sp_wide (
      .clk      (clk),
      .ram_en   (sp_en),
      .ram_we   (sp_we),
      .ram_addr (sp_addr),
      .ram_wdata(sp_wdata[2]),
      .ram_rdata(sp_rdata[2])
  );

  isl_ram_2p #(
      .DEPTH(TP_DEPTH),
      .WIDTH(TP_WIDTH)
  ) u_tp_a (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data[0]),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data[0])
  );

  isl_ram_2p #(
      .DEPTH(TP_DEPTH),
      .WIDTH(TP_WIDTH)
  ) u_tp_b (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data[1]),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data[1])
  );

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      $display("ERROR %s", msg);
    end
  endtask

  function automatic isl_ram_probe probe_of(string inst);
    isl_ram_probe found[$];
    string words[$];
    words.push_back({inst, "."});
    find_probes(words, found);
    return (found.size() == 1) ? found[0] : null;
  endfunction

  // Contents written through the port of each RAM, different in every instance
  function automatic logic [SP_WIDE-1:0] sp_value(int ram, int addr);
    logic [SP_WIDE-1:0] v;
    for (int k = 0; k < SP_WIDE; k += 32)
    v[k+:32] = 32'h9E37_79B9 * (ram * 4096 + addr * 64 + k + 1);
    return (ram == 2) ? v : {{(SP_WIDE - SP_WIDTH) {1'b0}}, v[SP_WIDTH-1:0]};
  endfunction

  function automatic logic [TP_WIDTH-1:0] tp_value(int ram, int addr);
    return TP_WIDTH'(64'hC2B2_AE3D_27D4_EB4F * (ram * 4096 + addr + 1));
  endfunction

  initial begin
    isl_ram_probe sp[3];
    isl_ram_probe tp[2];
    string sp_names[3];
    string tp_names[2];
    sp_names = '{"u_sp_a", "u_sp_b", "u_sp_wide"};
    tp_names = '{"u_tp_a", "u_tp_b"};
    passed = 0;
    failed = 0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    tp_wr_en = 1'b0;
    tp_wr_addr = '0;
    tp_rd_en = 1'b0;
    tp_rd_addr = '0;
    foreach (sp_wdata[i]) sp_wdata[i] = '0;
    foreach (tp_wr_data[i]) tp_wr_data[i] = '0;
    @(negedge clk);

    // Find one probe per RAM
    $display("%0d RAM probes registered", ram_probes.size());
    check(ram_probes.size() == 5, $sformatf("%0d RAM probes, expected 5", ram_probes.size()));
    foreach (sp[i]) begin
      sp[i] = probe_of(sp_names[i]);
      check(sp[i] != null, $sformatf("no single probe for %s", sp_names[i]));
    end
    foreach (tp[i]) begin
      tp[i] = probe_of(tp_names[i]);
      check(tp[i] != null, $sformatf("no single probe for %s", tp_names[i]));
    end
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    check(sp[2].width == SP_WIDE && sp[2].depth == SP_DEPTH && tp[0].width == TP_WIDTH,
          "probe sizes do not match their RAMs");

    // Write every word through the ports
    $display("writing %0d words through the ports", 3 * SP_DEPTH + 2 * TP_DEPTH);
    for (int a = 0; a < SP_DEPTH; a++) begin
      sp_en   = 1'b1;
      sp_we   = 1'b1;
      sp_addr = 6'(a);
      foreach (sp_wdata[i]) sp_wdata[i] = sp_value(i, a);
      tp_wr_en   = (a < TP_DEPTH);
      tp_wr_addr = 5'(a);
      foreach (tp_wr_data[i]) tp_wr_data[i] = tp_value(i, a);
      @(negedge clk);
    end
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_wr_en = 1'b0;
    @(negedge clk);

    // Each probe sees its own RAM
    $display("reading every word through the probes");
    for (int a = 0; a < SP_DEPTH; a++)
    foreach (sp[i])
    check(sp[i].peek(a) == ram_word_t'(sp_value(i, a)), $sformatf(
          "%s word %0d reads %h through its probe", sp_names[i], a, sp[i].peek(a)));
    for (int a = 0; a < TP_DEPTH; a++)
    foreach (tp[i])
    check(tp[i].peek(a) == ram_word_t'(tp_value(i, a)), $sformatf(
          "%s word %0d reads %h through its probe", tp_names[i], a, tp[i].peek(a)));

    // Flip two bits of one word in one step, poke another, then read through the ports
    $display("flipping bits and poking words through the probes");
    foreach (sp[i]) begin
      sp[i].flip(5, i);
      sp[i].flip(5, SP_WIDTH - 1);
      sp[i].poke(9, ram_word_t'(sp_value(i, 40)));
    end
    foreach (tp[i]) begin
      tp[i].flip(3, i + 2);
      tp[i].flip(3, TP_WIDTH - 2);
      tp[i].poke(7, ram_word_t'(tp_value(i, 20)));
    end
    @(negedge clk);
    foreach (sp_names[i]) begin
      logic [SP_WIDE-1:0] want;
      logic [SP_WIDE-1:0] mask;
      mask = (i == 2) ? '1 : {{(SP_WIDE - SP_WIDTH) {1'b0}}, {SP_WIDTH{1'b1}}};
      want = sp_value(i, 5);
      want[i] = ~want[i];
      want[SP_WIDTH-1] = ~want[SP_WIDTH-1];
      sp_en = 1'b1;
      sp_addr = 6'd5;
      @(negedge clk);
      check((sp_rdata[i] & mask) == want, $sformatf(
            "%s word 5 reads %h after two flips, expected %h", sp_names[i], sp_rdata[i], want));
      sp_addr = 6'd9;
      @(negedge clk);
      check((sp_rdata[i] & mask) == sp_value(i, 40), $sformatf(
            "%s word 9 reads %h after a poke", sp_names[i], sp_rdata[i]));
    end
    sp_en = 1'b0;
    foreach (tp_names[i]) begin
      logic [TP_WIDTH-1:0] want;
      want = tp_value(i, 3);
      want[i+2] = ~want[i+2];
      want[TP_WIDTH-2] = ~want[TP_WIDTH-2];
      tp_rd_en = 1'b1;
      tp_rd_addr = 5'd3;
      @(negedge clk);
      check(tp_rd_data[i] == want, $sformatf(
            "%s word 3 reads %h after two flips, expected %h", tp_names[i], tp_rd_data[i], want));
      tp_rd_addr = 5'd7;
      @(negedge clk);
      check(tp_rd_data[i] == tp_value(i, 20), $sformatf(
            "%s word 7 reads %h after a poke", tp_names[i], tp_rd_data[i]));
    end
    tp_rd_en = 1'b0;

    // A write through the port after a poke is seen by the probe
    sp_en = 1'b1;
    sp_we = 1'b1;
    sp_addr = 6'd9;
    foreach (sp_wdata[i]) sp_wdata[i] = sp_value(i, 63);
    @(negedge clk);
    sp_en = 1'b0;
    sp_we = 1'b0;
    foreach (sp[i])
    check(sp[i].peek(9) == ram_word_t'(sp_value(i, 63)), $sformatf(
          "%s word 9 reads %h through its probe after a port write", sp_names[i], sp[i].peek(9)));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
