// Snoop engine checkers

module isl_snoop_sva #(
    parameter P_CORES = 8,
    parameter P_SNPS  = 16,
    parameter P_PA    = 40,
    parameter LINE_W  = P_PA - 6,
    parameter SNP_W   = (P_SNPS > 1) ? $clog2(P_SNPS) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tp_sn_alloc_valid,
    input logic [        SNP_W-1:0] tp_sn_alloc_idx,
    input logic [       LINE_W-1:0] tp_sn_alloc_addr,
    input logic [       P_SNPS-1:0] sn_valid,
    input logic [       P_SNPS-1:0] sn_busy,
    input logic [       P_SNPS-1:0] sn_has_data,
    input logic [       P_SNPS-1:0] sn_beat0_in,
    input logic [       P_SNPS-1:0] sn_beat1_in,
    input logic [      P_CORES-1:0] sn_sr_bad,
    input logic [      P_CORES-1:0] sn_sr_ack,
    input logic [P_CORES*SNP_W-1:0] sn_sr_idx,
    input logic [      P_CORES-1:0] sn_ack_wait      [P_SNPS],
    input logic [      P_CORES-1:0] sn_tgt           [P_SNPS],
    input logic                     sn_wd_snoop,
    input logic                     sn_wd_take,
    input logic                     sn_err_valid,
    input logic                     sn_err_more,
    input logic                     xb_wd_valid,
    input logic [              7:0] xb_wd_home,
    input logic [        SNP_W-1:0] sn_wd_idx,
    input logic                     sn_s2_valid,
    input logic [        SNP_W-1:0] sn_s2_idx,
    input logic                     sn_s2_done,
    input logic                     sn_s1_valid,
    input logic [        SNP_W-1:0] sn_s1_idx,
    input logic [      P_CORES-1:0] sn_snp_tgt,
    input logic [              7:0] sn_snp_home,
    input logic [      P_CORES-1:0] xb_snp_acc,
    input logic [       LINE_W-1:0] sn_snp_addr,
    input logic [              2:0] sn_snp_op,
    input logic                     sn_cp_valid,
    input logic                     fe_cp_ready,
    input logic [       LINE_W-1:0] sn_cp_addr,
    input logic [            511:0] sn_cp_data,
    input logic                     sn_cp_hasdata,
    input logic                     sn_wb_valid,
    input logic [       P_SNPS-1:0] sn_stash,
    input logic                     sn_sa_valid,
    input logic                     sn_sa_ready,
    input logic [             11:0] sn_sa_tag,
    input logic                     sn_rel_valid,
    input logic                     sn_out_valid,
    input logic [      P_CORES-1:0] sn_out_tgt,
    input logic [       LINE_W-1:0] sn_out_addr,
    input logic [              2:0] sn_out_op,
    input logic [      P_CORES-1:0] sn_line_acc,
    input logic [      P_CORES-1:0] sn_range_acc,
    input logic                     sn_sel_range,
    input logic                     of_snp_sel,
    input logic                     sn_rs_take,
    input logic                     sn_rs_busy,
    input logic [      P_CORES-1:0] sn_rs_send_left,
    input logic [      P_CORES-1:0] sn_rs_ack_wait,
    input logic [      P_CORES-1:0] sn_sr_rack,
    input logic                     sn_rs_ready,
    input logic                     sn_rs_done
);

  logic [LINE_W-1:0] sva_addr[P_SNPS];

  // Track entry addresses outside the design
  always_ff @(posedge clk) begin
    if (tp_sn_alloc_valid) sva_addr[tp_sn_alloc_idx] <= tp_sn_alloc_addr;
  end

  // Match the allocated line against every open entry
  logic [P_SNPS-1:0] sva_match;

  always_comb begin
    for (int i = 0; i < P_SNPS; i++)
    sva_match[i] = sn_valid[i] && (sva_addr[i] == tp_sn_alloc_addr);
  end

  // Allocate only free entries, never two for one line
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_sn_alloc_valid |-> !sn_valid[tp_sn_alloc_idx]);

  a_one_entry_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) tp_sn_alloc_valid |-> (sva_match == '0));

  // Count only owed acknowledgments, so no count goes below zero
  for (genvar c = 0; c < P_CORES; c++) begin : g_ack
    a_ack_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        sn_sr_ack[c] |-> sn_valid[sn_sr_idx[c*SNP_W+:SNP_W]] &&
        sn_ack_wait[sn_sr_idx[c*SNP_W+:SNP_W]][c]);
  end

  // Keep waiting cores among the targets, gaining none after allocation
  for (genvar e = 0; e < P_SNPS; e++) begin : g_wait
    logic [P_CORES-1:0] sva_wait_q;
    logic sva_alloc_q;

    always_ff @(posedge clk) begin
      sva_wait_q  <= sn_ack_wait[e];
      sva_alloc_q <= tp_sn_alloc_valid && (tp_sn_alloc_idx == e);
    end

    a_wait_targets :
    assert property (@(posedge clk) disable iff (!rst_n)
        sn_valid[e] |-> ((sn_ack_wait[e] & ~sn_tgt[e]) == '0));

    a_wait_shrinks :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sva_alloc_q |-> ((sn_ack_wait[e] & ~sva_wait_q) == '0));
  end

  // Never take snoop data for a free entry
  a_wdat_open :
  assert property (@(posedge clk) disable iff (!rst_n) sn_wd_take |-> sn_valid[sn_wd_idx] &&
      !sn_busy[sn_wd_idx]);

  // Log every dropped acknowledgment or beat
  a_drop_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sn_sr_bad != '0) || (sn_wd_snoop && !sn_wd_take) |-> ##2 sn_err_valid);

  // Log a beat with a grant or range home, which no unit takes
  localparam logic [1:0] HOME_GRANT = 2'd0;
  localparam logic [1:0] HOME_RANGE = 2'd3;
  logic sva_wd_stray;
  assign sva_wd_stray = xb_wd_valid && ((xb_wd_home[7:6] == HOME_GRANT) ||
      (xb_wd_home[7:6] == HOME_RANGE));

  a_stray_beat_logged :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wd_stray |-> ##2 sn_err_valid)
  else $error("isl_snoop: beat with a grant or range home not logged");

  // Flag the event when messages of several cores were dropped in its cycle
  a_several_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      sn_sr_bad
  ) + int'(sva_wd_stray || (sn_wd_snoop && !sn_wd_take)) > 1 |-> ##2 sn_err_more)
  else $error("isl_snoop: further dropped messages not flagged");

  // Complete only with every announced beat in
  a_complete_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_s2_valid |-> sn_valid[sn_s2_idx] && sn_busy[sn_s2_idx] &&
      (!sn_has_data[sn_s2_idx] || (sn_beat0_in[sn_s2_idx] && sn_beat1_in[sn_s2_idx])));

  a_s1_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_s1_valid |-> sn_valid[sn_s1_idx] && sn_busy[sn_s1_idx]);

  a_busy_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sn_busy & ~sn_valid) == '0);

  // Offer only snoops of open entries, to their own targets
  a_snp_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sn_snp_tgt != '0) && !sn_sel_range |-> sn_valid[sn_snp_home[SNP_W-1:0]] &&
      ((sn_snp_tgt & ~sn_tgt[sn_snp_home[SNP_W-1:0]]) == '0));

  // Follow the multicast rule on the snoop output
  a_snp_acc_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (xb_snp_acc & ~sn_snp_tgt) == '0);

  // Keep each offer until every target took it, whichever of the two is shown
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_out_valid && (sn_out_tgt & ~sn_line_acc) != '0 |=> sn_out_valid && (sn_out_tgt == $past(
      sn_out_tgt & ~sn_line_acc
  )) && $stable(
      sn_out_addr
  ) && $stable(
      sn_out_op
  ));

  a_acc_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sn_line_acc & sn_range_acc) == '0 && (sn_line_acc | sn_range_acc) == xb_snp_acc &&
      (!sn_sel_range || sn_line_acc == '0));

  // Range snoop: one at a time, acknowledgments only from cores it was sent to
  a_rs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sn_rs_ready == !sn_rs_busy);

  a_rs_send_left :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      sn_rs_take
  ) |-> sn_rs_send_left == ($past(
      sn_rs_send_left
  ) & ~$past(
      sn_range_acc
  )));

  for (genvar c = 0; c < P_CORES; c++) begin : g_rack
    a_rs_ack_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        sn_sr_rack[c] |-> sn_rs_busy && sn_rs_ack_wait[c] && !sn_rs_send_left[c]);
  end

  a_rs_done_all :
  assert property (@(posedge clk) disable iff (!rst_n) sn_rs_done |-> $past(
      sn_rs_busy && (sn_rs_ack_wait & ~sn_sr_rack) == '0
  ) && !sn_rs_busy);

  // Never show the range offer in two turns running while a line snoop waits, nor the reverse,
  // counting only the cycles in which the engine holds the slice output
  a_line_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_out_valid && sn_sel_range && !of_snp_sel |=> !sn_sel_range);

  a_range_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_out_valid && !sn_sel_range && (sn_rs_send_left != '0) && !of_snp_sel |=> sn_sel_range);

  a_turn_held :
  assert property (@(posedge clk) disable iff (!rst_n) of_snp_sel |=> $stable(sn_sel_range))
  else $error("isl_snoop: line and range turn moved while the offer table held the output");

  a_held_no_acc :
  assert property (@(posedge clk) disable iff (!rst_n) of_snp_sel |-> xb_snp_acc == '0)
  else $error("isl_snoop: snoop accepted while the offer table held the output");

  c_range_beside_line :
  cover property (@(posedge clk) disable iff (!rst_n) sn_sel_range && sn_out_valid);

  c_line_done_in_range :
  cover property (@(posedge clk) disable iff (!rst_n) sn_rs_busy && sn_cp_valid && fe_cp_ready);

  // Hold completion ops until taken
  a_cp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_cp_valid && !fe_cp_ready |=> sn_cp_valid && $stable(
      sn_cp_addr
  ) && $stable(
      sn_cp_data
  ) && $stable(
      sn_cp_hasdata
  ));

  a_cp_wb_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(sn_cp_valid && sn_wb_valid));

  // Release exactly the entries that free
  a_rel_follows_free :
  assert property (@(posedge clk) disable iff (!rst_n) sn_rel_valid == $past(sn_s2_done));

  // Acknowledge each stash recall exactly once, as its entry frees and never with a result
  a_sa_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_sa_valid && !sn_sa_ready |=> sn_sa_valid && $stable(
      sn_sa_tag
  ));

  a_sa_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_sa_valid && sn_sa_ready |-> sn_s2_done && sn_stash[sn_s2_idx]);

  a_stash_free_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_s2_done && sn_stash[sn_s2_idx] |-> sn_sa_valid && sn_sa_ready);

  a_sa_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_sa_valid |-> !sn_cp_valid && !sn_wb_valid);

  c_stash_ack_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      sn_sa_valid && sn_sa_ready && sn_has_data[sn_s2_idx]);

  c_data_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) sn_cp_valid && sn_cp_hasdata);

  c_victim_result :
  cover property (@(posedge clk) disable iff (!rst_n) sn_wb_valid);

  c_partial_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
      (xb_snp_acc != '0) && ((sn_snp_tgt & ~xb_snp_acc) != '0));

