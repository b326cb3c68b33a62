// Configuration block checker

module isl_cfg_sva #(
    parameter P_WAYS   = 16,
    parameter PARTS    = 8,
    parameter WINDOWS  = 2,
    parameter PAGE_W   = 28,
    parameter GEN_W    = 8,
    parameter ERR_BITS = 6,
    parameter OCC_W    = 18,
    parameter OCC_MAX  = 131072,
    parameter ADDR_W   = 12,
    parameter P_SLICES = 4,
    parameter [ADDR_W-1:0] L2S_ADDR0 = 12'h340,
    parameter [ADDR_W-1:0] COMMIT_ADDR = 12'h004,
    parameter [ADDR_W-1:0] BW_BEATS_ADDR0 = 12'h440,
    parameter [ADDR_W-1:0] BW_NONE_ADDR = 12'h460,
    parameter RATE_W = 12,
    parameter BURST_W = 8,
    parameter MON_W = 3,
    parameter RATE_MAX = 2048,
    parameter BURST_MIN = 4,
    parameter REGIONS = 2,
    parameter DIST_W = 6,
    parameter DIST_MIN = 1,
    parameter DIST_MAX = 32,
    parameter DROP_W = 2,
    parameter [ADDR_W-1:0] PF_COUNT_ADDR0 = 12'h4C0
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            psel,
    input wire                            penable,
    input wire                            pwrite,
    input wire [              ADDR_W-1:0] paddr,
    input wire [                    31:0] pwdata,
    input wire [                     3:0] pstrb,
    input wire                            pready,
    input wire                            pslverr,
    input wire                            irq,
    input wire [               GEN_W-1:0] cf_gen,
    input wire [        PARTS*P_WAYS-1:0] cf_masks,
    input wire [              P_WAYS-1:0] cf_pinned,
    input wire [      WINDOWS*PAGE_W-1:0] cf_win_base,
    input wire [      WINDOWS*PAGE_W-1:0] cf_win_limit,
    input wire [             WINDOWS-1:0] cf_win_en,
    input wire [               PARTS-1:0] cf_bw_en,
    input wire [        PARTS*RATE_W-1:0] cf_bw_rate,
    input wire [       PARTS*BURST_W-1:0] cf_bw_burst,
    input wire [               PARTS-1:0] cf_shadow_bw_en,
    input wire [        PARTS*RATE_W-1:0] cf_shadow_bw_rate,
    input wire [       PARTS*BURST_W-1:0] cf_shadow_bw_burst,
    input wire [            ERR_BITS-1:0] cf_err_status,
    input wire [            ERR_BITS-1:0] cf_err_enable,
    input wire                            cf_mnt_done,
    input wire                            cf_mnt_done_enable,
    input wire                            cf_busy,
    input wire                            cf_mnt_start,
    input wire [         PARTS*OCC_W-1:0] cf_occ,
    input wire [            P_SLICES-1:0] of_cnt_offer,
    input wire [            P_SLICES-1:0] of_cnt_accept,
    input wire [            P_SLICES-1:0] of_cnt_skip,
    input wire [                3*32-1:0] cf_l2s_count,
    input wire [      P_SLICES*PARTS-1:0] bw_hold,
    input wire [P_SLICES*PARTS*MON_W-1:0] bw_mon_part,
    input wire [      P_SLICES*MON_W-1:0] bw_mon_none,
    input wire [        (PARTS+1)*32-1:0] cf_bw_beats,
    input wire [             REGIONS-1:0] cf_pf_en,
    input wire [      REGIONS*PAGE_W-1:0] cf_pf_base,
    input wire [      REGIONS*PAGE_W-1:0] cf_pf_limit,
    input wire [              DIST_W-1:0] cf_pf_dist,
    input wire [             REGIONS-1:0] cf_shadow_pf_en,
    input wire [      REGIONS*PAGE_W-1:0] cf_shadow_pf_base,
    input wire [      REGIONS*PAGE_W-1:0] cf_shadow_pf_limit,
    input wire [              DIST_W-1:0] cf_shadow_pf_dist,
    input wire                            pf_cnt_issue,
    input wire [     P_SLICES*DROP_W-1:0] sl_pf_drop,
    input wire [            P_SLICES-1:0] sl_pf_read,
    input wire [            P_SLICES-1:0] sl_pf_late,
    input wire [                4*32-1:0] cf_pf_count
);

  genvar win;

  genvar part;

  // Check the APB handshake
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable ##1 psel && penable |-> pready)
  else $error("isl_cfg: wait state after a setup phase out of reset");

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("isl_cfg: PSLVERR outside a completing access phase");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("isl_cfg: APB master broke the setup to access sequence");

  // Check commits
  a_gen_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cf_gen
  ) |-> cf_gen == $past(
      cf_gen
  ) + 1'b1)
  else $error("isl_cfg: generation skipped");

  a_commit_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cf_gen
  ) |-> $past(
      psel && penable && pready && pwrite && !pslverr
  ))
  else $error("isl_cfg: generation changed without an accepted write");

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      cf_gen
  ) |-> $stable(
      {
        cf_masks,
        cf_pinned,
        cf_win_base,
        cf_win_limit,
        cf_win_en,
        cf_bw_en,
        cf_bw_rate,
        cf_bw_burst,
        cf_pf_en,
        cf_pf_base,
        cf_pf_limit,
        cf_pf_dist
      }
  ))
  else $error("isl_cfg: committed set changed without a commit");

  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(cf_gen) |-> $past(!cf_busy))
  else $error("isl_cfg: commit accepted while maintenance or a window transition ran");

  for (win = 0; win < WINDOWS; win = win + 1) begin : g_win
    a_window_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        cf_win_en[win]
    ) && cf_win_en[win] |-> $stable(
        {cf_win_base[win*PAGE_W+:PAGE_W], cf_win_limit[win*PAGE_W+:PAGE_W]}
    ))
    else $error("isl_cfg: window %0d moved while enabled", win);
  end

  // Check maintenance starts
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cf_mnt_start |-> $past(!cf_busy))
  else $error("isl_cfg: maintenance started while busy");

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cf_mnt_start |=> !cf_mnt_start)
  else $error("isl_cfg: maintenance start held for two cycles");

  for (part = 0; part < PARTS; part = part + 1) begin : g_part
    a_part_has_way :
    assert property (@(posedge clk) disable iff (!rst_n)
        |(cf_masks[part*P_WAYS+:P_WAYS] & ~cf_pinned))
    else $error("isl_cfg: partition %0d committed without a non-pinned way", part);

    a_occ_range :
    assert property (@(posedge clk) disable iff (!rst_n) cf_occ[part*OCC_W+:OCC_W] <= OCC_MAX)
    else $error("isl_cfg: partition %0d occupancy out of range", part);
  end

  // Check the interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      |(cf_err_status & cf_err_enable) || (cf_mnt_done && cf_mnt_done_enable)
  ))
  else $error("isl_cfg: interrupt does not follow enabled status");

  // Check the offer counters against the slice pulses, which reach them two edges later
  // Every expression reads vectors declared outside the generate loop, because Verilator mixes
  // up $past between the copies of a loop that reads a variable declared inside it.
  genvar counter;

  wire [3*P_SLICES-1:0] l2s_pulses = {of_cnt_skip, of_cnt_accept, of_cnt_offer};
  wire l2s_write = psel && penable && pready && pwrite && !pslverr;
  wire [2:0] l2s_cleared = {
    l2s_write && (paddr == L2S_ADDR0 + ADDR_W'(8)),
    l2s_write && (paddr == L2S_ADDR0 + ADDR_W'(4)),
    l2s_write && (paddr == L2S_ADDR0)
  };
  reg [3*8-1:0] l2s_events;

  always @* begin
    for (int c = 0; c < 3; c++)
    l2s_events[c*8+:8] = 8'($countones(l2s_pulses[c*P_SLICES+:P_SLICES]));
  end

  for (counter = 0; counter < 3; counter = counter + 1) begin : g_l2s
    a_l2s_step :
    assert property (@(posedge clk) disable iff (!rst_n) !l2s_cleared[counter] |=>
        cf_l2s_count[counter*32+:32] == (($past(
        cf_l2s_count[counter*32+:32]
    ) > 32'hFFFF_FFFF - $past(
        l2s_events[counter*8+:8], 2
    )) ? 32'hFFFF_FFFF : $past(
        cf_l2s_count[counter*32+:32]
    ) + $past(
        l2s_events[counter*8+:8], 2
    )))
    else $error("isl_cfg: L2 stash counter %0d does not add its events", counter);

    a_l2s_clear :
    assert property (@(posedge clk) disable iff (!rst_n) l2s_cleared[counter] |=>
        cf_l2s_count[counter*32+:32] == 32'($past(
        l2s_events[counter*8+:8], 2
    )))
    else $error("isl_cfg: L2 stash counter %0d write does not clear ahead of its events", counter);

    a_l2s_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
        !l2s_cleared[counter] && cf_l2s_count[counter*32+:32] == 32'hFFFF_FFFF |=>
        cf_l2s_count[counter*32+:32] == 32'hFFFF_FFFF)
    else $error("isl_cfg: L2 stash counter %0d wrapped", counter);

    c_l2s_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) cf_l2s_count[counter*32+:32] == 32'hFFFF_FFFF);

    c_l2s_clear_with_events :
    cover property (@(posedge clk) disable iff (!rst_n) l2s_cleared[counter] && $past(
        l2s_events[counter*8+:8]
    ) != 0);
  end

  // Check bandwidth limits: a commit with an enabled limit out of range is refused and changes
  // nothing, so every enabled committed limit is in range
  wire apb_done = psel && penable && pready;
  wire commit_go = apb_done && pwrite && (paddr == COMMIT_ADDR) && pstrb[0] && pwdata[0];
  reg [PARTS-1:0] bw_rate_zero;
  reg [PARTS-1:0] bw_rate_high;
  reg [PARTS-1:0] bw_burst_low;
  reg [PARTS-1:0] bw_committed_bad;

  always @* begin
    for (int p = 0; p < PARTS; p++) begin
      bw_rate_zero[p] = cf_shadow_bw_en[p] && (cf_shadow_bw_rate[p*RATE_W+:RATE_W] == 0);
      bw_rate_high[p] = cf_shadow_bw_en[p] && (cf_shadow_bw_rate[p*RATE_W+:RATE_W] > RATE_MAX);
      bw_burst_low[p] = cf_shadow_bw_en[p] && (cf_shadow_bw_burst[p*BURST_W+:BURST_W] < BURST_MIN);
      bw_committed_bad[p] = cf_bw_en[p] && ((cf_bw_rate[p*RATE_W+:RATE_W] == 0) ||
          (cf_bw_rate[p*RATE_W+:RATE_W] > RATE_MAX) || (cf_bw_burst[p*BURST_W+:BURST_W] < BURST_MIN));
    end
  end

  wire bw_shadow_bad = |{bw_rate_zero, bw_rate_high, bw_burst_low};

  a_bw_refused :
  assert property (@(posedge clk) disable iff (!rst_n) commit_go && bw_shadow_bad |-> pslverr)
  else $error("isl_cfg: commit accepted with an enabled bandwidth limit out of range");

  a_bw_refused_stable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr |=> $stable(
      {cf_gen, cf_bw_en, cf_bw_rate, cf_bw_burst}
  ))
  else $error("isl_cfg: refused commit changed a committed bandwidth limit");

  a_bw_committed_range :
  assert property (@(posedge clk) disable iff (!rst_n) bw_committed_bad == '0)
  else $error("isl_cfg: enabled bandwidth limit out of range committed");

  c_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(cf_gen) && $past(|bw_hold));

  c_refused_rate_zero :
  cover property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr && |bw_rate_zero);

  c_refused_rate_high :
  cover property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr && |bw_rate_high);

  c_refused_burst_low :
  cover property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr && |bw_burst_low);

  // Check the beat monitors against the slices' beats of the same cycle
  // A monitor moves by the beats it is given, saturating, and only a write to it sets it lower.
  genvar monitor;

  wire [PARTS:0] bw_cleared;
  reg [(PARTS+1)*8-1:0] bw_beats;

  for (monitor = 0; monitor < PARTS; monitor = monitor + 1) begin : g_bw_clear
    assign bw_cleared[monitor] = apb_done && pwrite && !pslverr &&
        (paddr == BW_BEATS_ADDR0 + ADDR_W'(4 * monitor));
  end
  assign bw_cleared[PARTS] = apb_done && pwrite && !pslverr && (paddr == BW_NONE_ADDR);

  always @* begin
    bw_beats = '0;
    for (int s = 0; s < P_SLICES; s++) begin
      for (int p = 0; p < PARTS; p++)
      bw_beats[p*8+:8] = bw_beats[p*8+:8] + 8'(bw_mon_part[(s*PARTS+p)*MON_W+:MON_W]);
      bw_beats[PARTS*8+:8] = bw_beats[PARTS*8+:8] + 8'(bw_mon_none[s*MON_W+:MON_W]);
    end
  end

  for (monitor = 0; monitor <= PARTS; monitor = monitor + 1) begin : g_bw_monitor
    a_bw_step :
    assert property (@(posedge clk) disable iff (!rst_n) !bw_cleared[monitor] |=>
        cf_bw_beats[monitor*32+:32] == (($past(
        cf_bw_beats[monitor*32+:32]
    ) > 32'hFFFF_FFFF - $past(
        bw_beats[monitor*8+:8]
    )) ? 32'hFFFF_FFFF : $past(
        cf_bw_beats[monitor*32+:32]
    ) + $past(
        bw_beats[monitor*8+:8]
    )))
    else $error("isl_cfg: beat monitor %0d does not add the beats of its cycle", monitor);

    a_bw_clear :
    assert property (@(posedge clk) disable iff (!rst_n) bw_cleared[monitor] |=>
        cf_bw_beats[monitor*32+:32] == 32'($past(
        bw_beats[monitor*8+:8]
    )))
    else $error("isl_cfg: beat monitor %0d write does not clear ahead of its beats", monitor);

    a_bw_no_decrease :
    assert property (@(posedge clk) disable iff (!rst_n) !bw_cleared[monitor] |=>
        cf_bw_beats[monitor*32+:32] >= $past(
        cf_bw_beats[monitor*32+:32]
    ))
    else $error("isl_cfg: beat monitor %0d decreased without a clear", monitor);

    c_bw_clear_with_beats :
    cover property (@(posedge clk) disable iff (!rst_n) bw_cleared[monitor] && bw_beats[monitor*8+:8] != 0);
  end

  // Check prefetch settings: a commit that enables a region with base above limit, or enables
  // any region with DISTANCE out of range, is refused and changes nothing
  reg [REGIONS-1:0] pf_shadow_inverted;
  reg [REGIONS-1:0] pf_committed_inverted;

  always @* begin
    for (int r = 0; r < REGIONS; r++) begin
      pf_shadow_inverted[r] = cf_shadow_pf_en[r] &&
          (cf_shadow_pf_base[r*PAGE_W+:PAGE_W] > cf_shadow_pf_limit[r*PAGE_W+:PAGE_W]);
      pf_committed_inverted[r] = cf_pf_en[r] &&
          (cf_pf_base[r*PAGE_W+:PAGE_W] > cf_pf_limit[r*PAGE_W+:PAGE_W]);
    end
  end

  wire pf_shadow_far = (|cf_shadow_pf_en) &&
      ((cf_shadow_pf_dist < DIST_MIN) || (cf_shadow_pf_dist > DIST_MAX));
  wire pf_committed_far = (|cf_pf_en) && ((cf_pf_dist < DIST_MIN) || (cf_pf_dist > DIST_MAX));

  a_pf_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_go && (|pf_shadow_inverted || pf_shadow_far) |-> pslverr)
  else $error("isl_cfg: commit accepted with a bad prefetch region or DISTANCE");

  a_pf_refused_stable :
  assert property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr |=> $stable(
      {cf_gen, cf_pf_en, cf_pf_base, cf_pf_limit, cf_pf_dist}
  ))
  else $error("isl_cfg: refused commit changed a committed prefetch setting");

  a_pf_committed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pf_committed_inverted == '0) && !pf_committed_far)
  else $error("isl_cfg: bad prefetch region or DISTANCE committed");

  c_refused_pf_region :
  cover property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr && |pf_shadow_inverted);

  c_refused_pf_distance :
  cover property (@(posedge clk) disable iff (!rst_n) commit_go && pslverr && pf_shadow_far);

  // Check the prefetch counters against their events, which reach them two edges later
  wire [3:0] pf_cleared;
  reg [4*8-1:0] pf_events;

  for (counter = 0; counter < 4; counter = counter + 1) begin : g_pf_clear
    assign pf_cleared[counter] = l2s_write && (paddr == PF_COUNT_ADDR0 + ADDR_W'(4 * counter));
  end

  always @* begin
    pf_events = '0;
    pf_events[0+:8] = 8'(pf_cnt_issue);
    for (int s = 0; s < P_SLICES; s++) begin
      pf_events[8+:8]  = pf_events[8+:8] + 8'(sl_pf_drop[s*DROP_W+:DROP_W]);
      pf_events[16+:8] = pf_events[16+:8] + 8'(sl_pf_read[s]);
      pf_events[24+:8] = pf_events[24+:8] + 8'(sl_pf_late[s]);
    end
  end

  for (counter = 0; counter < 4; counter = counter + 1) begin : g_pf
    a_pf_step :
    assert property (@(posedge clk) disable iff (!rst_n) !pf_cleared[counter] |=>
        cf_pf_count[counter*32+:32] == (($past(
        cf_pf_count[counter*32+:32]
    ) > 32'hFFFF_FFFF - $past(
        pf_events[counter*8+:8], 2
    )) ? 32'hFFFF_FFFF : $past(
        cf_pf_count[counter*32+:32]
    ) + $past(
        pf_events[counter*8+:8], 2
    )))
    else $error("isl_cfg: prefetch counter %0d does not add its events", counter);

    a_pf_clear :
    assert property (@(posedge clk) disable iff (!rst_n) pf_cleared[counter] |=>
        cf_pf_count[counter*32+:32] == 32'($past(
        pf_events[counter*8+:8], 2
    )))
    else $error("isl_cfg: prefetch counter %0d write does not clear ahead of its events", counter);

    c_pf_clear_with_events :
    cover property (@(posedge clk) disable iff (!rst_n) pf_cleared[counter] && $past(
        pf_events[counter*8+:8]
    ) != 0);
  end

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(cf_gen));

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

