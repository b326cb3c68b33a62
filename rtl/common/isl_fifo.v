// Flop FIFO

module isl_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       fifo_push,
    input  wire [          WIDTH-1:0] fifo_push_data,
    input  wire                       fifo_pop,
    output wire [          WIDTH-1:0] fifo_pop_data,
    output wire                       fifo_full,
    output wire                       fifo_empty,
    output reg  [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INT = DEPTH - 1;
  localparam [31:0] DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_INT[COUNT_W-1:0];

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;

  wire fifo_do_push = fifo_push && (!fifo_full || fifo_pop);
  wire fifo_do_pop = fifo_pop && !fifo_empty;

  assign fifo_full = (fifo_count == COUNT_FULL);
  assign fifo_empty = (fifo_count == {COUNT_W{1'b0}});
  assign fifo_pop_data = fifo_mem[fifo_rd_ptr];

  // Store entry
  always @(posedge clk) begin
    if (fifo_do_push) fifo_mem[fifo_wr_ptr] <= fifo_push_data;
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + PTR_ONE;
      end
      if (fifo_do_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + PTR_ONE;
      end
      if (fifo_do_push && !fifo_do_pop) begin
        fifo_count <= fifo_count + COUNT_ONE;
      end else if (fifo_do_pop && !fifo_do_push) begin
        fifo_count <= fifo_count - COUNT_ONE;
      end
    end
  end

endmodule
