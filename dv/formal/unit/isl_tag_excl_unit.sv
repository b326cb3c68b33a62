// Tag pipeline single-writer proof

module isl_tag_excl_unit (
    clk,
    rst_n,
    tp_rd_tag_p2,
    tp_valid_p5,
    tp_tag_we_p5,
    tp_tag_set_p5
);

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;

  `include "isl_defs.vh"
  `include "isl_params.vh"
  `include "isl_tag_fields.vh"

  input clk;
  input rst_n;
  input [TAG_SET_W-1:0] tp_rd_tag_p2;
  input tp_valid_p5;
  input tp_tag_we_p5;
  input [TAG_SET_W-1:0] tp_tag_set_p5;

  integer w;

  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // A valid exclusive way has one presence bit at most
  reg read_ok;
  reg write_ok;
  reg [P_CORES-1:0] pres;

  always @* begin
    read_ok  = 1'b1;
    write_ok = 1'b1;
    for (w = 0; w < P_WAYS; w = w + 1) begin
      pres = tp_rd_tag_p2[w*WAY_CELL_W+WAY_PRES+:P_CORES];
      if (tp_rd_tag_p2[w*WAY_CELL_W+WAY_VALID] && tp_rd_tag_p2[w*WAY_CELL_W+WAY_EXCL] &&
          ((pres & (pres - 1'b1)) != {P_CORES{1'b0}}))
        read_ok = 1'b0;
      pres = tp_tag_set_p5[w*WAY_CELL_W+WAY_PRES+:P_CORES];
      if (tp_tag_set_p5[w*WAY_CELL_W+WAY_VALID] && tp_tag_set_p5[w*WAY_CELL_W+WAY_EXCL] &&
          ((pres & (pres - 1'b1)) != {P_CORES{1'b0}}))
        write_ok = 1'b0;
    end
  end

  // The array returns only words the pipeline wrote, so a read keeps what every write kept
  always @* begin
    if (rst_n) begin
      assume (read_ok);
      if (tp_valid_p5 && tp_tag_we_p5) assert (write_ok);
    end
  end

endmodule
