// Window controller checkers

module isl_win_ctl_sva #(
    parameter P_MSHRS = 32,
    parameter P_SNPS = 16,
    parameter P_GRANTS = 64,
    parameter PAGE_W = 28,
    parameter WINDOWS = 2,
    parameter WIN_IDX_W = 1,
    parameter WIN_SETTLE = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  WINDOWS-1:0] tp_act_win_en,
    input logic [  P_MSHRS-1:0] ms_free,
    input logic [   P_SNPS-1:0] sn_free,
    input logic [ P_GRANTS-1:0] tp_gt_free,
    input logic [  WINDOWS-1:0] mt_open_go,
    input logic [  WINDOWS-1:0] mt_sweep_done,
    input logic [WINDOWS*2-1:0] wc_state,
    input logic [WINDOWS*2-1:0] wc_win_state,
    input logic [  WINDOWS-1:0] wc_win_recalled,
    input logic [  WINDOWS-1:0] wc_open_ready,
    input logic [  WINDOWS-1:0] wc_sweep_req,
    input logic                 wc_rs_valid,
    input logic                 sn_rs_ready,
    input logic [          1:0] wc_rs_op,
    input logic [WIN_IDX_W-1:0] wc_rs_win,
    input logic [   PAGE_W-1:0] wc_rs_base,
    input logic [   PAGE_W-1:0] wc_rs_limit,
    input logic                 sn_rs_done,
    input logic [WIN_IDX_W-1:0] sn_rs_win,
    input logic                 wc_win_wake
);

  localparam logic [1:0] CLOSED = 2'd0;
  localparam logic [1:0] OPENING = 2'd1;
  localparam logic [1:0] OPEN = 2'd2;
  localparam logic [1:0] CLOSING = 2'd3;
  localparam logic [1:0] RANGE_RECALL = 2'd2;
  localparam logic [1:0] RANGE_INV = 2'd3;

  // Track the range snoop between acceptance and completion
  logic sva_rs_open;
  logic [WIN_IDX_W-1:0] sva_rs_win;
  logic [1:0] sva_rs_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_rs_open <= 1'b0;
      sva_rs_win  <= '0;
      sva_rs_op   <= '0;
    end else begin
      if (sn_rs_done) sva_rs_open <= 1'b0;
      if (wc_rs_valid && sn_rs_ready) begin
        sva_rs_open <= 1'b1;
        sva_rs_win  <= wc_rs_win;
        sva_rs_op   <= wc_rs_op;
      end
    end
  end

  // Hold a range snoop request until it is taken
  a_rs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wc_rs_valid && !sn_rs_ready |=> wc_rs_valid && $stable(
      wc_rs_op
  ) && $stable(
      wc_rs_win
  ) && $stable(
      wc_rs_base
  ) && $stable(
      wc_rs_limit
  ));

  // Serialize range snoops of both windows
  a_rs_one :
  assert property (@(posedge clk) disable iff (!rst_n) wc_rs_valid |-> !sva_rs_open);

  a_rs_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sn_rs_done |-> sva_rs_open &&
      (sn_rs_win == sva_rs_win));

  for (genvar w = 0; w < WINDOWS; w++) begin : g_win
    logic [1:0] state;
    logic [1:0] shown;
    logic sva_go_seen;
    logic sva_recall_done;
    logic [3:0] sva_opening_cycles;
    logic [P_MSHRS-1:0] sva_held_ms;
    logic [P_SNPS-1:0] sva_held_sn;
    logic [P_GRANTS-1:0] sva_held_gt;
    logic sva_both_moving;

    assign state = wc_state[w*2+:2];
    assign shown = wc_win_state[w*2+:2];

    // Keep last cycle's values per window
    // They stand in for $past, which Verilator mixes up between the copies of a generate loop.
    logic [1:0] state_q;
    logic en_q;
    logic ready_q;
    logic drained_q;
    logic swept_q;
    logic inv_done_q;

    always @(posedge clk) begin
      state_q <= state;
      en_q <= tp_act_win_en[w];
      ready_q <= wc_open_ready[w];
      drained_q <= (sva_held_ms & ~ms_free) == '0 && (sva_held_sn & ~sn_free) == '0 &&
          (sva_held_gt & ~tp_gt_free) == '0;
      swept_q <= wc_sweep_req[w] && mt_sweep_done[w] && sva_recall_done;
      inv_done_q <= sn_rs_done && sn_rs_win == w && sva_rs_op == RANGE_INV;
    end

    // Follow the engine handshakes and the recall acknowledgment of this window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sva_go_seen <= 1'b0;
        sva_recall_done <= 1'b0;
        sva_opening_cycles <= '0;
      end else if (state != OPENING) begin
        sva_go_seen <= 1'b0;
        sva_recall_done <= 1'b0;
        sva_opening_cycles <= '0;
      end else begin
        if (mt_open_go[w] && wc_open_ready[w]) sva_go_seen <= 1'b1;
        if (sn_rs_done && (sn_rs_win == w) && (sva_rs_op == RANGE_RECALL)) sva_recall_done <= 1'b1;
        if (sva_opening_cycles != '1) sva_opening_cycles <= sva_opening_cycles + 1'b1;
      end
    end

    // Keep every entry that has stayed in use since the settle time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sva_held_ms <= '0;
        sva_held_sn <= '0;
        sva_held_gt <= '0;
      end else if (state == OPENING && sva_opening_cycles == WIN_SETTLE - 1) begin
        sva_held_ms <= ~ms_free;
        sva_held_sn <= ~sn_free;
        sva_held_gt <= ~tp_gt_free;
      end else begin
        sva_held_ms <= sva_held_ms & ~ms_free;
        sva_held_sn <= sva_held_sn & ~sn_free;
        sva_held_gt <= sva_held_gt & ~tp_gt_free;
      end
    end

    // Move only along CLOSED, OPENING, OPEN, CLOSING
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n) state != state_q |-> state == ((state_q == CLOSING) ? CLOSED : state_q + 2'd1));

    // Show a new transition in the cycle its enable changes
    a_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
        shown == ((state == CLOSED && tp_act_win_en[w]) ? OPENING :
                  (state == OPEN && !tp_act_win_en[w]) ? CLOSING : state));

    a_open_start :
    assert property (@(posedge clk) disable iff (!rst_n) state == OPENING && state_q == CLOSED |-> en_q);

    a_close_start :
    assert property (@(posedge clk) disable iff (!rst_n) state == CLOSING && state_q == OPEN |-> !en_q);

    // Report ready only after the settle time and with the snapshot drained
    a_ready_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        wc_open_ready[w] |-> state == OPENING && sva_opening_cycles > WIN_SETTLE &&
        !sva_go_seen && !sva_recall_done);

    a_ready_drained :
    assert property (@(posedge clk) disable iff (!rst_n) wc_open_ready[w] && !ready_q |-> drained_q);

    // Accept the barrier and sweep pulses only when asked for
    a_go_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n) mt_open_go[w] |-> wc_open_ready[w]);

    a_sweep_when_asked :
    assert property (@(posedge clk) disable iff (!rst_n) mt_sweep_done[w] |-> wc_sweep_req[w]);

    // Send no range recall before the barrier
    a_recall_after_go :
    assert property (@(posedge clk) disable iff (!rst_n)
        wc_rs_valid && (wc_rs_win == w) |-> (wc_rs_op == RANGE_RECALL) ?
        (state == OPENING && sva_go_seen) : (wc_rs_op == RANGE_INV && state == CLOSING));

    // Ask for the sweep only after every core acknowledged the recall
    a_sweep_after_recall :
    assert property (@(posedge clk) disable iff (!rst_n)
        wc_sweep_req[w] |-> state == OPENING && sva_recall_done && wc_win_recalled[w]);

    a_recalled_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        wc_win_recalled[w] |-> (state == OPENING && sva_recall_done) || state == OPEN);

    a_ready_sweep_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(wc_open_ready[w] && wc_sweep_req[w]));

    // Report OPEN only after the recall and the sweep
    a_open_after_sweep :
    assert property (@(posedge clk) disable iff (!rst_n) state == OPEN && state_q == OPENING |-> swept_q);

    // Close only when the range invalidate of this window completes
    a_closed_after_inv :
    assert property (@(posedge clk) disable iff (!rst_n) state == CLOSED && state_q == CLOSING |-> inv_done_q && wc_win_wake);

    assign sva_both_moving = (state == OPENING || state == CLOSING) &&
        (wc_state[((w+1)%WINDOWS)*2+:2] == OPENING || wc_state[((w+1)%WINDOWS)*2+:2] == CLOSING);

    c_both_moving :
    cover property (@(posedge clk) disable iff (!rst_n) sva_both_moving && wc_rs_valid);

    c_open :
    cover property (@(posedge clk) disable iff (!rst_n) state == OPEN);

    c_drain_wait :
    cover property (@(posedge clk) disable iff (!rst_n)
        state == OPENING && sva_opening_cycles > WIN_SETTLE + 1 && !wc_open_ready[w] &&
        !sva_go_seen);
  end

  // Wake parked writes only as a window goes from CLOSING to CLOSED
  logic [WINDOWS*2-1:0] sva_state_q;
  logic [  WINDOWS-1:0] sva_closed_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_state_q <= '0;
    else sva_state_q <= wc_state;
  end

  always_comb begin
    for (int w = 0; w < WINDOWS; w++)
    sva_closed_now[w] = (wc_state[w*2+:2] == CLOSED) && (sva_state_q[w*2+:2] == CLOSING);
  end

  a_wake_on_close :
  assert property (@(posedge clk) disable iff (!rst_n) wc_win_wake |-> sva_closed_now != '0);

endmodule

bind isl_win_ctl isl_win_ctl_sva #(
    .P_MSHRS   (P_MSHRS),
    .P_SNPS    (P_SNPS),
    .P_GRANTS  (P_GRANTS),
    .PAGE_W    (PAGE_W),
    .WINDOWS   (WINDOWS),
    .WIN_IDX_W (WIN_IDX_W),
    .WIN_SETTLE(WIN_SETTLE)
) u_win_ctl_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tp_act_win_en  (tp_act_win_en),
    .ms_free        (ms_free),
    .sn_free        (sn_free),
    .tp_gt_free     (tp_gt_free),
    .mt_open_go     (mt_open_go),
    .mt_sweep_done  (mt_sweep_done),
    .wc_state       (wc_state),
    .wc_win_state   (wc_win_state),
    .wc_win_recalled(wc_win_recalled),
    .wc_open_ready  (wc_open_ready),
    .wc_sweep_req   (wc_sweep_req),
    .wc_rs_valid    (wc_rs_valid),
    .sn_rs_ready    (sn_rs_ready),
    .wc_rs_op       (wc_rs_op),
    .wc_rs_win      (wc_rs_win),
    .wc_rs_base     (wc_rs_base),
    .wc_rs_limit    (wc_rs_limit),
    .sn_rs_done     (sn_rs_done),
    .sn_rs_win      (sn_rs_win),
    .wc_win_wake    (wc_win_wake)
);