endmodule

bind isl_snoop isl_snoop_sva #(
    .P_CORES(P_CORES),
    .P_SNPS (P_SNPS),
    .P_PA   (P_PA)
) u_snoop_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .tp_sn_alloc_valid(tp_sn_alloc_valid),
    .tp_sn_alloc_idx  (tp_sn_alloc_idx),
    .tp_sn_alloc_addr (tp_sn_alloc_addr),
    .sn_valid         (sn_valid),
    .sn_busy          (sn_busy),
    .sn_has_data      (sn_has_data),
    .sn_beat0_in      (sn_beat0_in),
    .sn_beat1_in      (sn_beat1_in),
    .sn_sr_bad        (sn_sr_bad),
    .sn_sr_ack        (sn_sr_ack),
    .sn_sr_idx        (sn_sr_idx),
    .sn_ack_wait      (sn_ack_wait),
    .sn_tgt           (sn_tgt),
    .sn_wd_snoop      (sn_wd_snoop),
    .sn_wd_take       (sn_wd_take),
    .sn_err_valid     (sn_err_valid),
    .sn_err_more      (sn_err_more),
    .xb_wd_valid      (xb_wd_valid),
    .xb_wd_home       (xb_wd_home),
    .sn_wd_idx        (sn_wd_idx),
    .sn_s2_valid      (sn_s2_valid),
    .sn_s2_idx        (sn_s2_idx),
    .sn_s2_done       (sn_s2_done),
    .sn_s1_valid      (sn_s1_valid),
    .sn_s1_idx        (sn_s1_idx),
    .sn_snp_tgt       (sn_snp_tgt),
    .sn_snp_home      (sn_snp_home),
    .xb_snp_acc       (xb_snp_acc),
    .sn_snp_addr      (sn_snp_addr),
    .sn_snp_op        (sn_snp_op),
    .sn_cp_valid      (sn_cp_valid),
    .fe_cp_ready      (fe_cp_ready),
    .sn_cp_addr       (sn_cp_addr),
    .sn_cp_data       (sn_cp_data),
    .sn_cp_hasdata    (sn_cp_hasdata),
    .sn_wb_valid      (sn_wb_valid),
    .sn_stash         (sn_stash),
    .sn_sa_valid      (sn_sa_valid),
    .sn_sa_ready      (sn_sa_ready),
    .sn_sa_tag        (sn_sa_tag),
    .sn_rel_valid     (sn_rel_valid),
    .sn_out_valid     (sn_out_valid),
    .sn_out_tgt       (sn_out_tgt),
    .sn_out_addr      (sn_out_addr),
    .sn_out_op        (sn_out_op),
    .sn_line_acc      (sn_line_acc),
    .sn_range_acc     (sn_range_acc),
    .sn_sel_range     (sn_sel_range),
    .of_snp_sel       (of_snp_sel),
    .sn_rs_take       (sn_rs_take),
    .sn_rs_busy       (sn_rs_busy),
    .sn_rs_send_left  (sn_rs_send_left),
    .sn_rs_ack_wait   (sn_rs_ack_wait),
    .sn_sr_rack       (sn_sr_rack),
    .sn_rs_ready      (sn_rs_ready),
    .sn_rs_done       (sn_rs_done)
);
