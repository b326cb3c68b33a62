// Slice front end checker

module isl_slice_fe_sva #(
    parameter SET_BITS    = 11,
    parameter LINE_BITS_W = 34,
    parameter P_SETS      = 2048,
    parameter ROOM_BITS   = 6,
    parameter SA_WAIT_MAX = 72,
    parameter PF_QUEUE    = 4,
    parameter PF_MSHRS    = 8,
    parameter PF_CNT_BITS = 6,
    parameter PQ_BITS     = 37
) (
    input wire clk,
    input wire rst_n,

    // Request queues
    input wire                   xb_rq_valid,
    input wire                   xb_rq_ready,
    input wire                   st_sw_valid,
    input wire                   st_sw_ready,
    input wire [LINE_BITS_W-1:0] st_sw_addr,
    input wire                   mt_slice_busy,
    input wire                   mt_op_valid,
    input wire                   fe_mt_ready,

    // Completion sources
    input wire                   ms_in_valid,
    input wire                   fe_in_ready,
    input wire [LINE_BITS_W-1:0] ms_in_addr,
    input wire                   sn_cp_valid,
    input wire                   fe_cp_ready,
    input wire [LINE_BITS_W-1:0] sn_cp_addr,
    input wire                   sn_sa_wait,
    input wire                   wb_wd_valid,
    input wire                   fe_wd_ready,
    input wire [LINE_BITS_W-1:0] wb_wd_addr,
    input wire                   dc_sc_valid,
    input wire                   fe_sc_ready,
    input wire [LINE_BITS_W-1:0] dc_sc_addr,

    // Queue heads
    input wire fe_alive,
    input wire fe_rq_full,
    input wire fe_st_full,
    input wire fe_mt_full,
    input wire fe_rq_head_valid,
    input wire fe_st_head_valid,
    input wire fe_mt_head_valid,
    input wire fe_rq_bypass,
    input wire fe_st_bypass,
    input wire fe_mt_bypass,
    input wire fe_rq_fifo_empty,
    input wire fe_st_fifo_empty,
    input wire fe_mt_fifo_empty,

    // Arbitration
    input wire fe_init_active,
    input wire fe_rq_pop,
    input wire fe_rq_take2,
    input wire fe_rq_divert,
    input wire fe_rq_win_p0,
    input wire fe_st_win_p0,
    input wire [LINE_BITS_W-1:0] fe_rq_head_addr,
    input wire [LINE_BITS_W-1:0] fe_rq_next_addr,
    input wire fe_st_pop,
    input wire fe_mt_pop,
    input wire fe_rp_win_p0,
    input wire fe_init_win_p0,

    // Op in P1
    input wire                 fe_op_valid_p1,
    input wire [          2:0] fe_op_kind_p1,
    input wire [ SET_BITS-1:0] fe_op_set_p1,
    input wire [ROOM_BITS-1:0] rs_room,
    input wire                 fe_rs_resv,

    // Maintenance share
    input wire fe_mt_cand_p0,
    input wire fe_issue_p0,
    input wire fe_behind_p0,

    // Prefetch queue and issue
    input wire                   pf_pq_valid,
    input wire                   fe_pq_ready,
    input wire [    PQ_BITS-1:0] pf_pq_data,
    input wire                   fe_pq_pop,
    input wire [    PQ_BITS-1:0] fe_pq_head,
    input wire                   fe_pq_head_valid,
    input wire                   fe_pf_win_p0,
    input wire                   fe_pf_drop,
    input wire                   fe_pf_hush,
    input wire                   fe_op_pf_p1,
    input wire                   fe_wt_alloc,
    input wire [PF_CNT_BITS-1:0] ms_pf_open,
    input wire                   tp_pf_alloc,
    input wire                   tp_ms_cancel_valid
);

  localparam [2:0] KIND_CORE = 3'd0;
  localparam [2:0] KIND_STASH = 3'd1;
  localparam [2:0] KIND_INIT = 3'd7;

  wire [SET_BITS-1:0] set_p1 = fe_op_set_p1;
  wire [         1:0] bank_p1 = set_p1[1:0];
  wire                core_p1 = fe_op_valid_p1 && (fe_op_kind_p1 == KIND_CORE) && !fe_op_pf_p1;
  wire                stash_p1 = fe_op_valid_p1 && (fe_op_kind_p1 == KIND_STASH);

  // Reference walk counter
  reg  [        31:0] init_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_next <= 32'd0;
    else if (fe_op_valid_p1 && fe_op_kind_p1 == KIND_INIT) init_next <= init_next + 32'd1;
  end

  // Check source handshakes
  // A pull of an accepted offer may replace a waiting crossbar request at this input, so only
  // the request itself is held here. The crossbar and the offer table check their own sides.
  a_rq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xb_rq_valid && !xb_rq_ready |=> xb_rq_valid)
  else $error("isl_slice_fe: core request dropped while stalled");

  a_st_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_sw_valid && !st_sw_ready |=> st_sw_valid && $stable(
      st_sw_addr
  ))
  else $error("isl_slice_fe: stash write dropped or changed while stalled");

  a_mt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mt_op_valid && !fe_mt_ready |=> mt_op_valid)
  else $error("isl_slice_fe: maintenance op dropped while stalled");

  // The MSHR unit withdraws the install of a fill that a stash cancels at P5
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && !fe_in_ready && !tp_ms_cancel_valid |=> ms_in_valid && $stable(
      ms_in_addr
  ))
  else $error("isl_slice_fe: install dropped or changed while stalled");

  a_cp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_cp_valid && !fe_cp_ready |=> sn_cp_valid && $stable(
      sn_cp_addr
  ))
  else $error("isl_slice_fe: snoop completion dropped or changed while stalled");

  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_wd_valid && !fe_wd_ready |=> wb_wd_valid && $stable(
      wb_wd_addr
  ))
  else $error("isl_slice_fe: WriteBack data dropped or changed while stalled");

  a_sc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_sc_valid && !fe_sc_ready |=> dc_sc_valid && $stable(
      dc_sc_addr
  ))
  else $error("isl_slice_fe: scrub dropped or changed while stalled");

  // Check the registered readies against the queue state
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      xb_rq_ready == (fe_alive && !fe_rq_full) && st_sw_ready == (fe_alive && !fe_st_full) &&
      fe_mt_ready == (fe_alive && !fe_mt_full))
  else $error("isl_slice_fe: queue ready differs from its fill state");

  // Check queue heads
  a_head_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_rq_pop || fe_rq_head_valid) && (!fe_st_pop || fe_st_head_valid) &&
      (!fe_mt_pop || fe_mt_head_valid))
  else $error("isl_slice_fe: pop of an empty queue head");

  a_head_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_rq_bypass || fe_rq_fifo_empty) && (!fe_st_bypass || fe_st_fifo_empty) &&
      (!fe_mt_bypass || fe_mt_fifo_empty))
  else $error("isl_slice_fe: arrival passed a queue that holds older entries");

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_rq_head_valid || fe_rq_fifo_empty) && (fe_st_head_valid || fe_st_fifo_empty) &&
      (fe_mt_head_valid || fe_mt_fifo_empty))
  else $error("isl_slice_fe: queue holds entries behind an empty head");

  // Check a request passes the head only for another line
  a_pass_other_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_rq_take2 |-> fe_rq_head_valid && !fe_rq_fifo_empty && fe_rq_next_addr != fe_rq_head_addr)
  else $error("isl_slice_fe: request passed an older one to its own line");

  // Check a head moves to the wait buffer only through a free allocation port
  a_divert_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_rq_divert |-> fe_rq_head_valid && !fe_rq_win_p0 && !fe_st_win_p0)
  else $error("isl_slice_fe: head moved to the wait buffer beside another allocation");

  // Check readies follow valids
  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_in_ready || ms_in_valid) && (!fe_cp_ready || sn_cp_valid) &&
      (!fe_wd_ready || wb_wd_valid) && (!fe_sc_ready || dc_sc_valid))
  else $error("isl_slice_fe: ready without valid");

  // Check one op per cycle
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        fe_in_ready,
        fe_cp_ready,
        fe_wd_ready,
        fe_sc_ready,
        fe_rq_pop && !fe_rq_divert,
        fe_rq_take2,
        fe_st_pop,
        fe_mt_pop,
        fe_rp_win_p0,
        fe_init_win_p0
      }
  ))
  else $error("isl_slice_fe: more than one op granted");

  // Check the walk
  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_init_active |-> !(fe_in_ready || fe_cp_ready || fe_wd_ready || fe_sc_ready ||
                           fe_rq_pop || fe_rq_take2 || fe_st_pop || fe_mt_pop || fe_rp_win_p0))
  else $error("isl_slice_fe: op granted during the tag walk");

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_op_valid_p1 && fe_op_kind_p1 == KIND_INIT |->
      set_p1 == init_next[SET_BITS-1:0] && init_next < P_SETS)
  else $error("isl_slice_fe: walk out of order or repeated");

  a_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fe_init_active && !(fe_op_valid_p1 && fe_op_kind_p1 == KIND_INIT) |->
      init_next == P_SETS)
  else $error("isl_slice_fe: walk ended before every set");

  // Check the data bank rule
  a_data_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fe_op_valid_p1 && $past(
      fe_op_valid_p1
  ) |-> bank_p1 != $past(
      bank_p1
  ))
  else $error("isl_slice_fe: data bank of the previous op reused");

  // Check the tag bank rule
  a_tag_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fe_op_valid_p1 && $past(
      fe_op_valid_p1, 4
  ) |-> bank_p1 != $past(
      bank_p1, 4
  ))
  else $error("isl_slice_fe: tag bank of the op four cycles earlier reused");

  // Check the set rule
  a_set_held :
  assert property (@(posedge clk) disable iff (!rst_n) fe_op_valid_p1 |-> !($past(
      fe_op_valid_p1, 2
  ) && set_p1 == $past(
      set_p1, 2
  )) && !($past(
      fe_op_valid_p1, 3
  ) && set_p1 == $past(
      set_p1, 3
  )))
  else $error("isl_slice_fe: set held by an op in P1 to P4");

  // Check the stash bank hold
  a_stash_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fe_op_valid_p1 |-> !($past(
      stash_p1, 1
  ) && bank_p1 == $past(
      bank_p1, 1
  )) && !($past(
      stash_p1, 2
  ) && bank_p1 == $past(
      bank_p1, 2
  )) && !($past(
      stash_p1, 3
  ) && bank_p1 == $past(
      bank_p1, 3
  )) && !($past(
      stash_p1, 4
  ) && bank_p1 == $past(
      bank_p1, 4
  )))
  else $error("isl_slice_fe: bank of a recent stash op reused");

  // Check response room
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) fe_rs_resv |-> rs_room >= 2)
  else $error("isl_slice_fe: core op issued without response room");

  a_resv_op :
  assert property (@(posedge clk) disable iff (!rst_n) fe_rs_resv |=> core_p1)
  else $error("isl_slice_fe: reservation without a core op");

  a_op_resv :
  assert property (@(posedge clk) disable iff (!rst_n) core_p1 |-> $past(fe_rs_resv))
  else $error("isl_slice_fe: core op without a reservation");

  // Model the prefetch queue as a FIFO of its entries
  localparam PQ_IDX_W = (PF_QUEUE > 1) ? $clog2(PF_QUEUE) : 1;

  reg [PQ_BITS-1:0] pq_model[PF_QUEUE];
  reg [PQ_IDX_W-1:0] pq_rd;
  reg [PQ_IDX_W-1:0] pq_wr;
  reg [31:0] pq_count;
  wire pq_push = pf_pq_valid && fe_pq_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_rd <= '0;
      pq_wr <= '0;
      pq_count <= 0;
    end else begin
      if (pq_push) begin
        pq_model[pq_wr] <= pf_pq_data;
        pq_wr <= (pq_wr == PQ_IDX_W'(PF_QUEUE - 1)) ? '0 : pq_wr + 1'b1;
      end
      if (fe_pq_pop) pq_rd <= (pq_rd == PQ_IDX_W'(PF_QUEUE - 1)) ? '0 : pq_rd + 1'b1;
      pq_count <= pq_count + (pq_push ? 1 : 0) - (fe_pq_pop ? 1 : 0);
    end
  end

  a_pq_room :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pq_ready |-> pq_count < PF_QUEUE)
  else $error("isl_slice_fe: prefetch queue ready while full");

  a_pq_open :
  assert property (@(posedge clk) disable iff (!rst_n) fe_alive && $past(
      fe_alive
  ) && (pq_count < PF_QUEUE) |-> fe_pq_ready)
  else $error("isl_slice_fe: prefetch queue refused with room");

  a_pq_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pf_pq_valid |-> fe_pq_ready)
  else $error("isl_slice_fe: prefetch offered while the queue had no room");

  a_pq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_pq_head_valid == (pq_count != 0) && (!fe_pq_head_valid || (fe_pq_head == pq_model[pq_rd])))
  else $error("isl_slice_fe: prefetch queue head out of order");

  a_pq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pq_pop |-> fe_pq_head_valid)
  else $error("isl_slice_fe: prefetch popped from an empty queue");

  // A prefetch takes an otherwise idle slot and no wait-buffer slot or response room
  a_pf_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_pf_win_p0 |-> !fe_wt_alloc && !fe_rs_resv && !fe_rp_win_p0 && !fe_init_win_p0 &&
      !fe_mt_pop && !fe_in_ready && !fe_cp_ready && !fe_wd_ready && !fe_sc_ready && !ms_in_valid &&
      !sn_cp_valid && !wb_wd_valid && !dc_sc_valid && !fe_rq_head_valid && !fe_st_head_valid &&
      !fe_mt_head_valid && !fe_pf_drop)
  else $error("isl_slice_fe: prefetch issued in a slot another source wanted");

  a_pf_drop_hush :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pq_head_valid && fe_pf_hush |-> fe_pf_drop)
  else $error("isl_slice_fe: prefetch kept during maintenance or a window transition");

  // Check the drop under maintenance busy
  // The busy bit is registered in the front end, so it stops issue from the next cycle on.
  a_pf_mnt_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mt_slice_busy |=> !fe_pf_win_p0)
  else $error("isl_slice_fe: prefetch issued while the maintenance engine was busy in the slice");

  a_mt_op_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid || fe_mt_head_valid |-> mt_slice_busy)
  else $error("isl_slice_fe: maintenance op offered or queued without the engine's busy bit");

  // Count the cycles since a maintenance op was last offered or queued
  reg [3:0] mt_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mt_quiet <= '0;
    else if (mt_op_valid || fe_mt_head_valid) mt_quiet <= '0;
    else if (mt_quiet != 4'hf) mt_quiet <= mt_quiet + 4'd1;
  end

  // Count prefetches issued into P1 to P4 and check the cap at issue
  reg [3:0] pf_hist;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pf_hist <= '0;
    else pf_hist <= {pf_hist[2:0], fe_pf_win_p0};
  end

  a_pf_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_pf_win_p0 |-> 32'(ms_pf_open) + 32'(pf_hist[0]) + 32'(pf_hist[1]) + 32'(pf_hist[2]) +
      32'(pf_hist[3]) + 32'(tp_pf_alloc) < PF_MSHRS)
  else $error("isl_slice_fe: prefetch issued at the prefetch MSHR cap");

  a_pf_open_cap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ms_pf_open) <= PF_MSHRS)
  else $error("isl_slice_fe: more prefetch MSHRs open than the cap");

  a_pf_op :
  assert property (@(posedge clk) disable iff (!rst_n) fe_op_valid_p1 && fe_op_pf_p1 |-> $past(
      fe_pf_win_p0
  ) && (fe_op_kind_p1 == KIND_CORE))
  else $error("isl_slice_fe: prefetch op without a prefetch issue");

  c_pf_issue :
  cover property (@(posedge clk) disable iff (!rst_n) fe_pf_win_p0);

  c_pf_drop_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) fe_pf_drop && fe_pf_hush);

  c_pf_drop_mnt_busy :
  cover property (@(posedge clk) disable iff (!rst_n) fe_pf_drop && $past(mt_slice_busy));

  // The old seven-cycle hold would have let this prefetch through
  c_pf_drop_mnt_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      fe_pf_drop && $past(mt_slice_busy) && (mt_quiet >= 4'd8));

  c_pf_drop_parked :
  cover property (@(posedge clk) disable iff (!rst_n) fe_pf_drop && !fe_pf_hush);

  c_pq_full :
  cover property (@(posedge clk) disable iff (!rst_n) fe_pq_head_valid && !fe_pq_ready);

  // Cover arbitration corners
  c_all_sources :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && sn_cp_valid && xb_rq_valid && st_sw_valid);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) fe_rp_win_p0);

  c_stash_core :
  cover property (@(posedge clk) disable iff (!rst_n) stash_p1 ##1 core_p1);

  // Check the maintenance share: every idle slot, and at least one in eight of the slots
  // that no completion takes while it can go
  // A request or stash that queues behind a parked op wins the arbitration without using the
  // slot, which leaves that one slot idle.
  int unsigned sva_mt_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_mt_lost <= 0;
    else if (fe_mt_pop || !fe_mt_head_valid) sva_mt_lost <= 0;
    else if (fe_mt_cand_p0 && !(fe_in_ready || fe_cp_ready || fe_wd_ready || fe_sc_ready))
      sva_mt_lost <= sva_mt_lost + 1;
  end

  a_mt_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fe_mt_cand_p0 |-> fe_issue_p0 || fe_behind_p0)
  else $error("isl_slice_fe: slot left idle while maintenance could go");

  a_mt_share :
  assert property (@(posedge clk) disable iff (!rst_n) sva_mt_lost < 8)
  else $error("isl_slice_fe: maintenance passed over for eight slots");

  c_mt_forced :
  cover property (@(posedge clk) disable iff (!rst_n) fe_mt_pop && sva_mt_lost == 7);

  // Bound the wait of a stash recall acknowledgment
  // Stash issue stops while it waits, so only the stash ops already in flight and the installs
  // of partial stash misses can still take the port ahead of it.
  int unsigned sva_sa_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_sa_wait <= 0;
    else if (sn_sa_wait) sva_sa_wait <= sva_sa_wait + 1;
    else sva_sa_wait <= 0;
  end

  a_sa_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sva_sa_wait < SA_WAIT_MAX)
  else $error("isl_slice_fe: stash recall acknowledgment waited %0d cycles", sva_sa_wait);

  c_sa_wait :
  cover property (@(posedge clk) disable iff (!rst_n) sn_sa_wait && fe_st_head_valid);