bind isl_cfg isl_cfg_sva #(
    .P_WAYS  (P_WAYS),
    .PARTS   (PARTS),
    .WINDOWS (WINDOWS),
    .PAGE_W  (PAGE_W),
    .GEN_W   (GEN_W),
    .ERR_BITS(ERR_BITS),
    .OCC_W   (OCC_W),
    .OCC_MAX  (P_SLICES * P_SETS * P_WAYS),
    .ADDR_W   (REG_ADDR_W),
    .P_SLICES (P_SLICES),
    .L2S_ADDR0(REG_L2S_OFFERED),
    .COMMIT_ADDR(REG_COMMIT),
    .BW_BEATS_ADDR0(REG_BW_BEATS0),
    .BW_NONE_ADDR(REG_BW_BEATS_NONE),
    .RATE_W(BW_RATE_W),
    .BURST_W(BW_BURST_W),
    .MON_W(BW_MON_W),
    .RATE_MAX(BW_RATE_MAX),
    .BURST_MIN(BW_BURST_MIN),
    .REGIONS(PF_REGIONS),
    .DIST_W(PF_DIST_W),
    .DIST_MIN(PF_DIST_MIN),
    .DIST_MAX(PF_DIST_MAX),
    .DROP_W(PF_DROP_W),
    .PF_COUNT_ADDR0(REG_PF_ISSUED)
) u_isl_cfg_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .cf_gen            (cf_gen),
    .cf_masks          (cf_masks),
    .cf_pinned         (cf_pinned),
    .cf_win_base       (cf_win_base),
    .cf_win_limit      (cf_win_limit),
    .cf_win_en         (cf_win_en),
    .cf_bw_en          (cf_bw_en),
    .cf_bw_rate        (cf_bw_rate),
    .cf_bw_burst       (cf_bw_burst),
    .cf_shadow_bw_en   (cf_shadow_bw_en),
    .cf_shadow_bw_rate (cf_shadow_bw_rate),
    .cf_shadow_bw_burst(cf_shadow_bw_burst),
    .cf_err_status     (cf_err_status),
    .cf_err_enable     (cf_err_enable),
    .cf_mnt_done       (cf_mnt_done),
    .cf_mnt_done_enable(cf_mnt_done_enable),
    .cf_busy           (cf_busy),
    .cf_mnt_start      (cf_mnt_start),
    .cf_occ            (cf_occ),
    .of_cnt_offer      (of_cnt_offer),
    .of_cnt_accept     (of_cnt_accept),
    .of_cnt_skip       (of_cnt_skip),
    .cf_l2s_count      (cf_l2s_count),
    .bw_hold           (bw_hold),
    .bw_mon_part       (bw_mon_part),
    .bw_mon_none       (bw_mon_none),
    .cf_bw_beats       (cf_bw_beats),
    .cf_pf_en          (cf_pf_en),
    .cf_pf_base        (cf_pf_base),
    .cf_pf_limit       (cf_pf_limit),
    .cf_pf_dist        (cf_pf_dist),
    .cf_shadow_pf_en   (cf_shadow_pf_en),
    .cf_shadow_pf_base (cf_shadow_pf_base),
    .cf_shadow_pf_limit(cf_shadow_pf_limit),
    .cf_shadow_pf_dist (cf_shadow_pf_dist),
    .pf_cnt_issue      (pf_cnt_issue),
    .sl_pf_drop        (sl_pf_drop),
    .sl_pf_read        (sl_pf_read),
    .sl_pf_late        (sl_pf_late),
    .cf_pf_count       (cf_pf_count)
);

