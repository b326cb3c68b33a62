// Round-robin arbiter checker

module isl_rr_arb_sva #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] arb_req,
    input wire [N-1:0] arb_gnt,
    input wire         arb_advance
);

  // Check grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_gnt))
  else $error("isl_rr_arb: grant not one-hot");

  a_granted_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0)
  else $error("isl_rr_arb: grant without request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|arb_req) |-> (|arb_gnt))
  else $error("isl_rr_arb: request without grant");

  // A requester never loses to the same rival twice in a row while it waits.
  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_advance && (|(arb_req & ~arb_gnt)) && (arb_gnt != 0) ##1
      arb_advance && (arb_req & $past(
      arb_req & ~arb_gnt
  )) != 0 |-> arb_gnt != $past(
      arb_gnt
  ))
  else $error("isl_rr_arb: same winner twice over a waiting requester");

endmodule

bind isl_rr_arb isl_rr_arb_sva #(
    .N(N)
) u_isl_rr_arb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_req),
    .arb_gnt    (arb_gnt),
    .arb_advance(arb_advance)
);