endmodule

bind isl_slice_fe isl_slice_fe_sva #(
    .SET_BITS   (SET_W),
    .LINE_BITS_W(LINE_W),
    .P_SETS     (P_SETS),
    .ROOM_BITS  (ROOM_W),
    .SA_WAIT_MAX(2 * P_MSHRS + 8),
    .PF_QUEUE   (P_PF_QUEUE),
    .PF_MSHRS   (P_PF_MSHRS),
    .PF_CNT_BITS(MSHR_W + 1),
    .PQ_BITS    (LINE_W + PART_W)
) u_isl_slice_fe_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .xb_rq_valid       (xb_rq_valid),
    .xb_rq_ready       (xb_rq_ready),
    .st_sw_valid       (st_sw_valid),
    .st_sw_ready       (st_sw_ready),
    .st_sw_addr        (st_sw_addr),
    .mt_slice_busy     (mt_slice_busy),
    .mt_op_valid       (mt_op_valid),
    .fe_mt_ready       (fe_mt_ready),
    .ms_in_valid       (ms_in_valid),
    .fe_in_ready       (fe_in_ready),
    .ms_in_addr        (ms_in_addr),
    .sn_cp_valid       (sn_cp_valid),
    .fe_cp_ready       (fe_cp_ready),
    .sn_cp_addr        (sn_cp_addr),
    .sn_sa_wait        (sn_sa_wait),
    .wb_wd_valid       (wb_wd_valid),
    .fe_wd_ready       (fe_wd_ready),
    .wb_wd_addr        (wb_wd_addr),
    .dc_sc_valid       (dc_sc_valid),
    .fe_sc_ready       (fe_sc_ready),
    .dc_sc_addr        (dc_sc_addr),
    .fe_alive          (fe_alive),
    .fe_rq_full        (fe_rq_full),
    .fe_st_full        (fe_st_full),
    .fe_mt_full        (fe_mt_full),
    .fe_rq_head_valid  (fe_rq_head_valid),
    .fe_st_head_valid  (fe_st_head_valid),
    .fe_mt_head_valid  (fe_mt_head_valid),
    .fe_rq_bypass      (fe_rq_bypass),
    .fe_st_bypass      (fe_st_bypass),
    .fe_mt_bypass      (fe_mt_bypass),
    .fe_rq_fifo_empty  (fe_rq_fifo_empty),
    .fe_st_fifo_empty  (fe_st_fifo_empty),
    .fe_mt_fifo_empty  (fe_mt_fifo_empty),
    .fe_init_active    (fe_init_active),
    .fe_rq_pop         (fe_rq_pop),
    .fe_rq_take2       (fe_rq_take2),
    .fe_rq_divert      (fe_rq_divert),
    .fe_rq_win_p0      (fe_rq_win_p0),
    .fe_st_win_p0      (fe_st_win_p0),
    .fe_rq_head_addr   (fe_rq_addr),
    .fe_rq_next_addr   (fe_rq2_addr),
    .fe_st_pop         (fe_st_pop),
    .fe_mt_pop         (fe_mt_pop),
    .fe_rp_win_p0      (fe_rp_win_p0),
    .fe_init_win_p0    (fe_init_win_p0),
    .fe_op_valid_p1    (fe_op_valid_p1),
    .fe_op_kind_p1     (fe_op_kind_p1),
    .fe_op_set_p1      (fe_op_addr_p1[SET_W-1:0]),
    .rs_room           (rs_room),
    .fe_rs_resv        (fe_rs_resv),
    .fe_mt_cand_p0     (u_arb.fe_mt_cand_p0),
    .fe_issue_p0       (fe_issue_p0),
    .fe_behind_p0      ((fe_st_win_p0 && fe_st_behind_p0) || (fe_rq_win_p0 && fe_rq_sel_behind)),
    .pf_pq_valid       (pf_pq_valid),
    .fe_pq_ready       (fe_pq_ready),
    .pf_pq_data        ({pf_pq_addr, pf_pq_part}),
    .fe_pq_pop         (fe_pq_pop),
    .fe_pq_head        (fe_pq_head),
    .fe_pq_head_valid  (fe_pq_head_valid),
    .fe_pf_win_p0      (fe_pf_win_p0),
    .fe_pf_drop        (fe_pf_drop),
    .fe_pf_hush        (fe_pf_hush),
    .fe_op_pf_p1       (fe_op_pf_p1),
    .fe_wt_alloc       (fe_st_win_p0 || fe_rq_win_p0 || fe_rq_divert),
    .ms_pf_open        (ms_pf_open),
    .tp_pf_alloc       (tp_pf_alloc),
    .tp_ms_cancel_valid(tp_ms_cancel_valid)
);
