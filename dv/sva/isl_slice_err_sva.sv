// Slice error merge checker

module isl_slice_err_sva #(
    parameter SOURCES = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire [SOURCES-1:0] err_in_valid,
    input wire [SOURCES-1:0] err_held,
    input wire [SOURCES-1:0] err_pick,
    input wire               sl_err_valid
);

  // Check one event leaves per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_pick))
  else $error("isl_slice_err: more than one source sent");

  a_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n) (err_pick & ~err_held) == 0)
  else $error("isl_slice_err: source sent with nothing held");

  a_output_follows :
  assert property (@(posedge clk) disable iff (!rst_n) |err_held |=> sl_err_valid)
  else $error("isl_slice_err: held event not sent");

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      // Check a held event leaves within one round
      a_drain :
      assert property (@(posedge clk) disable iff (!rst_n) err_held[s] |-> ##[0:SOURCES-1] err_pick[s])
      else $error("isl_slice_err: source %0d waited too long", s);

      // Check a free holder takes a new event
      a_take :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_in_valid[s] && !err_held[s] |=> err_held[s])
      else $error("isl_slice_err: event of source %0d lost", s);
    end
  endgenerate

endmodule

bind isl_slice_err isl_slice_err_sva #(
    .SOURCES(SOURCES)
) u_isl_slice_err_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .err_in_valid(err_in_valid),
    .err_held    (err_held),
    .err_pick    (err_pick),
    .sl_err_valid(sl_err_valid)
);
