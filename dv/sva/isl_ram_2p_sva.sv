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

  // Check access controls
  a_known_enables :
  assert property (@(posedge clk) !$isunknown({wr_en, rd_en}))
  else $error("isl_ram_2p: unknown enable");

  a_known_write :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && wr_addr < DEPTH)
  else $error("isl_ram_2p: bad write address");

  a_known_read :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && rd_addr < DEPTH)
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
