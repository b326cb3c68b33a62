// Single-port RAM wrapper

module isl_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         ram_en,
    input  wire                                         ram_we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ram_addr,
    input  wire [                            WIDTH-1:0] ram_wdata,
    output wire [                            WIDTH-1:0] ram_rdata
);

`ifdef ISL_MACROS

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] ADDR_END = DEPTH_INT[ADDR_W:0];

  // List the macros
  function integer macro_depth;
    input integer macro;
    case (macro)
      0: macro_depth = 256;
      1: macro_depth = 64;
      2: macro_depth = 2048;
      3: macro_depth = 256;
      default: macro_depth = 128;
    endcase
  endfunction

  function integer macro_width;
    input integer macro;
    case (macro)
      0: macro_width = 256;
      1: macro_width = 256;
      2: macro_width = 39;
      3: macro_width = 32;
      default: macro_width = 64;
    endcase
  endfunction

  // Each macro is charged 2048 bits of periphery, so a few large macros win over many small ones.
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
      for (macro = 0; macro < 5; macro = macro + 1) begin
        count = ((depth + macro_depth(macro) - 1) / macro_depth(macro)) *
            ((width + macro_width(macro) - 1) / macro_width(macro));
        cost = count * (macro_depth(macro) * macro_width(macro) + 2048);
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
      reg  [     WIDE_W-1:0] ram_addr_wide;
      wire [ROWS*TILE_W-1:0] ram_tile_rdata;
      reg  [     TILE_W-1:0] ram_tile_wdata;
      wire [      ROW_W-1:0] ram_row;
      reg  [      ROW_W-1:0] ram_row_d1;

      // Split address into row and macro word
      always @* begin
        ram_addr_wide = {WIDE_W{1'b0}};
        ram_addr_wide[ADDR_W-1:0] = ram_addr;
        ram_tile_wdata = {TILE_W{1'b0}};
        ram_tile_wdata[WIDTH-1:0] = ram_wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign ram_row = ram_addr_wide[MACRO_AW+:ROW_W];
      end else begin : g_one_row
        assign ram_row = 1'b0;
      end

      // Remember the row being read
      always @(posedge clk) begin
        if (ram_en && !ram_we) ram_row_d1 <= ram_row;
      end

      // Tile macros
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          isl_ram_macro #(
              .MACRO(MACRO),
              .AW   (MACRO_AW),
              .DW   (MACRO_WIDTH)
          ) u_macro (
              .clk      (clk),
              .mac_ce   (ram_en && (ram_row == row)),
              .mac_we   (ram_we),
              .mac_addr (ram_addr_wide[MACRO_AW-1:0]),
              .mac_wdata(ram_tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .mac_rdata(ram_tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Select the row that was read
      // A row number past the last row selects zeros, so that simulation and netlist agree
      // where the row count is not a power of two.
      /* verilator lint_off UNUSEDSIGNAL */
      // Columns past WIDTH pad the last macro and are never read.
      reg [TILE_W-1:0] ram_row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      integer ram_pick;

      always @* begin
        ram_row_rdata = {TILE_W{1'b0}};
        for (ram_pick = 0; ram_pick < ROWS; ram_pick = ram_pick + 1) begin
          if (ram_row_d1 == ram_pick[ROW_W-1:0]) begin
            ram_row_rdata = ram_tile_rdata[ram_pick*TILE_W+:TILE_W];
          end
        end
      end

      assign ram_rdata = ram_row_rdata[WIDTH-1:0];
    end else begin : g_flops
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      // Access array
      // A read past the last entry gives zeros, so that simulation and netlist agree where the
      // depth is not a power of two.
      always @(posedge clk) begin
        if (ram_en && ram_we) ram_mem[ram_addr] <= ram_wdata;
        if (ram_en && !ram_we) begin
          ram_rdata_q <= ({1'b0, ram_addr} < ADDR_END) ? ram_mem[ram_addr] : {WIDTH{1'b0}};
        end
      end

      assign ram_rdata = ram_rdata_q;
    end
  endgenerate

`else

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] ADDR_END = DEPTH_INT[ADDR_W:0];

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  // Access array
  // A read past the last entry gives zeros, so that simulation and netlist agree where the
  // depth is not a power of two.
  always @(posedge clk) begin
    if (ram_en && ram_we) ram_mem[ram_addr] <= ram_wdata;
    if (ram_en && !ram_we) begin
      ram_rdata_q <= ({1'b0, ram_addr} < ADDR_END) ? ram_mem[ram_addr] : {WIDTH{1'b0}};
    end
  end

  assign ram_rdata = ram_rdata_q;

`endif

endmodule
