// Stash transaction table checker

module isl_stash_txn_sva #(
    parameter TXNS  = 32,
    parameter TXN_W = 5,
    parameter CNT_W = 9,
    parameter ACK_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             tx_alloc,
    input wire [TXN_W-1:0] tx_free_idx,
    input wire             tx_free_any,
    input wire [ TXNS-1:0] tx_live,
    input wire [ TXNS-1:0] tx_issued,
    input wire             tx_inc,
    input wire [TXN_W-1:0] tx_inc_idx,
    input wire             tx_retire,
    input wire [ TXNS-1:0] tx_pick,
    input wire [CNT_W-1:0] tx_count   [0:TXNS-1],
    input wire [ACK_W-1:0] tx_ack_hits[0:TXNS-1]
);

  genvar e;

  // Check allocation and retirement
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) tx_alloc |-> tx_free_any &&
      !tx_live[tx_free_idx])
  else $error("isl_stash_txn: allocation of a live entry");

  a_inc_live :
  assert property (@(posedge clk) disable iff (!rst_n) tx_inc |-> tx_live[tx_inc_idx] &&
      !tx_issued[tx_inc_idx])
  else $error("isl_stash_txn: line issued for a closed entry");

  a_retire_pick :
  assert property (@(posedge clk) disable iff (!rst_n) tx_retire |-> $onehot(
      tx_pick
  ) && (tx_pick & ~(tx_live & tx_issued)) == '0)
  else $error("isl_stash_txn: retired entry not live and finished");

  // Check acknowledgments against lines issued
  generate
    for (e = 0; e < TXNS; e = e + 1) begin : g_entry
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) tx_ack_hits[e] <= tx_count[e])
      else $error("isl_stash_txn: entry %0d acknowledged more lines than issued", e);

      a_ack_live :
      assert property (@(posedge clk) disable iff (!rst_n) tx_ack_hits[e] != 0 |-> tx_live[e])
      else $error("isl_stash_txn: acknowledgment for free entry %0d", e);
    end
  endgenerate

endmodule

bind isl_stash_txn isl_stash_txn_sva #(
    .TXNS (TXNS),
    .TXN_W(TXN_W),
    .CNT_W(CNT_W),
    .ACK_W(ACK_W)
) u_isl_stash_txn_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .tx_alloc   (tx_alloc),
    .tx_free_idx(tx_free_idx),
    .tx_free_any(tx_free_any),
    .tx_live    (tx_live),
    .tx_issued  (tx_issued),
    .tx_inc     (tx_inc),
    .tx_inc_idx (tx_inc_idx),
    .tx_retire  (tx_retire),
    .tx_pick    (tx_pick),
    .tx_count   (tx_count),
    .tx_ack_hits(tx_ack_hits)
);
