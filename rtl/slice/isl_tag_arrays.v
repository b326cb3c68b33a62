// Tag and replacement arrays

module isl_tag_arrays (
    clk,
    rst_n,
    ta_rd_valid_p1,
    ta_rd_set_p1,
    ta_rd_tag_p2,
    ta_rd_repl_p2,
    ta_wr_tag_p5,
    ta_wr_repl_p5,
    ta_wr_set_p5,
    ta_wr_tag_word_p5,
    ta_wr_repl_word_p5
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
  input ta_rd_valid_p1;
  input [SET_W-1:0] ta_rd_set_p1;
  output [TAG_SET_W-1:0] ta_rd_tag_p2;
  output [REPL_CELL_W-1:0] ta_rd_repl_p2;
  input ta_wr_tag_p5;
  input ta_wr_repl_p5;
  input [SET_W-1:0] ta_wr_set_p5;
  input [TAG_SET_W-1:0] ta_wr_tag_word_p5;
  input [REPL_CELL_W-1:0] ta_wr_repl_word_p5;

  wire [BANK_W-1:0] ta_rd_bank_p1;
  wire [BANK_W-1:0] ta_wr_bank_p5;
  wire [BANK_SET_W-1:0] ta_rd_row_p1;
  wire [BANK_SET_W-1:0] ta_wr_row_p5;
  reg [BANK_W-1:0] ta_rd_bank_p2;
  wire [BANKS*TAG_SET_W-1:0] ta_bank_tag_p2;
  wire [BANKS*REPL_CELL_W-1:0] ta_bank_repl_p2;

  // Split set into bank and row
  assign ta_rd_bank_p1 = ta_rd_set_p1[BANK_W-1:0];
  assign ta_wr_bank_p5 = ta_wr_set_p5[BANK_W-1:0];
  generate
    if (SET_W > BANK_W) begin : g_rows
      assign ta_rd_row_p1 = ta_rd_set_p1[SET_W-1:BANK_W];
      assign ta_wr_row_p5 = ta_wr_set_p5[SET_W-1:BANK_W];
    end else begin : g_one_row
      assign ta_rd_row_p1 = {BANK_SET_W{1'b0}};
      assign ta_wr_row_p5 = {BANK_SET_W{1'b0}};
    end
  endgenerate

  // Remember read bank for output select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_rd_bank_p2 <= {BANK_W{1'b0}};
    end else if (ta_rd_valid_p1) begin
      ta_rd_bank_p2 <= ta_rd_bank_p1;
    end
  end

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_rd = ta_rd_valid_p1 && (ta_rd_bank_p1 == b);
      wire bank_wr_tag = ta_wr_tag_p5 && (ta_wr_bank_p5 == b);
      wire bank_wr_repl = ta_wr_repl_p5 && (ta_wr_bank_p5 == b);

      // Store tag and state words of all ways
      isl_ram_sp #(
          .DEPTH(BANK_SETS),
          .WIDTH(TAG_SET_W)
      ) u_tag_ram (
          .clk(clk),
          .ram_en(bank_rd || bank_wr_tag),
          .ram_we(bank_wr_tag),
          .ram_addr(bank_wr_tag ? ta_wr_row_p5 : ta_rd_row_p1),
          .ram_wdata(ta_wr_tag_word_p5),
          .ram_rdata(ta_bank_tag_p2[b*TAG_SET_W+:TAG_SET_W])
      );

      // Store replacement word
      isl_ram_sp #(
          .DEPTH(BANK_SETS),
          .WIDTH(REPL_CELL_W)
      ) u_repl_ram (
          .clk(clk),
          .ram_en(bank_rd || bank_wr_repl),
          .ram_we(bank_wr_repl),
          .ram_addr(bank_wr_repl ? ta_wr_row_p5 : ta_rd_row_p1),
          .ram_wdata(ta_wr_repl_word_p5),
          .ram_rdata(ta_bank_repl_p2[b*REPL_CELL_W+:REPL_CELL_W])
      );
    end
  endgenerate

  // Select read bank
  assign ta_rd_tag_p2  = ta_bank_tag_p2[ta_rd_bank_p2*TAG_SET_W+:TAG_SET_W];
  assign ta_rd_repl_p2 = ta_bank_repl_p2[ta_rd_bank_p2*REPL_CELL_W+:REPL_CELL_W];

endmodule
