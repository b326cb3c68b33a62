// Two-port RAM checker

module isl_ram_2p_sva #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input wire                                         clk,
    input wire                                         wr_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input wire                                         rd_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr
);

  // Skip the first sampled edge
  // Flops whose reset was already low at power-up take it only at the first clock edge in
  // simulation, so the enables before that edge are not the design's.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Check access controls
  a_known_enables :
  assert property (@(posedge clk) started |-> !$isunknown({wr_en, rd_en}))
  else $error("isl_ram_2p: unknown enable");

  a_known_write :
  assert property (@(posedge clk) started && wr_en |-> !$isunknown(wr_addr) && wr_addr < DEPTH)
  else $error("isl_ram_2p: bad write address");

  a_known_read :
  assert property (@(posedge clk) started && rd_en |-> !$isunknown(rd_addr) && rd_addr < DEPTH)
  else $error("isl_ram_2p: bad read address");

endmodule

bind isl_ram_2p isl_ram_2p_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_isl_ram_2p_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
