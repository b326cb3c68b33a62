// MSHR unit checkers

module isl_mshr_sva #(
    parameter P_CORES    = 8,
    parameter P_SLICES   = 4,
    parameter P_SETS     = 2048,
    parameter P_WAYS     = 16,
    parameter P_MSHRS    = 32,
    parameter P_WBS      = 16,
    parameter P_WATS     = 40,
    parameter P_SNPS     = 16,
    parameter P_WAITS    = 16,
    parameter P_GRANTS   = 64,
    parameter P_PA       = 40,
    parameter P_PF_MSHRS = 8,
    parameter LINE_W     = P_PA - 6,
    parameter MSHR_W     = (P_MSHRS > 1) ? $clog2(P_MSHRS) : 1,
    parameter CORE_W     = (P_CORES > 1) ? $clog2(P_CORES) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tp_ms_alloc_valid,
    input logic [ MSHR_W-1:0] tp_ms_alloc_idx,
    input logic [ LINE_W-1:0] tp_ms_alloc_addr,
    input logic [        1:0] tp_ms_alloc_kind,
    input logic [        2:0] tp_ms_alloc_part,
    input logic               tp_ms_alloc_none,
    input logic               tp_ms_alloc_debit,
    input logic               tp_ms_merge_valid,
    input logic [ MSHR_W-1:0] tp_ms_merge_idx,
    input logic [P_MSHRS-1:0] ms_free,
    input logic [P_MSHRS-1:0] ms_mergeable,
    input logic [P_MSHRS-1:0] ms_valid,
    input logic [P_MSHRS-1:0] ms_started,
    input logic [ MSHR_W-1:0] ms_fb_idx,
    input logic               wb_fb_valid,
    input logic               ms_fb_ready,
    input logic               wb_fb_last,
    input logic [      255:0] wb_fb_data,
    input logic [        1:0] wb_fb_resp,
    input logic               ms_ar_valid,
    input logic               wb_ar_ready,
    input logic [ MSHR_W-1:0] ms_ar_idx,
    input logic [ LINE_W-1:0] ms_ar_addr,
    input logic               ms_ar_beat,
    input logic [        2:0] ms_ar_part,
    input logic               ms_ar_none,
    input logic               ms_ar_debit,
    input logic               ms_in_valid,
    input logic               fe_in_ready,
    input logic [ LINE_W-1:0] ms_in_addr,
    input logic [      511:0] ms_in_data,
    input logic               ms_in_err,
    input logic               ms_rel_valid,
    input logic [ LINE_W-1:0] ms_rel_addr,
    input logic [P_CORES-1:0] ms_rc_tgt,
    input logic [P_CORES-1:0] xb_rc_acc,
    input logic [      255:0] ms_rc_data,
    input logic               ms_rc_beat,
    input logic [P_CORES-1:0] ms_rf_tgt,
    input logic [P_CORES-1:0] xb_rf_acc,
    input logic [      255:0] ms_rf_data,
    input logic               ms_rf_beat,
    input logic [        2:0] ms_rf_op,
    input logic [ MSHR_W-1:0] ms_st_idx,
    input logic               ms_st_first,
    input logic [P_CORES-1:0] ms_st_tgt,
    input logic [P_CORES-1:0] ms_tgt_fb,
    input logic               ms_st_decerr,
    input logic               ms_decerr_fb,
    input logic               ms_hn_q,
    input logic               wb_rin_valid,
    input logic [ MSHR_W-1:0] wb_rin_id,
    input logic               ms_st_stash,
    input logic [ LINE_W-1:0] ms_st_addr,
    input logic               ms_fb_take,
    input logic               ms_fb_to_crit,
    input logic               ms_crit_take,
    input logic               tp_ms_alloc_beat,
    input logic [P_MSHRS-1:0] ms_pf,
    input logic [P_MSHRS-1:0] ms_pf_tgt,
    input logic [P_MSHRS-1:0] ms_arrived,
    input logic [P_MSHRS-1:0] ms_cancel,
    input logic [   MSHR_W:0] ms_pf_open,
    input logic               tp_ms_cancel_valid,
    input logic [ MSHR_W-1:0] tp_ms_cancel_idx,
    input logic [ LINE_W-1:0] tp_ms_cancel_addr,
    input logic               ms_ar_pf,
    input logic               ms_st_pf,
    input logic [ LINE_W-1:0] tp_lk_addr_p1,
    input logic               ms_lk_hit_p2,
    input logic               ms_lk_ib_hit_p2,
    input logic               ms_lk_ib_pf_p2
);

  localparam MSHR_MERGE = (P_MSHRS < 4) ? P_MSHRS : 4;

  // Keep the line address of every MSHR
  logic [LINE_W-1:0] sva_addr[P_MSHRS];

  always_ff @(posedge clk) begin
    if (tp_ms_alloc_valid) sva_addr[tp_ms_alloc_idx] <= tp_ms_alloc_addr;
  end

  // Keep the charge fields of every MSHR's opener
  logic [4:0] sva_charge[P_MSHRS];
  logic [4:0] sva_ar_charge;

  always_ff @(posedge clk) begin
    if (tp_ms_alloc_valid) begin
      sva_charge[tp_ms_alloc_idx] <= {tp_ms_alloc_part, tp_ms_alloc_none, tp_ms_alloc_debit};
    end
  end

  assign sva_ar_charge = (tp_ms_alloc_valid && (tp_ms_alloc_idx == ms_ar_idx)) ?
      {tp_ms_alloc_part, tp_ms_alloc_none, tp_ms_alloc_debit} : sva_charge[ms_ar_idx];

  // Keep the kind and cancel state of every MSHR
  logic [P_MSHRS-1:0] sva_pf;
  logic [P_MSHRS-1:0] sva_cx;
  logic [P_MSHRS-1:0] sva_cx_now;

  always_comb begin
    for (int i = 0; i < P_MSHRS; i++)
    sva_cx_now[i] = tp_ms_cancel_valid && (tp_ms_cancel_idx == i) && ms_valid[i] &&
        (sva_addr[i] == tp_ms_cancel_addr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_pf <= '0;
      sva_cx <= '0;
    end else begin
      sva_cx <= sva_cx | sva_cx_now;
      if (tp_ms_alloc_valid) begin
        sva_pf[tp_ms_alloc_idx] <= (tp_ms_alloc_kind == 2'd3);
        sva_cx[tp_ms_alloc_idx] <= 1'b0;
      end
    end
  end

  // Match the allocated line against every open MSHR that is not cancelled
  logic [P_MSHRS-1:0] sva_match;

  always_comb begin
    for (int i = 0; i < P_MSHRS; i++)
    sva_match[i] = ms_valid[i] && !sva_cx[i] && (sva_addr[i] == tp_ms_alloc_addr);
  end

  // Allocate only free MSHRs, and stash misses only where merge data is kept
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_ms_alloc_valid |-> ms_free[tp_ms_alloc_idx]);

  // Debit only for a core read, which always has a partition
  a_alloc_debit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && tp_ms_alloc_debit |-> !tp_ms_alloc_none && (tp_ms_alloc_kind != 2'd2))
  else $error("isl_mshr: debiting MSHR opened by a stash write or without a partition");

  a_stash_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && (tp_ms_alloc_kind == 2'd2) |-> (tp_ms_alloc_idx < MSHR_MERGE));

  // Merge only into an MSHR that was mergeable when the tag pipeline checked it
  logic [P_MSHRS-1:0] sva_mergeable_q;

  always_ff @(posedge clk) sva_mergeable_q <= ms_mergeable;

  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid |-> ms_valid[tp_ms_merge_idx] && sva_mergeable_q[tp_ms_merge_idx]);

  a_mergeable_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_mergeable & ~ms_valid) == '0);

  // Keep one MSHR per line
  a_alloc_new_line :
  assert property (@(posedge clk) disable iff (!rst_n) tp_ms_alloc_valid |-> (sva_match == '0));

  // Fill beats belong to open MSHRs and come in pairs
  // A last beat frees its entry in its first R cycle, a stash fill's at the take, so a held
  // last beat may meet its entry free or already holding the next fill.
  logic sva_entry_own;

  assign sva_entry_own = ms_st_first || ms_hn_q || ms_st_stash;

  a_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && sva_entry_own |-> ms_valid[ms_fb_idx]);

  a_beat_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && sva_entry_own |-> (wb_fb_last == ms_started[ms_fb_idx]));

  a_beat_kind :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fb_valid |-> (wb_fb_last == !ms_st_first));

  // Keep the steer copy equal to the entry of the beat in R
  a_steer_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid |-> (ms_st_idx == ms_fb_idx) && (!sva_entry_own ||
      ((ms_st_first == !ms_started[ms_fb_idx]) && (ms_st_tgt == ms_tgt_fb) &&
      (ms_st_decerr == ms_decerr_fb))));

  // Keep the copy of a held last beat, whose entry may be allocated again
  a_tail_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && wb_fb_last && !ms_fb_ready |=> $stable(
      ms_st_addr
  ) && $stable(
      ms_st_tgt
  ) && $stable(
      ms_st_stash
  ));

  // Write nothing in the table for the take of a freed entry's last beat
  logic [MSHR_W-1:0] tail_idx_q;
  logic tail_valid_q;
  logic tail_merge_q;

  always @(posedge clk) begin
    tail_idx_q   <= ms_fb_idx;
    tail_valid_q <= ms_valid[ms_fb_idx];
    tail_merge_q <= ms_mergeable[ms_fb_idx];
  end

  a_tail_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && ms_fb_ready && wb_fb_last && !ms_st_stash && !ms_hn_q &&
      !(tp_ms_alloc_valid && (tp_ms_alloc_idx == ms_fb_idx)) &&
      !(wb_rin_valid && (wb_rin_id == ms_fb_idx)) &&
      !(tp_ms_cancel_valid && (tp_ms_cancel_idx == ms_fb_idx)) |=>
      (ms_valid[tail_idx_q] == tail_valid_q) && (ms_mergeable[tail_idx_q] == tail_merge_q));

  // Free an entry early only for the last beat entering R
  a_early_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_free & ms_valid) != '0 |-> ms_hn_q && wb_fb_valid && wb_fb_last && !ms_st_stash &&
      ((ms_free & ms_valid) == ({{(P_MSHRS - 1) {1'b0}}, 1'b1} << ms_fb_idx)));

  // Check the fill beat handshake from the memory master
  a_fb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && !ms_fb_ready |=> wb_fb_valid && $stable(
      ms_fb_idx
  ) && $stable(
      wb_fb_data
  ) && $stable(
      wb_fb_resp
  ) && $stable(
      wb_fb_last
  ));

  // Hold read requests until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ar_valid && !wb_ar_ready |=> ms_ar_valid && $stable(
      ms_ar_idx
  ) && $stable(
      ms_ar_addr
  ) && $stable(
      ms_ar_beat
  ) && $stable(
      {ms_ar_part, ms_ar_none, ms_ar_debit}
  ));

  // Send each read with the charge fields its MSHR was opened with
  a_ar_charge_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ar_valid |-> {ms_ar_part, ms_ar_none, ms_ar_debit} == sva_ar_charge)
  else
    $error(
        "isl_mshr: read of MSHR %0d charges %b, opened with %b",
        ms_ar_idx,
        {
          ms_ar_part, ms_ar_none, ms_ar_debit
        },
        sva_ar_charge
    );

  // Hold install ops until taken or cancelled, and release the line after each
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && !fe_in_ready && !(tp_ms_cancel_valid && (tp_ms_cancel_addr == ms_in_addr)) |=>
      ms_in_valid && $stable(
      ms_in_addr
  ) && $stable(
      ms_in_data
  ) && $stable(
      ms_in_err
  ));

  a_rel_follows_in :
  assert property (@(posedge clk) disable iff (!rst_n) ms_in_valid && fe_in_ready |=> ms_rel_valid);

  a_rel_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && fe_in_ready |=> (ms_rel_addr == $past(
      ms_in_addr
  )));

  // Follow the multicast rule on both lanes
  a_rc_acc_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (xb_rc_acc & ~ms_rc_tgt) == '0);

  a_rc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_rc_tgt & ~xb_rc_acc) != '0 |=> (ms_rc_tgt == $past(
      ms_rc_tgt & ~xb_rc_acc
  )) && $stable(
      ms_rc_data
  ) && $stable(
      ms_rc_beat
  ));

  a_rf_acc_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (xb_rf_acc & ~ms_rf_tgt) == '0);

  a_rf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_rf_tgt & ~xb_rf_acc) != '0 |=> (ms_rf_tgt == $past(
      ms_rf_tgt & ~xb_rf_acc
  )) && $stable(
      ms_rf_data
  ) && $stable(
      ms_rf_beat
  ) && $stable(
      ms_rf_op
  ));

  // Take a critical beat exactly when the full take rule takes it for the critical lane
  a_crit_take_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_crit_take == (ms_fb_take && ms_fb_to_crit));

  // Keep open prefetch MSHRs within the cap, and count them
  a_pf_cap :
  assert property (@(posedge clk) disable iff (!rst_n) ms_pf_open <= P_PF_MSHRS)
  else $error("isl_mshr: %0d prefetch MSHRs open, cap %0d", ms_pf_open, P_PF_MSHRS);

  a_pf_count :
  assert property (@(posedge clk) disable iff (!rst_n) ms_pf_open == $countones(ms_valid & sva_pf))
  else $error("isl_mshr: prefetch count %0d, %0d open", ms_pf_open, $countones(ms_valid & sva_pf));

  a_pf_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_pf == (ms_valid & sva_pf)) && ((ms_cancel & ms_valid) == (sva_cx & ms_valid)))
  else $error("isl_mshr: prefetch flags %h cancel %h disagree", ms_pf, ms_cancel);

  // Open a prefetch fill with no target, read from beat 0, and mark its read
  a_pf_untargeted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && (tp_ms_alloc_kind == 2'd3) |=> !ms_pf_tgt[$past(
      tp_ms_alloc_idx
  )]);

  a_pf_read_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ar_valid && ms_ar_pf |-> !ms_ar_beat);

  a_pf_read_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ar_valid |-> ms_ar_pf == ((tp_ms_alloc_valid && (tp_ms_alloc_idx == ms_ar_idx)) ?
      (tp_ms_alloc_kind == 2'd3) : sva_pf[ms_ar_idx]));

  // Merge into a prefetch MSHR only before its first beat has been taken, and only when its
  // first beat had not arrived at the tag pipeline's check
  logic [P_MSHRS-1:0] sva_arrived_q;

  always_ff @(posedge clk) sva_arrived_q <= ms_arrived;

  a_pf_merge_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid && sva_pf[tp_ms_merge_idx] |-> !ms_started[tp_ms_merge_idx] &&
      !sva_arrived_q[tp_ms_merge_idx])
  else $error("isl_mshr: prefetch MSHR %0d merged after its first R beat", tp_ms_merge_idx);

  // Cancel only an untargeted prefetch fill
  a_cancel_untargeted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sva_cx_now != '0) |-> ms_pf[tp_ms_cancel_idx] && !ms_pf_tgt[tp_ms_cancel_idx])
  else $error("isl_mshr: cancel of MSHR %0d, which is no untargeted prefetch", tp_ms_cancel_idx);

  a_cancel_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid |-> !sva_cx[tp_ms_merge_idx] && !sva_cx_now[tp_ms_merge_idx]);

  // Miss a cancelled fill from the cancel's own cycle on
  logic [P_MSHRS-1:0] sva_lk_live;

  always_comb begin
    for (int i = 0; i < P_MSHRS; i++)
    sva_lk_live[i] = ms_valid[i] && !sva_cx[i] && !sva_cx_now[i] && (sva_addr[i] == tp_lk_addr_p1);
  end

  a_lk_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_lk_live == '0) |=> !ms_lk_hit_p2)
  else $error("isl_mshr: lookup hit a cancelled or missing MSHR");

  a_lk_cancel_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_cancel_valid && (tp_ms_cancel_addr == tp_lk_addr_p1) |=> !ms_lk_hit_p2 &&
      !ms_lk_ib_hit_p2 && !ms_lk_ib_pf_p2);

  a_lk_ib_pf :
  assert property (@(posedge clk) disable iff (!rst_n) ms_lk_ib_pf_p2 |-> ms_lk_ib_hit_p2);

  // Follow every fill into the install buffer with its cancel state
  // A fill cancelled in the MSHR, while its last beat waits in R or in the install buffer must
  // leave the buffer without an install op, and every other fill must leave with one.
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic cancelled;
  } sva_ib_entry_t;
  sva_ib_entry_t sva_ib[$];
  logic sva_r_held_q;
  logic sva_r_cx_q;
  logic [LINE_W-1:0] sva_r_line_q;
  logic sva_r_pf_q;
  logic sva_r_new;
  logic [LINE_W-1:0] sva_r_line;
  logic sva_r_cx;
  logic sva_r_pf;
  logic sva_in_take_q;

  assign sva_r_new = wb_fb_valid && !sva_r_held_q;
  assign sva_r_line = sva_r_new ? sva_addr[ms_fb_idx] : sva_r_line_q;
  assign sva_r_pf = sva_r_new ? sva_pf[ms_fb_idx] : sva_r_pf_q;
  assign sva_r_cx   = (sva_r_new ? sva_cx[ms_fb_idx] : sva_r_cx_q) ||
      (tp_ms_cancel_valid && (tp_ms_cancel_addr == sva_r_line));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_r_held_q  <= 1'b0;
      sva_r_cx_q    <= 1'b0;
      sva_r_pf_q    <= 1'b0;
      sva_in_take_q <= 1'b0;
    end else begin
      sva_r_held_q  <= wb_fb_valid && !ms_fb_ready;
      sva_r_cx_q    <= sva_r_cx;
      sva_r_line_q  <= sva_r_line;
      sva_r_pf_q    <= sva_r_pf;
      sva_in_take_q <= ms_in_valid && fe_in_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_ib.delete();
    end else begin
      if (ms_rel_valid && !sva_in_take_q) begin
        if (sva_ib.size() == 0) $error("isl_mshr: install buffer dropped an entry it did not hold");
        else if (!sva_ib[0].cancelled)
          $error("isl_mshr: fill of line %h dropped without a cancel", sva_ib[0].line);
        else if (ms_rel_addr != sva_ib[0].line)
          $error("isl_mshr: dropped fill released line %h, not %h", ms_rel_addr, sva_ib[0].line);
        if (sva_ib.size() != 0) void'(sva_ib.pop_front());
      end
      if (ms_in_valid && fe_in_ready) begin
        if (sva_ib.size() == 0) $error("isl_mshr: install op with no fill in the buffer");
        else if (sva_ib[0].cancelled)
          $error("isl_mshr: cancelled fill of line %h sent an install op", sva_ib[0].line);
        else if (ms_in_addr != sva_ib[0].line)
          $error("isl_mshr: install op for line %h, expected %h", ms_in_addr, sva_ib[0].line);
        if (sva_ib.size() != 0) void'(sva_ib.pop_front());
      end
      if (tp_ms_cancel_valid) begin
        foreach (sva_ib[e]) if (sva_ib[e].line == tp_ms_cancel_addr) sva_ib[e].cancelled = 1'b1;
      end
      if (ms_fb_take && wb_fb_last) sva_ib.push_back({sva_r_line, sva_r_cx});
    end
  end

  // Cancel a held last beat only for an untargeted prefetch fill
  a_cancel_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_cancel_valid && wb_fb_valid && wb_fb_last && (sva_r_line == tp_ms_cancel_addr) |->
      sva_r_pf && (ms_st_tgt == '0));

  // Cover the prefetch cases
  c_pf_merge_before_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid && sva_pf[tp_ms_merge_idx] && !ms_arrived[tp_ms_merge_idx]);

  c_pf_merge_on_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid && sva_pf[tp_ms_merge_idx] && wb_fb_valid && (ms_fb_idx == tp_ms_merge_idx));

  c_pf_cancel_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) sva_cx_now != '0);

  c_pf_cancel_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_ms_cancel_valid && wb_fb_valid && wb_fb_last && (sva_r_line == tp_ms_cancel_addr));

  logic sva_ib_cx_hit;

  always_comb begin
    sva_ib_cx_hit = 1'b0;
    foreach (sva_ib[e])
    if (tp_ms_cancel_valid && !sva_ib[e].cancelled && (sva_ib[e].line == tp_ms_cancel_addr))
      sva_ib_cx_hit = 1'b1;
  end

  c_pf_cancel_ib :
  cover property (@(posedge clk) disable iff (!rst_n) sva_ib_cx_hit);

  c_pf_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ms_rel_valid && !sva_in_take_q);

  c_pf_decerr_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && ms_fb_ready && ms_st_first && sva_r_pf && (ms_st_tgt == '0) &&
      (wb_fb_resp == 2'd3));

  c_pf_decerr_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && ms_fb_ready && ms_st_first && sva_r_pf && (ms_st_tgt != '0) &&
      (wb_fb_resp == 2'd3));

  // Cover the interesting fills
  c_decerr_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_fb_valid && ms_fb_ready && !ms_started[ms_fb_idx] && (wb_fb_resp == 2'd3));

  c_merge_on_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid && wb_fb_valid && (tp_ms_merge_idx == ms_fb_idx));

  c_fb_stall :
  cover property (@(posedge clk) disable iff (!rst_n) wb_fb_valid && !ms_fb_ready);

  c_tail_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid && wb_fb_valid && wb_fb_last && (tp_ms_alloc_idx == ms_fb_idx));

endmodule

// Fill lane output buffer checker
module isl_fill_lane_sva #(
    parameter P_CORES = 8,
    parameter MSG_W   = 1,
    parameter BYPASS  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] ms_slot_count,
    input logic               ms_slot_full,
    input logic               ms_slot_write,
    input logic               ms_slot_read,
    input logic               ms_slot_push,
    input logic               ms_slot_pop,
    input logic               ms_lane_room,
    input logic [P_CORES-1:0] ms_slot_tgt0,
    input logic [P_CORES-1:0] ms_slot_tgt1,
    input logic               ms_beat_valid,
    input logic [P_CORES-1:0] ms_beat_tgt,
    input logic [  MSG_W-1:0] ms_beat_msg,
    input logic [P_CORES-1:0] ms_lane_tgt,
    input logic [  MSG_W-1:0] ms_lane_msg,
    input logic [P_CORES-1:0] xb_lane_acc
);

  // Shadow copy of the lane, oldest first, with the cores still to take each beat
  typedef struct packed {
    logic [P_CORES-1:0] tgt;
    logic [MSG_W-1:0]   msg;
  } lane_beat_t;
  lane_beat_t shadow       [$];
  lane_beat_t expect_head;
  logic       expect_valid;
  logic       beat_shown;

  // Expect the oldest kept beat, or a new beat that the bypass shows at once
  assign beat_shown = (BYPASS != 0) && (shadow.size() == 0) && ms_beat_valid;
  assign expect_valid = (shadow.size() != 0) || beat_shown;
  assign expect_head = (shadow.size() != 0) ? shadow[0] : (beat_shown ? {
    ms_beat_tgt, ms_beat_msg
  } : '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (shadow.size() != 0) begin
        if ((shadow[0].tgt & ~xb_lane_acc) == '0) void'(shadow.pop_front());
        else shadow[0].tgt = shadow[0].tgt & ~xb_lane_acc;
      end
      if (beat_shown) begin
        if ((ms_beat_tgt & ~xb_lane_acc) != '0)
          shadow.push_back({ms_beat_tgt & ~xb_lane_acc, ms_beat_msg});
      end else if (ms_beat_valid) begin
        shadow.push_back({ms_beat_tgt, ms_beat_msg});
      end
    end
  end

  // Check level, flags and pointers
  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_slot_count <= 2'd2) && (ms_slot_full == (ms_slot_count == 2'd2)) &&
      ((ms_slot_write ^ ms_slot_read) == (ms_slot_count == 2'd1)))
  else $error("isl_fill_lane: level %0d disagrees with its flags", ms_slot_count);

  a_slot_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ms_beat_valid |-> ms_lane_room && !ms_slot_full)
  else $error("isl_fill_lane: beat arrived at a full buffer");

  a_slot_empty_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ms_slot_count == 2'd0) |-> (ms_slot_tgt0 | ms_slot_tgt1) == '0) and
      ((ms_slot_count == 2'd1) |-> (ms_slot_read ? ms_slot_tgt0 : ms_slot_tgt1) == '0))
  else $error("isl_fill_lane: free slot holds targets");

  a_slot_pop_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_slot_pop |-> (ms_slot_count != 2'd0) && ((ms_lane_tgt & ~xb_lane_acc) == '0))
  else $error("isl_fill_lane: slot retired before every target took it");

  // Check that no beat is lost, doubled or reordered
  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) shadow.size() == int'(ms_slot_count))
  else $error("isl_fill_lane: %0d beats kept, level %0d", shadow.size(), ms_slot_count);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid ? ({ms_lane_tgt, ms_lane_msg} == expect_head) : (ms_lane_tgt == '0))
  else $error("isl_fill_lane: offered beat is not the oldest one kept");

  c_slot_full :
  cover property (@(posedge clk) disable iff (!rst_n) ms_slot_full && !ms_slot_pop);

  c_slot_stream :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_slot_push && ms_slot_pop && (ms_slot_count == 2'd1));

endmodule

// Install buffer checker
module isl_install_buf_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       ms_ib_push,
    input logic       ms_ib_fill,
    input logic       ms_ib_pop,
    input logic       ms_ib_room,
    input logic [2:0] ms_ib_count,
    input logic [3:0] ms_ib_valid,
    input logic [3:0] ms_ib_cancelled,
    input logic [1:0] ms_ib_head,
    input logic       ms_ib_drop,
    input logic       ms_in_valid,
    input logic       fe_in_ready
);

  a_ib_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ib_push |-> ms_ib_room);

  a_ib_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ib_count <= 3'd4);

  a_ib_count :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ib_count == $countones(ms_ib_valid));

  a_ib_fill_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ib_fill == $past(ms_ib_push));

  c_ib_full :
  cover property (@(posedge clk) disable iff (!rst_n) !ms_ib_room);

  // Keep a cancel until its entry leaves, and let only the head leave
  for (genvar e = 0; e < 4; e++) begin : g_ib_entry
    a_ib_cancel_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        ms_ib_valid[e] && ms_ib_cancelled[e] && !(ms_ib_pop && (ms_ib_head == e)) |=>
        ms_ib_valid[e] && ms_ib_cancelled[e]);

    a_ib_leave_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        ms_ib_valid[e] && !(ms_ib_pop && (ms_ib_head == e)) |=> ms_ib_valid[e]);
  end

  a_ib_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ib_drop |-> !ms_in_valid);

  a_ib_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ib_pop |-> (ms_ib_drop || (ms_in_valid && fe_in_ready)));

  c_ib_drop_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ib_drop && (ms_ib_count > 3'd1));

endmodule

bind isl_mshr isl_mshr_sva #(
    .P_CORES   (P_CORES),
    .P_SLICES  (P_SLICES),
    .P_SETS    (P_SETS),
    .P_WAYS    (P_WAYS),
    .P_MSHRS   (P_MSHRS),
    .P_WBS     (P_WBS),
    .P_WATS    (P_WATS),
    .P_SNPS    (P_SNPS),
    .P_WAITS   (P_WAITS),
    .P_GRANTS  (P_GRANTS),
    .P_PA      (P_PA),
    .P_PF_MSHRS(P_PF_MSHRS)
) u_mshr_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .tp_ms_alloc_valid (tp_ms_alloc_valid),
    .tp_ms_alloc_idx   (tp_ms_alloc_idx),
    .tp_ms_alloc_addr  (tp_ms_alloc_addr),
    .tp_ms_alloc_kind  (tp_ms_alloc_kind),
    .tp_ms_alloc_part  (tp_ms_alloc_part),
    .tp_ms_alloc_none  (tp_ms_alloc_none),
    .tp_ms_alloc_debit (tp_ms_alloc_debit),
    .tp_ms_merge_valid (tp_ms_merge_valid),
    .tp_ms_merge_idx   (tp_ms_merge_idx),
    .ms_free           (ms_free),
    .ms_mergeable      (ms_mergeable),
    .ms_valid          (ms_valid),
    .ms_started        (ms_started),
    .ms_fb_idx         (ms_fb_idx),
    .wb_fb_valid       (wb_fb_valid),
    .ms_fb_ready       (ms_fb_ready),
    .wb_fb_last        (wb_fb_last),
    .wb_fb_data        (wb_fb_data),
    .wb_fb_resp        (wb_fb_resp),
    .ms_ar_valid       (ms_ar_valid),
    .wb_ar_ready       (wb_ar_ready),
    .ms_ar_idx         (ms_ar_idx),
    .ms_ar_addr        (ms_ar_addr),
    .ms_ar_beat        (ms_ar_beat),
    .ms_ar_part        (ms_ar_part),
    .ms_ar_none        (ms_ar_none),
    .ms_ar_debit       (ms_ar_debit),
    .ms_in_valid       (ms_in_valid),
    .fe_in_ready       (fe_in_ready),
    .ms_in_addr        (ms_in_addr),
    .ms_in_data        (ms_in_data),
    .ms_in_err         (ms_in_err),
    .ms_rel_valid      (ms_rel_valid),
    .ms_rel_addr       (ms_rel_addr),
    .ms_rc_tgt         (ms_rc_tgt),
    .xb_rc_acc         (xb_rc_acc),
    .ms_rc_data        (ms_rc_data),
    .ms_rc_beat        (ms_rc_beat),
    .ms_rf_tgt         (ms_rf_tgt),
    .xb_rf_acc         (xb_rf_acc),
    .ms_rf_data        (ms_rf_data),
    .ms_rf_beat        (ms_rf_beat),
    .ms_rf_op          (ms_rf_op),
    .ms_st_idx         (ms_st_idx),
    .ms_st_first       (ms_st_first),
    .ms_st_tgt         (ms_st_tgt),
    .ms_tgt_fb         (ms_tgt[ms_fb_idx]),
    .ms_st_decerr      (ms_st_decerr),
    .ms_decerr_fb      (ms_decerr[ms_fb_idx]),
    .ms_hn_q           (ms_hn_q),
    .wb_rin_valid      (wb_rin_valid),
    .wb_rin_id         (wb_rin_id),
    .ms_st_stash       (ms_st_stash),
    .ms_st_addr        (ms_st_addr),
    .ms_fb_take        (ms_fb_take),
    .ms_fb_to_crit     (ms_fb_to_crit),
    .ms_crit_take      (ms_crit_take),
    .tp_ms_alloc_beat  (tp_ms_alloc_beat),
    .ms_pf             (ms_pf),
    .ms_pf_tgt         (ms_pf_tgt),
    .ms_arrived        (ms_arrived),
    .ms_cancel         (ms_cancel),
    .ms_pf_open        (ms_pf_open),
    .tp_ms_cancel_valid(tp_ms_cancel_valid),
    .tp_ms_cancel_idx  (tp_ms_cancel_idx),
    .tp_ms_cancel_addr (tp_ms_cancel_addr),
    .ms_ar_pf          (ms_ar_pf),
    .ms_st_pf          (ms_st_pf),
    .tp_lk_addr_p1     (tp_lk_addr_p1),
    .ms_lk_hit_p2      (ms_lk_hit_p2),
    .ms_lk_ib_hit_p2   (ms_lk_ib_hit_p2),
    .ms_lk_ib_pf_p2    (ms_lk_ib_pf_p2)
);

