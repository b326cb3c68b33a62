// Maintenance engine checkers

module isl_maint_walk_sva #(
    parameter SET_W     = 11,
    parameter WAY_W     = 4,
    parameter P_WAYS    = 16,
    parameter PAGE_W    = 28,
    parameter OP_W      = 3,
    parameter WINDOWS   = 2,
    parameter SLOT_W    = 4,
    parameter IN_FLIGHT = 8,
    parameter REC_W     = 16,
    parameter SWEEP_OP  = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               wk_start,
    input wire               wk_active,
    input wire               wk_sweep,
    input wire [ SLOT_W-1:0] wk_slots,
    input wire               wk_sent_empty,
    input wire [  REC_W-1:0] wk_sent_head,
    input wire               mt_op_valid,
    input wire               fe_mt_ready,
    input wire [   OP_W-1:0] mt_op,
    input wire [  SET_W-1:0] mt_set,
    input wire [  WAY_W-1:0] mt_way,
    input wire               mt_by_range,
    input wire [ PAGE_W-1:0] mt_base,
    input wire [ PAGE_W-1:0] mt_limit,
    input wire               tp_mt_done,
    input wire [  SET_W-1:0] tp_mt_set,
    input wire               tp_mt_scan,
    input wire [ P_WAYS-1:0] tp_mt_ways,
    input wire [WINDOWS-1:0] wc_sweep_req,
    input wire [WINDOWS-1:0] mt_sweep_done
);

  // Check the op handshake
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid && !fe_mt_ready |=> mt_op_valid && $stable(
      {mt_op, mt_set, mt_way, mt_by_range, mt_base, mt_limit}
  ))
  else $error("isl_maint: op withdrawn or changed before the slice took it");

  a_op_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) mt_op_valid |-> wk_active)
  else $error("isl_maint: op offered outside a walk");

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) wk_slots <= IN_FLIGHT)
  else $error("isl_maint: more ops in flight than slots");

  // Check results against the ops sent
  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mt_done |-> !wk_sent_empty)
  else $error("isl_maint: result with no op in flight");

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mt_done |-> {tp_mt_scan, tp_mt_set} == wk_sent_head[REC_W-1-:(1+SET_W)])
  else $error("isl_maint: result out of issue order");

  a_sweep_no_ways :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mt_done && wk_sweep |-> tp_mt_ways == '0)
  else $error("isl_maint: sweep scan reported ways");

  a_sweep_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid && wk_sweep |-> mt_by_range && (mt_op == SWEEP_OP))
  else $error("isl_maint: sweep walk sent an op other than a sweep scan");

  // Check walks and sweeps
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wk_start |-> !wk_active)
  else $error("isl_maint: operation started while the walker was busy");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wk_active |-> (wk_slots == '0) && wk_sent_empty && !mt_op_valid)
  else $error("isl_maint: walker idle with ops outstanding");

  a_sweep_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) (mt_sweep_done & ~wc_sweep_req) == '0)
  else $error("isl_maint: sweep done without a request");

  a_sweep_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mt_sweep_done))
  else $error("isl_maint: two sweeps done in one cycle");

  c_retry_walk :
  cover property (@(posedge clk) disable iff (!rst_n) mt_op_valid && !mt_by_range && !fe_mt_ready);

  c_sweep_done :
  cover property (@(posedge clk) disable iff (!rst_n) |mt_sweep_done);

endmodule

