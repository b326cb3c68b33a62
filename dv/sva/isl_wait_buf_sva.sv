// Wait buffer checker

module isl_wait_buf_sva #(
    parameter P_WAITS   = 16,
    parameter WAIT_BITS = 4,
    parameter PICKS     = 6
) (
    input wire clk,
    input wire rst_n,

    // Slot events
    input wire                 fe_wt_alloc,
    input wire                 fe_wt_free_any,
    input wire [WAIT_BITS-1:0] fe_wt_free_slot,
    input wire                 fe_wt_rp_take,
    input wire                 fe_wt_rp_valid,
    input wire                 fe_wt_rp_pick,
    input wire [  P_WAITS-1:0] fe_wt_rp_hot,
    input wire [WAIT_BITS-1:0] fe_wt_rp_slot,
    input wire                 tp_pk_valid,
    input wire [WAIT_BITS-1:0] tp_pk_slot,
    input wire                 tp_dn_valid,
    input wire [WAIT_BITS-1:0] tp_dn_slot,

    // Slot summaries
    input wire [P_WAITS-1:0] fe_wt_used,
    input wire [P_WAITS-1:0] fe_wt_waiting,
    input wire [P_WAITS-1:0] fe_wt_ready_vec,
    input wire [P_WAITS-1:0] fe_wt_elig,
    input wire [P_WAITS-1:0] fe_wt_behind,
    input wire [P_WAITS-1:0] fe_wt_older [P_WAITS],
    input wire [P_WAITS-1:0] fe_wt_dep   [P_WAITS],

    // Replay picks, one per case of the op issued now
    input wire [  PICKS-1:0] fe_wt_case_next,
    input wire [P_WAITS-1:0] fe_wt_cand     [PICKS],
    input wire [P_WAITS-1:0] fe_wt_win      [PICKS]
);

  wire  [P_WAITS-1:0] flight = fe_wt_used & ~fe_wt_waiting;
  wire  [P_WAITS-1:0] free_vec = ~fe_wt_used;
  wire  [P_WAITS-1:0] pk_hot = tp_pk_valid ? ({{(P_WAITS - 1) {1'b0}}, 1'b1} << tp_pk_slot) : '0;
  wire  [P_WAITS-1:0] dn_hot = tp_dn_valid ? ({{(P_WAITS - 1) {1'b0}}, 1'b1} << tp_dn_slot) : '0;

  // Select the pick and candidates of the case taken now
  logic [P_WAITS-1:0] fe_wt_sel_next;
  logic [P_WAITS-1:0] fe_wt_cand_next;

  always_comb begin
    fe_wt_sel_next  = '0;
    fe_wt_cand_next = '0;
    for (int pick = 0; pick < PICKS; pick++) begin
      if (fe_wt_case_next[pick]) begin
        fe_wt_sel_next  = fe_wt_sel_next | fe_wt_win[pick];
        fe_wt_cand_next = fe_wt_cand_next | fe_wt_cand[pick];
      end
    end
  end

  // Check slot events against slot states
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_wt_alloc |-> fe_wt_free_any && !fe_wt_used[fe_wt_free_slot])
  else $error("isl_wait_buf: slot taken while in use");

  a_park_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tp_pk_valid |-> flight[tp_pk_slot])
  else $error("isl_wait_buf: park of a slot not in flight");

  a_done_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tp_dn_valid |-> flight[tp_dn_slot])
  else $error("isl_wait_buf: done for a slot not in flight");

  a_park_or_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_pk_valid && tp_dn_valid |-> tp_pk_slot != tp_dn_slot)
  else $error("isl_wait_buf: park and done for one slot");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_wt_rp_take |-> fe_wt_rp_valid)
  else $error("isl_wait_buf: replay taken with none eligible");

  a_one_replay :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fe_wt_sel_next
  ) && $onehot0(
      fe_wt_rp_hot
  ) && (fe_wt_rp_pick == (|fe_wt_rp_hot)))
  else $error("isl_wait_buf: replay selection not one-hot");

  // Check the offered replay is a ready slot with a matching index
  a_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_wt_rp_pick |-> (fe_wt_rp_hot & ~fe_wt_ready_vec) == 0 && fe_wt_rp_hot[fe_wt_rp_slot])
  else $error("isl_wait_buf: offered replay slot not ready");

  a_offer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_wt_rp_valid |-> fe_wt_rp_pick)
  else $error("isl_wait_buf: replay valid without an offered slot");

  // Check the offer follows the pick of the last cycle
  a_offer_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fe_wt_rp_hot == $past(
      fe_wt_sel_next
  ))
  else $error("isl_wait_buf: offered replay is not the pick of the last cycle");

  // Pick among eligible slots only, and never the slot taken in this cycle
  a_cand_elig :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_wt_cand_next & ~fe_wt_elig) == 0)
  else $error("isl_wait_buf: replay candidate not eligible");

  a_pick_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_wt_sel_next & ~fe_wt_cand_next) == 0 && ((fe_wt_sel_next != 0) == (fe_wt_cand_next != 0)))
  else $error("isl_wait_buf: replay pick outside its candidates");

  a_take_not_again :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_wt_rp_take |-> (fe_wt_cand_next & fe_wt_rp_hot) == 0)
  else $error("isl_wait_buf: a taken replay offered again");

  // Check that a slot leaves flight only through park or done
  a_flight_exit :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      flight
  ) & ~flight & ~$past(
      pk_hot | dn_hot
  )) == {P_WAITS{1'b0}})
  else $error("isl_wait_buf: slot left flight without park or done");

  genvar i;
  genvar j;
  generate
    for (i = 0; i < P_WAITS; i = i + 1) begin : g_slot
      // Check queued-behind slots wait only on slots in use
      a_dep_used :
      assert property (@(posedge clk) disable iff (!rst_n) (fe_wt_dep[i] & free_vec) == 0)
      else $error("isl_wait_buf: slot %0d waits on a free slot", i);

      a_dep_self :
      assert property (@(posedge clk) disable iff (!rst_n) !fe_wt_dep[i][i])
      else $error("isl_wait_buf: slot %0d waits on itself", i);

      a_dep_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_wt_used[i] |-> (fe_wt_dep[i] & ~fe_wt_older[i]) == 0)
      else $error("isl_wait_buf: slot %0d waits on a younger slot", i);

      // Check the oldest candidate wins
      a_age_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_wt_sel_next[i] |-> (fe_wt_older[i] & fe_wt_cand_next) == 0)
      else $error("isl_wait_buf: replay of slot %0d overtakes an older slot", i);

      for (j = 0; j < P_WAITS; j = j + 1) begin : g_pair
        if (i < j) begin : g_order
          // Check a total age order over slots in use
          a_age_order :
          assert property (@(posedge clk) disable iff (!rst_n)
              fe_wt_used[i] && fe_wt_used[j] |-> fe_wt_older[i][j] != fe_wt_older[j][i])
          else $error("isl_wait_buf: slots %0d and %0d have no age order", i, j);
        end
      end
    end
  endgenerate

  // Cover a full buffer and a queued-behind slot
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) &fe_wt_used);

  c_behind :
  cover property (@(posedge clk) disable iff (!rst_n) |fe_wt_behind);

