// FIFO checker

module isl_fifo_sva #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       fifo_push,
    input wire                       fifo_pop,
    input wire                       fifo_full,
    input wire                       fifo_empty,
    input wire [$clog2(DEPTH+1)-1:0] fifo_count
);

  // Check handshake use
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && fifo_full |-> fifo_pop)
  else $error("isl_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $error("isl_fifo: pop while empty");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fifo_push, fifo_pop}))
  else $error("isl_fifo: unknown push or pop");

  // Check occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH)
  else $error("isl_fifo: count out of range");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_full == (fifo_count == DEPTH)) && (fifo_empty == (fifo_count == 0)))
  else $error("isl_fifo: flags disagree with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fifo_count == $past(
      fifo_count
  ) + $past(
      fifo_push
  ) - $past(
      fifo_pop
  ))
  else $error("isl_fifo: count step");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && fifo_push && fifo_pop);

endmodule

bind isl_fifo isl_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_isl_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_push (fifo_push),
    .fifo_pop  (fifo_pop),
    .fifo_full (fifo_full),
    .fifo_empty(fifo_empty),
    .fifo_count(fifo_count)
);