module isl_maint_sva #(
    parameter P_SLICES = 4,
    parameter SLICE_W  = 2,
    parameter WINDOWS  = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        cf_mnt_start,
    input wire                        cf_mnt_range,
    input wire [         SLICE_W-1:0] cf_mnt_slice,
    input wire [        P_SLICES-1:0] mt_slice_busy,
    input wire                        mt_busy,
    input wire                        mt_done,
    input wire                        mt_err,
    input wire [        P_SLICES-1:0] mt_op_valid,
    input wire [        P_SLICES-1:0] mt_wk_active,
    input wire [P_SLICES*WINDOWS-1:0] wc_open_ready,
    input wire [         WINDOWS-1:0] mt_open_go
);

  genvar win;

  // Check one operation at a time
  a_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cf_mnt_start |-> !mt_busy)
  else $error("isl_maint: START accepted while busy");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) mt_done |=> !mt_done)
  else $error("isl_maint: DONE held for two cycles");

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mt_err |-> mt_done)
  else $error("isl_maint: ERROR without DONE");

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) !mt_busy |-> mt_op_valid == '0)
  else $error("isl_maint: BUSY low while an op is offered to a slice");

  a_done_all_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mt_done |-> mt_wk_active == '0)
  else $error("isl_maint: DONE while a walker still has ops");

  // Track the slices the running operation concerns
  reg [P_SLICES-1:0] sva_op_slices;
  genvar slice;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_op_slices <= '0;
    else if (cf_mnt_start) begin
      for (int s = 0; s < P_SLICES; s++) sva_op_slices[s] <= cf_mnt_range || (cf_mnt_slice == s);
    end else if (mt_done) sva_op_slices <= '0;
  end

  // Check each slice's busy bit against the operation and its walker
  for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
    a_slice_busy_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        cf_mnt_start && (cf_mnt_range || (cf_mnt_slice == slice)) |=> mt_slice_busy[slice])
    else $error("isl_maint: slice %0d not busy in the cycle after START", slice);

    a_slice_busy_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        sva_op_slices[slice] && !mt_done |-> mt_slice_busy[slice])
    else $error("isl_maint: slice %0d left busy before DONE", slice);

    a_slice_busy_walk :
    assert property (@(posedge clk) disable iff (!rst_n) mt_wk_active[slice] |=> mt_slice_busy[slice])
    else $error("isl_maint: slice %0d not busy while its walker has work", slice);

    a_slice_busy_op :
    assert property (@(posedge clk) disable iff (!rst_n) mt_op_valid[slice] |-> mt_slice_busy[slice])
    else $error("isl_maint: op offered to slice %0d while it is not busy", slice);

    a_slice_busy_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        mt_slice_busy[slice] && !sva_op_slices[slice] && !$past(cf_mnt_start) |-> $past(
        mt_wk_active[slice]
    ))
    else $error("isl_maint: slice %0d busy with no operation or walk", slice);

    // A slice whose walker finished first stays busy for the others
    c_slice_busy_after_walk :
    cover property (@(posedge clk) disable iff (!rst_n)
        sva_op_slices[slice] && mt_slice_busy[slice] && !mt_wk_active[slice] && $past(
        !mt_wk_active[slice]
    ) && (mt_wk_active != '0));
  end

  a_slice_busy_done :
  assert property (@(posedge clk) disable iff (!rst_n) mt_done |-> mt_slice_busy == '0)
  else $error("isl_maint: a slice still busy when DONE is set");

  // Check the release of range recalls
  function automatic bit all_ready(input [P_SLICES*WINDOWS-1:0] ready, input integer win);
    integer slice;
    all_ready = 1'b1;
    for (slice = 0; slice < P_SLICES; slice = slice + 1)
    if (!ready[slice*WINDOWS+win]) all_ready = 1'b0;
  endfunction

  for (win = 0; win < WINDOWS; win = win + 1) begin : g_win
    a_go_all_ready :
    assert property (@(posedge clk) disable iff (!rst_n) mt_open_go[win] |-> $past(
        all_ready(wc_open_ready, win)
    ))
    else $error("isl_maint: window %0d recall released before every slice was ready", win);

    a_go_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) mt_open_go[win] |=> !mt_open_go[win])
    else $error("isl_maint: window %0d release held for two cycles", win);

    c_go :
    cover property (@(posedge clk) disable iff (!rst_n) mt_open_go[win]);
  end

  c_done_err :
  cover property (@(posedge clk) disable iff (!rst_n) mt_done && mt_err);

endmodule

bind isl_maint_walk isl_maint_walk_sva #(
    .SET_W    (SET_W),
    .WAY_W    (WAY_W),
    .P_WAYS   (P_WAYS),
    .PAGE_W   (PAGE_W),
    .OP_W     (MNT_OP_W),
    .WINDOWS  (WINDOWS),
    .SLOT_W   (SLOT_W),
    .IN_FLIGHT(IN_FLIGHT),
    .REC_W    (REC_W),
    .SWEEP_OP (MNT_WIN_SWEEP)
) u_isl_maint_walk_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .wk_start     (wk_start),
    .wk_active    (wk_active),
    .wk_sweep     (wk_sweep),
    .wk_slots     (wk_slots),
    .wk_sent_empty(wk_sent_empty),
    .wk_sent_head (wk_sent_head),
    .mt_op_valid  (mt_op_valid),
    .fe_mt_ready  (fe_mt_ready),
    .mt_op        (mt_op),
    .mt_set       (mt_set),
    .mt_way       (mt_way),
    .mt_by_range  (mt_by_range),
    .mt_base      (mt_base),
    .mt_limit     (mt_limit),
    .tp_mt_done   (tp_mt_done),
    .tp_mt_set    (tp_mt_set),
    .tp_mt_scan   (tp_mt_scan),
    .tp_mt_ways   (tp_mt_ways),
    .wc_sweep_req (wc_sweep_req),
    .mt_sweep_done(mt_sweep_done)
);

bind isl_maint isl_maint_sva #(
    .P_SLICES(P_SLICES),
    .SLICE_W (SLICE_W),
    .WINDOWS (WINDOWS)
) u_isl_maint_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cf_mnt_start (cf_mnt_start),
    .cf_mnt_range (cf_mnt_range),
    .cf_mnt_slice (cf_mnt_slice),
    .mt_slice_busy(mt_slice_busy),
    .mt_busy      (mt_busy),
    .mt_done      (mt_done),
    .mt_err       (mt_err),
    .mt_op_valid  (mt_op_valid),
    .mt_wk_active (mt_wk_active),
    .wc_open_ready(wc_open_ready),
    .mt_open_go   (mt_open_go)
);
