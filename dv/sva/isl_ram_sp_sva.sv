// Single-port RAM checker

module isl_ram_sp_sva #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input wire                                         clk,
    input wire                                         ram_en,
    input wire                                         ram_we,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ram_addr
);

  // Check access controls
  a_known_enable :
  assert property (@(posedge clk) !$isunknown(ram_en))
  else $error("isl_ram_sp: unknown enable");

  a_known_access :
  assert property (@(posedge clk) ram_en |-> !$isunknown({ram_we, ram_addr}))
  else $error("isl_ram_sp: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) ram_en |-> ram_addr < DEPTH)
  else $error("isl_ram_sp: address out of range");

endmodule

bind isl_ram_sp isl_ram_sp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_isl_ram_sp_sva (
    .clk     (clk),
    .ram_en  (ram_en),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);