endmodule

bind isl_wait_buf isl_wait_buf_sva #(
    .P_WAITS  (P_WAITS),
    .WAIT_BITS(WAIT_W),
    .PICKS    (PICKS)
) u_isl_wait_buf_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_wt_alloc    (fe_wt_alloc),
    .fe_wt_free_any (fe_wt_free_any),
    .fe_wt_free_slot(fe_wt_free_slot),
    .fe_wt_rp_take  (fe_wt_rp_take),
    .fe_wt_rp_valid (fe_wt_rp_valid),
    .fe_wt_rp_pick  (fe_wt_rp_pick),
    .fe_wt_rp_hot   (fe_wt_rp_hot),
    .fe_wt_rp_slot  (fe_wt_rp_slot),
    .tp_pk_valid    (tp_pk_valid),
    .tp_pk_slot     (tp_pk_slot),
    .tp_dn_valid    (tp_dn_valid),
    .tp_dn_slot     (tp_dn_slot),
    .fe_wt_used     (fe_wt_used),
    .fe_wt_waiting  (fe_wt_waiting),
    .fe_wt_ready_vec(fe_wt_ready_vec),
    .fe_wt_elig     (fe_wt_elig),
    .fe_wt_behind   (fe_wt_behind),
    .fe_wt_older    (fe_wt_older),
    .fe_wt_dep      (fe_wt_dep),
    .fe_wt_case_next(fe_wt_case_next),
    .fe_wt_cand     (fe_wt_cand),
    .fe_wt_win      (fe_wt_win)
);
