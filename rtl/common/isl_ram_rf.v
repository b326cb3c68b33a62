// Two-port macro select

module isl_ram_rf #(
    parameter MACRO = 0,
    parameter AW = 7,
    parameter DW = 64
) (
    input  wire          clk,
    input  wire          mac_we,
    input  wire [AW-1:0] mac_waddr,
    input  wire [DW-1:0] mac_wdata,
    input  wire          mac_re,
    input  wire [AW-1:0] mac_raddr,
    output wire [DW-1:0] mac_rdata
);

  // Pick the macro by table index
  generate
    if (MACRO == 0) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (mac_we),
          .waddr_in (mac_waddr),
          .wdata_in (mac_wdata),
          .wmask_in ({DW{1'b1}}),
          .ren_in   (mac_re),
          .raddr_in (mac_raddr),
          .rdata_out(mac_rdata)
      );
    end else if (MACRO == 1) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (mac_we),
          .waddr_in (mac_waddr),
          .wdata_in (mac_wdata),
          .wmask_in ({DW{1'b1}}),
          .ren_in   (mac_re),
          .raddr_in (mac_raddr),
          .rdata_out(mac_rdata)
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (mac_we),
          .waddr_in (mac_waddr),
          .wdata_in (mac_wdata),
          .wmask_in ({DW{1'b1}}),
          .ren_in   (mac_re),
          .raddr_in (mac_raddr),
          .rdata_out(mac_rdata)
      );
    end
  endgenerate

endmodule
