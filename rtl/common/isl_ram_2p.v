// Two-port RAM wrapper

module isl_ram_2p #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                                         clk,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                            WIDTH-1:0] rd_data
);

`ifdef ISL_MACROS

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] ADDR_END = DEPTH_INT[ADDR_W:0];

  // List the macros
  function integer macro_depth;
    input integer macro;
    case (macro)
      0: macro_depth = 128;
      1: macro_depth = 64;
      default: macro_depth = 32;
    endcase
  endfunction

  function integer macro_width;
    input integer macro;
    case (macro)
      0: macro_width = 64;
      1: macro_width = 64;
      default: macro_width = 46;
    endcase
  endfunction

  // Each macro is charged 1024 bits of periphery, so a few large macros win over many small ones.
  function integer macro_pick;
    input integer depth;
    input integer width;
    integer macro;
    integer count;
    integer cost;
    integer best_cost;
    begin
      macro_pick = 0;
      best_cost  = 0;
      for (macro = 0; macro < 3; macro = macro + 1) begin
        count = ((depth + macro_depth(macro) - 1) / macro_depth(macro)) *
            ((width + macro_width(macro) - 1) / macro_width(macro));
        cost = count * (macro_depth(macro) * macro_width(macro) + 1024);
        if (macro == 0 || cost < best_cost) begin
          macro_pick = macro;
          best_cost  = cost;
        end
      end
    end
  endfunction

  localparam USE_MACROS = (DEPTH * WIDTH > 4096);
  localparam MACRO = macro_pick(DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam TILE_W = COLS * MACRO_WIDTH;
  localparam WIDE_W = (ROWS > 1) ? MACRO_AW + ROW_W : MACRO_AW;

  genvar row;
  genvar col;

  generate
    if (USE_MACROS) begin : g_macros
      reg  [     WIDE_W-1:0] wr_addr_wide;
      reg  [     WIDE_W-1:0] rd_addr_wide;
      reg  [     TILE_W-1:0] wr_tile_data;
      wire [ROWS*TILE_W-1:0] rd_tile_data;
      wire [      ROW_W-1:0] wr_row;
      wire [      ROW_W-1:0] rd_row;
      reg  [      ROW_W-1:0] rd_row_d1;

      // Split addresses into row and macro word
      always @* begin
        wr_addr_wide = {WIDE_W{1'b0}};
        wr_addr_wide[ADDR_W-1:0] = wr_addr;
        rd_addr_wide = {WIDE_W{1'b0}};
        rd_addr_wide[ADDR_W-1:0] = rd_addr;
        wr_tile_data = {TILE_W{1'b0}};
        wr_tile_data[WIDTH-1:0] = wr_data;
      end

      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr_wide[MACRO_AW+:ROW_W];
        assign rd_row = rd_addr_wide[MACRO_AW+:ROW_W];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      // Remember the row being read
      always @(posedge clk) begin
        if (rd_en) rd_row_d1 <= rd_row;
      end

      // Tile macros
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          isl_ram_rf #(
              .MACRO(MACRO),
              .AW   (MACRO_AW),
              .DW   (MACRO_WIDTH)
          ) u_macro (
              .clk      (clk),
              .mac_we   (wr_en && (wr_row == row)),
              .mac_waddr(wr_addr_wide[MACRO_AW-1:0]),
              .mac_wdata(wr_tile_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .mac_re   (rd_en && (rd_row == row)),
              .mac_raddr(rd_addr_wide[MACRO_AW-1:0]),
              .mac_rdata(rd_tile_data[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Select the row that was read
      // A row number past the last row selects zeros, so that simulation and netlist agree
      // where the row count is not a power of two.
      /* verilator lint_off UNUSEDSIGNAL */
      // Columns past WIDTH pad the last macro and are never read.
      reg [TILE_W-1:0] rd_row_data;
      /* verilator lint_on UNUSEDSIGNAL */
      integer rd_pick;

      always @* begin
        rd_row_data = {TILE_W{1'b0}};
        for (rd_pick = 0; rd_pick < ROWS; rd_pick = rd_pick + 1) begin
          if (rd_row_d1 == rd_pick[ROW_W-1:0]) rd_row_data = rd_tile_data[rd_pick*TILE_W+:TILE_W];
        end
      end

      assign rd_data = rd_row_data[WIDTH-1:0];
    end else begin : g_flops
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write and read, old data on a collision
      // A read past the last entry gives zeros, so that simulation and netlist agree where the
      // depth is not a power of two.
      always @(posedge clk) begin
        if (wr_en) ram_mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_q <= ({1'b0, rd_addr} < ADDR_END) ? ram_mem[rd_addr] : {WIDTH{1'b0}};
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

`else

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] ADDR_END = DEPTH_INT[ADDR_W:0];

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // Write and read, old data on a collision
  // A read past the last entry gives zeros, so that simulation and netlist agree where the
  // depth is not a power of two.
  always @(posedge clk) begin
    if (wr_en) ram_mem[wr_addr] <= wr_data;
    if (rd_en) rd_data_q <= ({1'b0, rd_addr} < ADDR_END) ? ram_mem[rd_addr] : {WIDTH{1'b0}};
  end

  assign rd_data = rd_data_q;

`endif

endmodule
