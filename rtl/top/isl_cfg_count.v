// Saturating event counter

module isl_cfg_count (
    clk,
    rst_n,
    cf_clear,
    cf_delta,
    cf_count
);

  parameter COUNT_W = 32;
  parameter DELTA_W = 4;

  input wire clk;
  input wire rst_n;
  input wire cf_clear;
  input wire [DELTA_W-1:0] cf_delta;
  output reg [COUNT_W-1:0] cf_count;

  // The events add into the low byte alone, and its carry selects the upper part or its
  // increment, which is formed from the register in parallel. This keeps the long carry chain
  // off the event inputs. The clear selects last, so the APB decode stays off the chain too.
  localparam LOW_W = (DELTA_W > 8) ? DELTA_W : 8;
  localparam HIGH_W = COUNT_W - LOW_W;

  wire [HIGH_W-1:0] cf_high = cf_count[COUNT_W-1:LOW_W];
  wire [LOW_W:0] cf_low = {1'b0, cf_count[LOW_W-1:0]} + {{(LOW_W + 1 - DELTA_W) {1'b0}}, cf_delta};
  reg [COUNT_W-1:0] cf_next;

  // Clear ahead of the events, or add and saturate
  always @* begin
    if (cf_clear) begin
      cf_next = {{(COUNT_W - DELTA_W) {1'b0}}, cf_delta};
    end else if (!cf_low[LOW_W]) begin
      cf_next = {cf_high, cf_low[LOW_W-1:0]};
    end else if (&cf_high) begin
      cf_next = {COUNT_W{1'b1}};
    end else begin
      cf_next = {cf_high + 1'b1, cf_low[LOW_W-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cf_count <= {COUNT_W{1'b0}};
    else cf_count <= cf_next;
  end

endmodule