bind isl_fill_lane isl_fill_lane_sva #(
    .P_CORES(P_CORES),
    .MSG_W  (MSG_W),
    .BYPASS (LANE_BYPASS)
) u_fill_lane_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ms_slot_count(ms_slot_count),
    .ms_slot_full (ms_slot_full),
    .ms_slot_write(ms_slot_write),
    .ms_slot_read (ms_slot_read),
    .ms_slot_push (ms_slot_push),
    .ms_slot_pop  (ms_slot_pop),
    .ms_lane_room (ms_lane_room),
    .ms_slot_tgt0 (ms_slot_tgt0),
    .ms_slot_tgt1 (ms_slot_tgt1),
    .ms_beat_valid(ms_beat_valid),
    .ms_beat_tgt  (ms_beat_tgt),
    .ms_beat_msg  (ms_beat_msg),
    .ms_lane_tgt  (ms_lane_tgt),
    .ms_lane_msg  (ms_lane_msg),
    .xb_lane_acc  (xb_lane_acc)
);

bind isl_install_buf isl_install_buf_sva u_install_buf_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ms_ib_push     (ms_ib_push),
    .ms_ib_fill     (ms_ib_fill),
    .ms_ib_pop      (ms_ib_pop),
    .ms_ib_room     (ms_ib_room),
    .ms_ib_count    (ms_ib_count),
    .ms_ib_valid    (ms_ib_valid),
    .ms_ib_cancelled(ms_ib_cancelled),
    .ms_ib_head     (ms_ib_head),
    .ms_ib_drop     (ms_ib_drop),
    .ms_in_valid    (ms_in_valid),
    .fe_in_ready    (fe_in_ready)
);
