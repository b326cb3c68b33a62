// Offer table checkers

module isl_offer_sva #(
    parameter P_CORES  = 8,
    parameter P_OFFERS = 8,
    parameter P_PA     = 40,
    parameter LINE_W   = P_PA - 6,
    parameter CORE_W   = (P_CORES > 1) ? $clog2(P_CORES) : 1,
    parameter OFFER_W  = (P_OFFERS > 1) ? $clog2(P_OFFERS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tp_sa_valid,
    input logic [         11:0] tp_sa_tag,
    input logic                 tp_sa_err,
    input logic [   LINE_W-1:0] tp_sa_addr,
    input logic [          1:0] of_state       [P_OFFERS],
    input logic [   LINE_W-1:0] of_addr        [P_OFFERS],
    input logic [   CORE_W-1:0] of_core        [P_OFFERS],
    input logic [          2:0] of_part        [P_OFFERS],
    input logic [          3:0] of_txid        [P_OFFERS],
    input logic                 of_alloc,
    input logic [ P_OFFERS-1:0] of_alloc_onehot,
    input logic                 of_sel,
    input logic                 sn_snp_wait,
    input logic                 of_out_valid,
    input logic [  OFFER_W-1:0] of_out_idx,
    input logic [  P_CORES-1:0] sn_snp_tgt,
    input logic [          2:0] sn_snp_op,
    input logic [   LINE_W-1:0] sn_snp_addr,
    input logic [   LINE_W-1:0] sn_snp_limit,
    input logic [          7:0] sn_snp_home,
    input logic [  P_CORES-1:0] of_sn_acc,
    input logic [  P_CORES-1:0] of_snp_tgt,
    input logic [  P_CORES-1:0] xb_snp_acc,
    input logic [          2:0] of_snp_op,
    input logic [   LINE_W-1:0] of_snp_addr,
    input logic [   LINE_W-1:0] of_snp_limit,
    input logic [          7:0] of_snp_home,
    input logic [  P_CORES-1:0] xb_sr_valid,
    input logic [P_CORES*3-1:0] xb_sr_op,
    input logic [P_CORES*8-1:0] xb_sr_home,
    input logic [P_CORES*4-1:0] xb_sr_txid,
    input logic                 of_pl_valid,
    input logic                 fe_rq_ready,
    input logic [  OFFER_W-1:0] of_pl_idx,
    input logic [   CORE_W-1:0] of_pl_core,
    input logic [   LINE_W-1:0] of_pl_addr,
    input logic [          3:0] of_pl_txid,
    input logic [          2:0] of_pl_part,
    input logic                 of_err_valid,
    input logic                 of_err_more,
    input logic                 of_cnt_offer,
    input logic                 of_cnt_accept,
    input logic                 of_cnt_skip
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_SEND = 2'd1;
  localparam logic [1:0] ST_ANSWER = 2'd2;
  localparam logic [1:0] ST_PULL = 2'd3;
  localparam logic [2:0] SNP_STASH = 3'd4;
  localparam logic [2:0] SRSP_STASH_ACCEPT = 3'd4;
  localparam logic [2:0] SRSP_STASH_DECLINE = 3'd5;
  localparam logic [1:0] HOME_SNOOP = 2'd1;
  localparam STAG_L2 = 5;
  localparam STAG_CORE_LSB = 6;

  // Decode the answer lanes without the design's own match
  logic [P_OFFERS-1:0] sva_answer;
  logic [P_OFFERS-1:0] sva_accept;
  logic [P_CORES-1:0] sva_lane_bad;
  logic [P_OFFERS-1:0] sva_sent;
  logic [P_OFFERS-1:0] sva_take;
  logic [P_OFFERS-1:0] sva_free;
  logic sva_free_any;
  int sva_pulls;

  always_comb begin
    sva_answer   = '0;
    sva_accept   = '0;
    sva_lane_bad = '0;
    for (int c = 0; c < P_CORES; c++) begin
      logic [2:0] op;
      logic [7:0] home;
      op = xb_sr_op[c*3+:3];
      home = xb_sr_home[c*8+:8];
      sva_lane_bad[c] = xb_sr_valid[c];
      for (int e = 0; e < P_OFFERS; e++) begin
        if (xb_sr_valid[c] && (of_state[e] == ST_ANSWER) && (int'(of_core[e]) == c) &&
            (home == {HOME_SNOOP, 6'(e)}) &&
            ((op == SRSP_STASH_ACCEPT) || (op == SRSP_STASH_DECLINE))) begin
          sva_answer[e]   = 1'b1;
          sva_accept[e]   = op == SRSP_STASH_ACCEPT;
          sva_lane_bad[c] = 1'b0;
        end
      end
    end
    sva_free_any = 1'b0;
    sva_pulls = 0;
    for (int e = 0; e < P_OFFERS; e++) begin
      sva_sent[e] = of_sel && of_out_valid && (int'(of_out_idx) == e) && xb_snp_acc[of_core[e]];
      sva_take[e] = of_pl_valid && fe_rq_ready && (int'(of_pl_idx) == e);
      sva_free[e] = of_state[e] == ST_FREE;
      if (sva_free[e]) sva_free_any = 1'b1;
      if (of_state[e] == ST_PULL) sva_pulls++;
    end
  end

  // Allocate only into a free entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) of_alloc |-> $onehot(
      of_alloc_onehot
  ) && ((of_alloc_onehot & ~sva_free) == '0))
  else $error("isl_offer: entry taken while in use");

  // Move every entry only by its own events
  // The next state is named in the consequent alone, without $past there, which not every
  // simulator samples alike.
  for (genvar e = 0; e < P_OFFERS; e++) begin : g_entry
    wire taken = of_alloc && of_alloc_onehot[e];

    a_free_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_FREE && !taken |=> of_state[e] == ST_FREE)
    else $error("isl_offer: free entry %0d changed without an allocation", e);

    a_free_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_FREE && taken |=> of_state[e] == ST_SEND)
    else $error("isl_offer: entry %0d allocated but not waiting to send", e);

    a_send_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_SEND && !sva_sent[e] |=> of_state[e] == ST_SEND)
    else $error("isl_offer: entry %0d left the send wait without its snoop accepted", e);

    a_send_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_SEND && sva_sent[e] |=> of_state[e] == ST_ANSWER)
    else $error("isl_offer: entry %0d sent but not waiting for its answer", e);

    // Leave the answer wait only by an answer from the entry's own core
    a_answer_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_ANSWER && !sva_answer[e] |=> of_state[e] == ST_ANSWER)
    else $error("isl_offer: entry %0d left the answer wait without its answer", e);

    a_answer_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_ANSWER && sva_answer[e] && sva_accept[e] |=> of_state[e] == ST_PULL)
    else $error("isl_offer: accepted entry %0d not turned into a pull", e);

    a_answer_decline :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_ANSWER && sva_answer[e] && !sva_accept[e] |=> of_state[e] == ST_FREE)
    else $error("isl_offer: declined entry %0d not freed", e);

    a_pull_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_PULL && !sva_take[e] |=> of_state[e] == ST_PULL)
    else $error("isl_offer: accepted entry %0d freed without its pull", e);

    a_pull_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        of_state[e] == ST_PULL && sva_take[e] |=> of_state[e] == ST_FREE)
    else $error("isl_offer: pulled entry %0d not freed", e);
  end

  // Send only the offers of entries that wait to send, alone on the output
  a_offer_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !of_sel |-> (of_snp_tgt == sn_snp_tgt) && (of_snp_op == sn_snp_op) &&
      (of_snp_addr == sn_snp_addr) && (of_snp_limit == sn_snp_limit) &&
      (of_snp_home == sn_snp_home) && (of_sn_acc == xb_snp_acc))
  else $error("isl_offer: snoop engine output changed while no offer was selected");

  a_offer_no_acc :
  assert property (@(posedge clk) disable iff (!rst_n) of_sel |-> of_sn_acc == '0)
  else $error("isl_offer: snoop engine accepted while an offer held the output");

  // Take turns with the snoop engine while both wait, and keep the output while the other
  // side has nothing
  logic sva_offer_wait;

  always_comb begin
    sva_offer_wait = 1'b0;
    for (int e = 0; e < P_OFFERS; e++) if (of_state[e] == ST_SEND) sva_offer_wait = 1'b1;
  end

  a_turn_to_engine :
  assert property (@(posedge clk) disable iff (!rst_n) of_sel && sn_snp_wait |=> !of_sel)
  else $error("isl_offer: offer kept the output from a waiting snoop");

  a_turn_to_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !of_sel && sva_offer_wait |=> of_sel)
  else $error("isl_offer: waiting offer not given the next turn");

  a_offer_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      of_sel && !sn_snp_wait && sva_offer_wait |=> of_sel)
  else $error("isl_offer: offer gave up the output with no snoop waiting");

  a_engine_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) !sva_offer_wait |=> !of_sel)
  else $error("isl_offer: output taken from the engine with no offer waiting");

  a_offer_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      of_sel && of_out_valid |-> (of_state[of_out_idx] == ST_SEND) &&
      (of_snp_tgt == (P_CORES'(1) << of_core[of_out_idx])) && (of_snp_op == SNP_STASH) &&
      (of_snp_addr == of_addr[of_out_idx]) && (of_snp_limit == '0) &&
      (of_snp_home == {HOME_SNOOP, 6'(of_out_idx)}))
  else $error("isl_offer: offer shown does not match a waiting entry");

  a_offer_empty :
  assert property (@(posedge clk) disable iff (!rst_n) of_sel && !of_out_valid |-> of_snp_tgt == '0)
  else $error("isl_offer: offer targets shown with no offer held");

  // Lose no answer: each one moves its entry or is logged
  for (genvar c = 0; c < P_CORES; c++) begin : g_lane
    a_answer_logged :
    assert property (@(posedge clk) disable iff (!rst_n) sva_lane_bad[c] |-> ##2 of_err_valid)
    else $error("isl_offer: dropped answer of core %0d not logged", c);
  end

  logic sva_bad_q1;
  logic sva_bad_q2;
  logic sva_several_q1;
  logic sva_several_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_bad_q1 <= 1'b0;
      sva_bad_q2 <= 1'b0;
      sva_several_q1 <= 1'b0;
      sva_several_q2 <= 1'b0;
    end else begin
      sva_bad_q1 <= sva_lane_bad != '0;
      sva_bad_q2 <= sva_bad_q1;
      sva_several_q1 <= $countones(sva_lane_bad) > 1;
      sva_several_q2 <= sva_several_q1;
    end
  end

  a_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) of_err_valid |-> sva_bad_q2)
  else $error("isl_offer: protocol error logged with no dropped answer");

  // Flag an event that stands for answers of several cores, so each of them is counted
  a_error_several :
  assert property (@(posedge clk) disable iff (!rst_n)
      of_err_valid |-> of_err_more == sva_several_q2)
  else
    $error(
        "isl_offer: further dropped answers flagged %0b, expected %0b", of_err_more, sva_several_q2
    );

  // Count every skip and every offer two cycles after its acknowledgment
  logic sva_hint_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_hint_q <= 1'b0;
    else sva_hint_q <= tp_sa_valid && !tp_sa_err && tp_sa_tag[STAG_L2];
  end

  a_skip_counted :
  assert property (@(posedge clk) disable iff (!rst_n) sva_hint_q && !sva_free_any |=> of_cnt_skip)
  else $error("isl_offer: hinted acknowledgment with no free entry not counted as a skip");

  a_skip_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sva_hint_q && !sva_free_any) |=> !of_cnt_skip)
  else $error("isl_offer: skip counted with no hinted acknowledgment finding the table full");

  a_offer_counted :
  assert property (@(posedge clk) disable iff (!rst_n) sva_hint_q && sva_free_any |=> of_cnt_offer)
  else $error("isl_offer: hinted acknowledgment with a free entry not counted as an offer");

  a_offer_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sva_hint_q && sva_free_any) |=> !of_cnt_offer)
  else $error("isl_offer: offer counted with no hinted acknowledgment taking an entry");

  a_hint_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_sa_valid && tp_sa_tag[STAG_L2] |-> int'(tp_sa_tag[STAG_CORE_LSB+:3]) < P_CORES)
  else $error("isl_offer: L2 stash hint names core %0d", tp_sa_tag[STAG_CORE_LSB+:3]);

  // Issue a pull for every accept
  longint sva_accepts;
  longint sva_takes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_accepts <= 0;
      sva_takes   <= 0;
    end else begin
      sva_accepts <= sva_accepts + $countones(sva_accept & sva_answer);
      sva_takes   <= sva_takes + longint'(of_pl_valid && fe_rq_ready);
    end
  end

  a_accept_pulled :
  assert property (@(posedge clk) disable iff (!rst_n) sva_accepts == sva_takes + sva_pulls)
  else
    $error(
        "isl_offer: %0d accepts, %0d pulls taken and %0d waiting", sva_accepts, sva_takes, sva_pulls
    );

  a_accept_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (of_pl_valid && fe_rq_ready) |=> of_cnt_accept)
  else $error("isl_offer: pull taken but not counted as an accept");

  a_accept_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(of_pl_valid && fe_rq_ready) |=> !of_cnt_accept)
  else $error("isl_offer: accept counted with no pull taken");

  // Hold a pull until the request queue takes it
  a_pull_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      of_pl_valid && !fe_rq_ready |=> of_pl_valid &&
      $stable(
      {of_pl_idx, of_pl_core, of_pl_addr, of_pl_txid, of_pl_part}
  ))
  else $error("isl_offer: pull dropped or changed while the request queue was full");

  a_pull_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      of_pl_valid |-> (of_state[of_pl_idx] == ST_PULL) && (of_pl_core == of_core[of_pl_idx]) &&
      (of_pl_addr == of_addr[of_pl_idx]) && (of_pl_txid == of_txid[of_pl_idx]) &&
      (of_pl_part == of_part[of_pl_idx]))
  else $error("isl_offer: pull does not match its accepted entry");

  // Cover the table full, answers meeting, offers held back and stalled pulls
  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) of_cnt_skip);

  c_two_answers :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(sva_answer));

  c_offer_behind_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) of_out_valid && !of_sel && sn_snp_tgt != '0);

  c_offer_beside_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) of_out_valid && of_sel && sn_snp_tgt != '0);

  c_pull_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) of_pl_valid && !fe_rq_ready);