// Dropped-scrub log checker
module isl_cfg_log_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        cf_scrub_valid,
    input wire        cf_scrub_overflow,
    input wire [15:0] cf_scrub_count,
    input wire        cf_scrub_hit,
    input wire        cf_scrub_clear
);

  // Check that a count is always logged, and that it moves only on a drop or a clear
  a_scrub_armed :
  assert property (@(posedge clk) disable iff (!rst_n) cf_scrub_count != 16'd0 |-> cf_scrub_valid)
  else $error("isl_cfg: dropped scrubs counted with no scrub logged");

  a_scrub_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cf_scrub_overflow |-> cf_scrub_valid)
  else $error("isl_cfg: dropped-scrub OVERFLOW without VALID");

  logic        scrub_quiet_q;
  logic        scrub_grow_q;
  logic        scrub_valid_q;
  logic [15:0] scrub_count_q;

  always_ff @(posedge clk) begin
    scrub_quiet_q <= !cf_scrub_hit && !cf_scrub_clear;
    scrub_grow_q  <= cf_scrub_hit && !cf_scrub_clear && (cf_scrub_count != 16'hFFFF);
    scrub_valid_q <= cf_scrub_valid;
    scrub_count_q <= cf_scrub_count;
  end

  a_scrub_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_quiet_q |-> (cf_scrub_count == scrub_count_q) && (cf_scrub_valid == scrub_valid_q))
  else $error("isl_cfg: dropped-scrub log changed with no drop and no clear");

  a_scrub_grows :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_grow_q |-> cf_scrub_count > scrub_count_q)
  else $error("isl_cfg: dropped scrub not counted");

endmodule

bind isl_cfg_log isl_cfg_log_sva u_isl_cfg_log_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cf_scrub_valid   (cf_scrub_valid),
    .cf_scrub_overflow(cf_scrub_overflow),
    .cf_scrub_count   (cf_scrub_count),
    .cf_scrub_hit     (cf_scrub_hit),
    .cf_scrub_clear   (cf_log_clear[LOG_CORR])
);
