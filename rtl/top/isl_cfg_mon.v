// Occupancy and event monitors

module isl_cfg_mon (
    clk,
    rst_n,
    tp_occ_inc,
    tp_occ_dec,
    of_cnt_offer,
    of_cnt_accept,
    of_cnt_skip,
    bw_mon_part,
    bw_mon_none,
    pf_cnt_issue,
    sl_pf_drop,
    sl_pf_read,
    sl_pf_late,
    cf_l2s_clear,
    cf_bw_clear,
    cf_pf_clear,
    cf_occ,
    cf_l2s_count,
    cf_bw_beats,
    cf_pf_count
);

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  // Counters in register order: L2 stash offers, beats of each partition then of none, and
  // prefetch events
  localparam L2S_COUNTERS = 3;
  localparam BW_COUNTERS = PARTS + 1;
  localparam PF_COUNTERS = 4;
  localparam PF_ISSUED = 0;
  localparam PF_DROPPED = 1;
  localparam PF_READS = 2;
  localparam PF_LATE = 3;
  localparam EVENT_W = 32;

  // Occupancy counter width
  localparam OCC_W = $clog2(P_SLICES * P_SETS * P_WAYS + 1);
  localparam DELTA_W = $clog2(P_SLICES + 1) + 1;

  // Events per counter and cycle, summed over the slices
  localparam L2S_DELTA_W = $clog2(P_SLICES + 1);
  localparam BW_DELTA_W = $clog2(P_SLICES * ((1 << BW_MON_W) - 1) + 1);
  localparam PF_DELTA_W = $clog2(P_SLICES * ((1 << PF_DROP_W) - 1) + 1);

  input wire clk;
  input wire rst_n;

  // Slice and prefetcher events
  input wire [P_SLICES*PARTS-1:0] tp_occ_inc;
  input wire [P_SLICES*PARTS-1:0] tp_occ_dec;
  input wire [P_SLICES-1:0] of_cnt_offer;
  input wire [P_SLICES-1:0] of_cnt_accept;
  input wire [P_SLICES-1:0] of_cnt_skip;
  input wire [P_SLICES*PARTS*BW_MON_W-1:0] bw_mon_part;
  input wire [P_SLICES*BW_MON_W-1:0] bw_mon_none;
  input wire pf_cnt_issue;
  input wire [P_SLICES*PF_DROP_W-1:0] sl_pf_drop;
  input wire [P_SLICES-1:0] sl_pf_read;
  input wire [P_SLICES-1:0] sl_pf_late;

  // Counter writes
  input wire [L2S_COUNTERS-1:0] cf_l2s_clear;
  input wire [BW_COUNTERS-1:0] cf_bw_clear;
  input wire [PF_COUNTERS-1:0] cf_pf_clear;

  // Counts
  output reg [PARTS*OCC_W-1:0] cf_occ;
  output wire [L2S_COUNTERS*EVENT_W-1:0] cf_l2s_count;
  output wire [BW_COUNTERS*EVENT_W-1:0] cf_bw_beats;
  output wire [PF_COUNTERS*EVENT_W-1:0] cf_pf_count;

  // Registered slice events
  reg [P_SLICES*PARTS-1:0] cf_occ_inc_d1;
  reg [P_SLICES*PARTS-1:0] cf_occ_dec_d1;
  reg [L2S_COUNTERS*P_SLICES-1:0] cf_l2s_ev_d1;
  reg cf_pf_issue_d1;
  reg [P_SLICES*PF_DROP_W-1:0] cf_pf_drop_d1;
  reg [P_SLICES-1:0] cf_pf_read_d1;
  reg [P_SLICES-1:0] cf_pf_late_d1;

  integer part;
  integer slice;
  integer counter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_occ_inc_d1  <= {P_SLICES * PARTS{1'b0}};
      cf_occ_dec_d1  <= {P_SLICES * PARTS{1'b0}};
      cf_l2s_ev_d1   <= {L2S_COUNTERS * P_SLICES{1'b0}};
      cf_pf_issue_d1 <= 1'b0;
      cf_pf_drop_d1  <= {P_SLICES * PF_DROP_W{1'b0}};
      cf_pf_read_d1  <= {P_SLICES{1'b0}};
      cf_pf_late_d1  <= {P_SLICES{1'b0}};
    end else begin
      cf_occ_inc_d1  <= tp_occ_inc;
      cf_occ_dec_d1  <= tp_occ_dec;
      cf_l2s_ev_d1   <= {of_cnt_skip, of_cnt_accept, of_cnt_offer};
      cf_pf_issue_d1 <= pf_cnt_issue;
      cf_pf_drop_d1  <= sl_pf_drop;
      cf_pf_read_d1  <= sl_pf_read;
      cf_pf_late_d1  <= sl_pf_late;
    end
  end

  // Compute next occupancy
  reg [DELTA_W-1:0] cf_occ_up;
  reg [DELTA_W-1:0] cf_occ_down;
  reg [PARTS*OCC_W-1:0] cf_occ_next;

  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      cf_occ_up   = {DELTA_W{1'b0}};
      cf_occ_down = {DELTA_W{1'b0}};
      for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
        cf_occ_up   = cf_occ_up + {{(DELTA_W - 1) {1'b0}}, cf_occ_inc_d1[slice*PARTS+part]};
        cf_occ_down = cf_occ_down + {{(DELTA_W - 1) {1'b0}}, cf_occ_dec_d1[slice*PARTS+part]};
      end
      cf_occ_next[part*OCC_W+:OCC_W] = cf_occ[part*OCC_W+:OCC_W] +
          {{(OCC_W - DELTA_W) {1'b0}}, cf_occ_up} - {{(OCC_W - DELTA_W) {1'b0}}, cf_occ_down};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cf_occ <= {PARTS * OCC_W{1'b0}};
    else cf_occ <= cf_occ_next;
  end

  // Sum each counter's events over the slices
  // The beat monitors add the slices' outputs as they arrive, with no register, so that a beat is
  // counted within three cycles of its handshake.
  reg [L2S_COUNTERS*L2S_DELTA_W-1:0] cf_l2s_delta;
  reg [  BW_COUNTERS*BW_DELTA_W-1:0] cf_bw_delta;
  reg [  PF_COUNTERS*PF_DELTA_W-1:0] cf_pf_delta;

  always @* begin
    cf_l2s_delta = {L2S_COUNTERS * L2S_DELTA_W{1'b0}};
    cf_bw_delta = {BW_COUNTERS * BW_DELTA_W{1'b0}};
    cf_pf_delta = {PF_COUNTERS * PF_DELTA_W{1'b0}};
    cf_pf_delta[PF_ISSUED*PF_DELTA_W+:PF_DELTA_W] = {{(PF_DELTA_W - 1) {1'b0}}, cf_pf_issue_d1};
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      for (counter = 0; counter < L2S_COUNTERS; counter = counter + 1) begin
        cf_l2s_delta[counter*L2S_DELTA_W+:L2S_DELTA_W] =
            cf_l2s_delta[counter*L2S_DELTA_W+:L2S_DELTA_W] +
            {{(L2S_DELTA_W - 1) {1'b0}}, cf_l2s_ev_d1[counter*P_SLICES+slice]};
      end
      for (part = 0; part < PARTS; part = part + 1) begin
        cf_bw_delta[part*BW_DELTA_W+:BW_DELTA_W] = cf_bw_delta[part*BW_DELTA_W+:BW_DELTA_W] +
            {{(BW_DELTA_W - BW_MON_W) {1'b0}}, bw_mon_part[(slice*PARTS+part)*BW_MON_W+:BW_MON_W]};
      end
      cf_bw_delta[PARTS*BW_DELTA_W+:BW_DELTA_W] = cf_bw_delta[PARTS*BW_DELTA_W+:BW_DELTA_W] +
          {{(BW_DELTA_W - BW_MON_W) {1'b0}}, bw_mon_none[slice*BW_MON_W+:BW_MON_W]};
      cf_pf_delta[PF_DROPPED*PF_DELTA_W+:PF_DELTA_W] =
          cf_pf_delta[PF_DROPPED*PF_DELTA_W+:PF_DELTA_W] +
          {{(PF_DELTA_W - PF_DROP_W) {1'b0}}, cf_pf_drop_d1[slice*PF_DROP_W+:PF_DROP_W]};
      cf_pf_delta[PF_READS*PF_DELTA_W+:PF_DELTA_W] = cf_pf_delta[PF_READS*PF_DELTA_W+:PF_DELTA_W] +
          {{(PF_DELTA_W - 1) {1'b0}}, cf_pf_read_d1[slice]};
      cf_pf_delta[PF_LATE*PF_DELTA_W+:PF_DELTA_W] = cf_pf_delta[PF_LATE*PF_DELTA_W+:PF_DELTA_W] +
          {{(PF_DELTA_W - 1) {1'b0}}, cf_pf_late_d1[slice]};
    end
  end

  // Count events, each write clearing ahead of the events it meets
  genvar gcount;
  generate
    for (gcount = 0; gcount < L2S_COUNTERS; gcount = gcount + 1) begin : g_l2s
      isl_cfg_count #(
          .COUNT_W(EVENT_W),
          .DELTA_W(L2S_DELTA_W)
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .cf_clear(cf_l2s_clear[gcount]),
          .cf_delta(cf_l2s_delta[gcount*L2S_DELTA_W+:L2S_DELTA_W]),
          .cf_count(cf_l2s_count[gcount*EVENT_W+:EVENT_W])
      );
    end

    for (gcount = 0; gcount < BW_COUNTERS; gcount = gcount + 1) begin : g_bw
      isl_cfg_count #(
          .COUNT_W(EVENT_W),
          .DELTA_W(BW_DELTA_W)
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .cf_clear(cf_bw_clear[gcount]),
          .cf_delta(cf_bw_delta[gcount*BW_DELTA_W+:BW_DELTA_W]),
          .cf_count(cf_bw_beats[gcount*EVENT_W+:EVENT_W])
      );
    end

    for (gcount = 0; gcount < PF_COUNTERS; gcount = gcount + 1) begin : g_pf
      isl_cfg_count #(
          .COUNT_W(EVENT_W),
          .DELTA_W(PF_DELTA_W)
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .cf_clear(cf_pf_clear[gcount]),
          .cf_delta(cf_pf_delta[gcount*PF_DELTA_W+:PF_DELTA_W]),
          .cf_count(cf_pf_count[gcount*EVENT_W+:EVENT_W])
      );
    end
  endgenerate

endmodule
