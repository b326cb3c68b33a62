// Front-end input queue

module isl_fe_queue (
    clk,
    rst_n,
    q_in_valid,
    q_in_ready,
    q_in_data,
    q_head_valid,
    q_head,
    q_pop,
    q_next,
    q_next_valid,
    q_take_next,
    q_full,
    q_fifo_empty,
    q_bypass
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter RESET_HEAD = 1;

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INT = DEPTH - 1;
  localparam [COUNT_W-1:0] LAST = LAST_INT[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Arrivals
  input wire q_in_valid;
  output wire q_in_ready;
  input wire [WIDTH-1:0] q_in_data;

  // Head register and the entry behind it
  output reg q_head_valid;
  output reg [WIDTH-1:0] q_head;
  input wire q_pop;
  output wire [WIDTH-1:0] q_next;
  output wire q_next_valid;
  input wire q_take_next;

  // State for the checkers
  output wire q_full;
  output wire q_fifo_empty;
  output wire q_bypass;

  reg q_open;
  wire [COUNT_W-1:0] q_count;
  wire q_push;
  wire q_load;
  wire q_fifo_push;
  wire q_fifo_pop;
  wire q_full_next;

  assign q_in_ready = q_open;
  assign q_push = q_in_valid && q_open;
  assign q_next_valid = !q_fifo_empty;

  // Hold the queue head in a register
  // The arbiter and the line compares then start from flops instead of the
  // queue read multiplexer. An arrival that finds the queue empty goes
  // straight into the head register, so the register adds no latency.
  assign q_bypass = q_push && q_fifo_empty && (!q_head_valid || q_pop);
  assign q_load = !q_fifo_empty && (!q_head_valid || q_pop);
  assign q_fifo_push = q_push && !q_bypass;
  assign q_fifo_pop = q_load || q_take_next;

  isl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (q_fifo_push),
      .fifo_push_data(q_in_data),
      .fifo_pop      (q_fifo_pop),
      .fifo_pop_data (q_next),
      .fifo_full     (q_full),
      .fifo_empty    (q_fifo_empty),
      .fifo_count    (q_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_head_valid <= 1'b0;
    end else if (q_load || q_bypass) begin
      q_head_valid <= 1'b1;
    end else if (q_pop) begin
      q_head_valid <= 1'b0;
    end
  end

  generate
    if (RESET_HEAD != 0) begin : g_reset_head
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) q_head <= {WIDTH{1'b0}};
        else if (q_load) q_head <= q_next;
        else if (q_bypass) q_head <= q_in_data;
      end
    end else begin : g_data_head
      // Keep a wide payload out of reset
      always @(posedge clk) begin
        if (q_load) q_head <= q_next;
        else if (q_bypass) q_head <= q_in_data;
      end
    end
  endgenerate

  // Predict a full queue for the next cycle
  // The ready comes straight from a flop rather than from the alive flag,
  // whose fan-out is too slow for the port budget. The prediction follows
  // the queue's own push and pop rules.
  assign q_full_next = q_full ? !(q_fifo_pop && !q_fifo_empty) :
      (q_count == LAST) && q_fifo_push && !(q_fifo_pop && !q_fifo_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_open <= 1'b0;
    else q_open <= !q_full_next;
  end

endmodule