endmodule

bind isl_offer isl_offer_sva #(
    .P_CORES (P_CORES),
    .P_OFFERS(P_OFFERS),
    .P_PA    (P_PA)
) u_offer_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tp_sa_valid    (tp_sa_valid),
    .tp_sa_tag      (tp_sa_tag),
    .tp_sa_err      (tp_sa_err),
    .tp_sa_addr     (tp_sa_addr),
    .of_state       (of_state),
    .of_addr        (of_addr),
    .of_core        (of_core),
    .of_part        (of_part),
    .of_txid        (of_txid),
    .of_alloc       (of_alloc),
    .of_alloc_onehot(of_alloc_onehot),
    .of_sel         (of_sel),
    .sn_snp_wait    (sn_snp_wait),
    .of_out_valid   (of_out_valid),
    .of_out_idx     (of_out_idx),
    .sn_snp_tgt     (sn_snp_tgt),
    .sn_snp_op      (sn_snp_op),
    .sn_snp_addr    (sn_snp_addr),
    .sn_snp_limit   (sn_snp_limit),
    .sn_snp_home    (sn_snp_home),
    .of_sn_acc      (of_sn_acc),
    .of_snp_tgt     (of_snp_tgt),
    .xb_snp_acc     (xb_snp_acc),
    .of_snp_op      (of_snp_op),
    .of_snp_addr    (of_snp_addr),
    .of_snp_limit   (of_snp_limit),
    .of_snp_home    (of_snp_home),
    .xb_sr_valid    (xb_sr_valid),
    .xb_sr_op       (xb_sr_op),
    .xb_sr_home     (xb_sr_home),
    .xb_sr_txid     (xb_sr_txid),
    .of_pl_valid    (of_pl_valid),
    .fe_rq_ready    (fe_rq_ready),
    .of_pl_idx      (of_pl_idx),
    .of_pl_core     (of_pl_core),
    .of_pl_addr     (of_pl_addr),
    .of_pl_txid     (of_pl_txid),
    .of_pl_part     (of_pl_part),
    .of_err_valid   (of_err_valid),
    .of_err_more    (of_err_more),
    .of_cnt_offer   (of_cnt_offer),
    .of_cnt_accept  (of_cnt_accept),
    .of_cnt_skip    (of_cnt_skip)
);
