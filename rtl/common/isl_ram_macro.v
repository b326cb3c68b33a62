// Single-port macro select

module isl_ram_macro #(
    parameter MACRO = 0,
    parameter AW = 8,
    parameter DW = 256
) (
    input  wire          clk,
    input  wire          mac_ce,
    input  wire          mac_we,
    input  wire [AW-1:0] mac_addr,
    input  wire [DW-1:0] mac_wdata,
    output wire [DW-1:0] mac_rdata
);

  // Pick the macro by table index
  generate
    if (MACRO == 0) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (mac_ce),
          .we_in  (mac_we),
          .addr_in(mac_addr),
          .wd_in  (mac_wdata),
          .rd_out (mac_rdata)
      );
    end else if (MACRO == 1) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (mac_ce),
          .we_in  (mac_we),
          .addr_in(mac_addr),
          .wd_in  (mac_wdata),
          .rd_out (mac_rdata)
      );
    end else if (MACRO == 2) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (mac_ce),
          .we_in  (mac_we),
          .addr_in(mac_addr),
          .wd_in  (mac_wdata),
          .rd_out (mac_rdata)
      );
    end else if (MACRO == 3) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (mac_ce),
          .we_in  (mac_we),
          .addr_in(mac_addr),
          .wd_in  (mac_wdata),
          .rd_out (mac_rdata)
      );
    end else begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (mac_ce),
          .we_in  (mac_we),
          .addr_in(mac_addr),
          .wd_in  (mac_wdata),
          .rd_out (mac_rdata)
      );
    end
  endgenerate

endmodule
