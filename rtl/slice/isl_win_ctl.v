// Read-only window controller

module isl_win_ctl (
    clk,
    rst_n,
    tp_act_win_base,
    tp_act_win_limit,
    tp_act_win_en,
    ms_free,
    sn_free,
    tp_gt_free,
    mt_open_go,
    mt_sweep_done,
    wc_win_state,
    wc_win_recalled,
    wc_open_ready,
    wc_sweep_req,
    wc_rs_valid,
    sn_rs_ready,
    wc_rs_op,
    wc_rs_win,
    wc_rs_base,
    wc_rs_limit,
    sn_rs_done,
    sn_rs_win,
    wc_win_wake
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

  localparam WIN_IDX_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  // Cycles of OPENING before the snapshot, so that every op decided under the old state has
  // left P5 and shows in the free vectors.
  localparam WIN_SETTLE = 4;
  localparam SETTLE_W = $clog2(WIN_SETTLE + 1);
  localparam [SETTLE_W-1:0] SETTLE_LAST = WIN_SETTLE - 1;
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;

  // Steps of a transition
  localparam PH_W = 3;
  localparam [PH_W-1:0] PH_IDLE = 3'd0;
  localparam [PH_W-1:0] PH_SETTLE = 3'd1;
  localparam [PH_W-1:0] PH_DRAIN = 3'd2;
  localparam [PH_W-1:0] PH_READY = 3'd3;
  localparam [PH_W-1:0] PH_SEND = 3'd4;
  localparam [PH_W-1:0] PH_WAIT = 3'd5;
  localparam [PH_W-1:0] PH_SWEEP = 3'd6;

  input wire clk;
  input wire rst_n;

  // Active window set
  input wire [WINDOWS*PAGE_W-1:0] tp_act_win_base;
  input wire [WINDOWS*PAGE_W-1:0] tp_act_win_limit;
  input wire [WINDOWS-1:0] tp_act_win_en;

  // Entries in use
  input wire [P_MSHRS-1:0] ms_free;
  input wire [P_SNPS-1:0] sn_free;
  input wire [P_GRANTS-1:0] tp_gt_free;

  // Engine handshakes
  input wire [WINDOWS-1:0] mt_open_go;
  input wire [WINDOWS-1:0] mt_sweep_done;
  output wire [WINDOWS*WIN_ST_W-1:0] wc_win_state;
  output wire [WINDOWS-1:0] wc_win_recalled;
  output wire [WINDOWS-1:0] wc_open_ready;
  output wire [WINDOWS-1:0] wc_sweep_req;

  // Range snoop request
  output reg wc_rs_valid;
  input wire sn_rs_ready;
  output reg [SNP_OP_W-1:0] wc_rs_op;
  output reg [WIN_IDX_W-1:0] wc_rs_win;
  output reg [PAGE_W-1:0] wc_rs_base;
  output reg [PAGE_W-1:0] wc_rs_limit;
  input wire sn_rs_done;
  input wire [WIN_IDX_W-1:0] sn_rs_win;

  // Parked write release
  output reg wc_win_wake;

  // Window registers
  reg [WINDOWS*WIN_ST_W-1:0] wc_state;
  reg [WINDOWS*PH_W-1:0] wc_phase;
  reg [WINDOWS*SETTLE_W-1:0] wc_settle;
  reg [WINDOWS-1:0] wc_recalled;
  reg [WINDOWS*P_MSHRS-1:0] wc_snap_ms;
  reg [WINDOWS*P_SNPS-1:0] wc_snap_sn;
  reg [WINDOWS*P_GRANTS-1:0] wc_snap_gt;

  // Range snoop channel
  reg wc_rs_busy;
  wire wc_rs_pick_any;
  wire [WIN_IDX_W-1:0] wc_rs_pick;
  wire [WINDOWS-1:0] wc_rs_want;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOWS-1:0] wc_rs_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wc_rs_load;
  wire [WINDOWS-1:0] wc_rs_issue;
  wire [WINDOWS-1:0] wc_closed_now;

  genvar w;

  // Pick the lowest window with a range snoop to send
  // Each window sends one range snoop per transition, so a fixed order cannot starve the other.
  generate
    for (w = 0; w < WINDOWS; w = w + 1) begin : g_want
      assign wc_rs_want[w] = (wc_phase[w*PH_W+:PH_W] == PH_SEND);
    end
  endgenerate

  isl_prio_enc #(
      .N(WINDOWS)
  ) u_rs_pick (
      .pe_vec   (wc_rs_want),
      .pe_any   (wc_rs_pick_any),
      .pe_idx   (wc_rs_pick),
      .pe_onehot(wc_rs_onehot)
  );

  // Send one range snoop at a time, from load to its completion
  assign wc_rs_load = wc_rs_pick_any && !wc_rs_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_rs_valid <= 1'b0;
      wc_rs_busy  <= 1'b0;
      wc_rs_op    <= SNP_RANGE_RECALL;
      wc_rs_win   <= {WIN_IDX_W{1'b0}};
      wc_rs_base  <= {PAGE_W{1'b0}};
      wc_rs_limit <= {PAGE_W{1'b0}};
    end else begin
      if (wc_rs_load) begin
        wc_rs_valid <= 1'b1;
        wc_rs_busy <= 1'b1;
        wc_rs_win <= wc_rs_pick;
        wc_rs_op    <= (wc_state[wc_rs_pick*WIN_ST_W+:WIN_ST_W] == WIN_CLOSING) ?
            SNP_RANGE_INV : SNP_RANGE_RECALL;
        wc_rs_base <= tp_act_win_base[wc_rs_pick*PAGE_W+:PAGE_W];
        wc_rs_limit <= tp_act_win_limit[wc_rs_pick*PAGE_W+:PAGE_W];
      end else if (wc_rs_valid && sn_rs_ready) begin
        wc_rs_valid <= 1'b0;
      end
      if (sn_rs_done) begin
        wc_rs_busy <= 1'b0;
      end
    end
  end

  // Wake parked writes as a window closes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_win_wake <= 1'b0;
    end else begin
      wc_win_wake <= (wc_closed_now != {WINDOWS{1'b0}});
    end
  end

  generate
    for (w = 0; w < WINDOWS; w = w + 1) begin : g_win
      wire [WIN_ST_W-1:0] state = wc_state[w*WIN_ST_W+:WIN_ST_W];
      wire [PH_W-1:0] phase = wc_phase[w*PH_W+:PH_W];
      wire [SETTLE_W-1:0] settle = wc_settle[w*SETTLE_W+:SETTLE_W];
      wire [P_MSHRS-1:0] snap_ms = wc_snap_ms[w*P_MSHRS+:P_MSHRS];
      wire [P_SNPS-1:0] snap_sn = wc_snap_sn[w*P_SNPS+:P_SNPS];
      wire [P_GRANTS-1:0] snap_gt = wc_snap_gt[w*P_GRANTS+:P_GRANTS];
      wire [P_MSHRS-1:0] left_ms = snap_ms & ~ms_free;
      wire [P_SNPS-1:0] left_sn = snap_sn & ~sn_free;
      wire [P_GRANTS-1:0] left_gt = snap_gt & ~tp_gt_free;
      wire drained = (left_ms == {P_MSHRS{1'b0}}) && (left_sn == {P_SNPS{1'b0}}) &&
          (left_gt == {P_GRANTS{1'b0}});
      wire rs_done_here = sn_rs_done && (sn_rs_win == w[WIN_IDX_W-1:0]) && (phase == PH_WAIT);

      // Start a transition in the cycle the enable changes
      // A change that arrives during a transition waits for it to end.
      wire start_open = (state == WIN_CLOSED) && tp_act_win_en[w];
      wire start_close = (state == WIN_OPEN) && !tp_act_win_en[w];

      assign wc_rs_issue[w] = wc_rs_load && (wc_rs_pick == w[WIN_IDX_W-1:0]);
      assign wc_closed_now[w] = rs_done_here && (state == WIN_CLOSING);

      // Show the new state at once, so the tag pipeline refuses writes from this cycle
      assign wc_win_state[w*WIN_ST_W+:WIN_ST_W] = start_open ? WIN_OPENING :
          start_close ? WIN_CLOSING : state;
      assign wc_win_recalled[w] = wc_recalled[w];
      assign wc_open_ready[w] = (phase == PH_READY);
      assign wc_sweep_req[w] = (phase == PH_SWEEP);

      // Step through the transition
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wc_state[w*WIN_ST_W+:WIN_ST_W] <= WIN_CLOSED;
          wc_phase[w*PH_W+:PH_W] <= PH_IDLE;
          wc_settle[w*SETTLE_W+:SETTLE_W] <= {SETTLE_W{1'b0}};
          wc_recalled[w] <= 1'b0;
        end else begin
          case (phase)
            PH_IDLE: begin
              if (start_open) begin
                wc_state[w*WIN_ST_W+:WIN_ST_W] <= WIN_OPENING;
                wc_phase[w*PH_W+:PH_W] <= PH_SETTLE;
                wc_settle[w*SETTLE_W+:SETTLE_W] <= {SETTLE_W{1'b0}};
              end else if (start_close) begin
                wc_state[w*WIN_ST_W+:WIN_ST_W] <= WIN_CLOSING;
                wc_phase[w*PH_W+:PH_W] <= PH_SEND;
                wc_recalled[w] <= 1'b0;
              end
            end
            PH_SETTLE: begin
              wc_settle[w*SETTLE_W+:SETTLE_W] <= settle + SETTLE_ONE;
              if (settle == SETTLE_LAST) begin
                wc_phase[w*PH_W+:PH_W] <= PH_DRAIN;
              end
            end
            PH_DRAIN: begin
              if (drained) begin
                wc_phase[w*PH_W+:PH_W] <= PH_READY;
              end
            end
            PH_READY: begin
              if (mt_open_go[w]) begin
                wc_phase[w*PH_W+:PH_W] <= PH_SEND;
              end
            end
            PH_SEND: begin
              if (wc_rs_issue[w]) begin
                wc_phase[w*PH_W+:PH_W] <= PH_WAIT;
              end
            end
            PH_WAIT: begin
              if (rs_done_here && (state == WIN_OPENING)) begin
                wc_phase[w*PH_W+:PH_W] <= PH_SWEEP;
                wc_recalled[w] <= 1'b1;
              end else if (rs_done_here) begin
                wc_state[w*WIN_ST_W+:WIN_ST_W] <= WIN_CLOSED;
                wc_phase[w*PH_W+:PH_W] <= PH_IDLE;
              end
            end
            PH_SWEEP: begin
              if (mt_sweep_done[w]) begin
                wc_state[w*WIN_ST_W+:WIN_ST_W] <= WIN_OPEN;
                wc_phase[w*PH_W+:PH_W] <= PH_IDLE;
              end
            end
            default: begin
              wc_phase[w*PH_W+:PH_W] <= PH_IDLE;
            end
          endcase
        end
      end

      // Take the snapshot of entries in use, then clear each as it is seen free
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wc_snap_ms[w*P_MSHRS+:P_MSHRS] <= {P_MSHRS{1'b0}};
          wc_snap_sn[w*P_SNPS+:P_SNPS] <= {P_SNPS{1'b0}};
          wc_snap_gt[w*P_GRANTS+:P_GRANTS] <= {P_GRANTS{1'b0}};
        end else if ((phase == PH_SETTLE) && (settle == SETTLE_LAST)) begin
          wc_snap_ms[w*P_MSHRS+:P_MSHRS] <= ~ms_free;
          wc_snap_sn[w*P_SNPS+:P_SNPS] <= ~sn_free;
          wc_snap_gt[w*P_GRANTS+:P_GRANTS] <= ~tp_gt_free;
        end else begin
          wc_snap_ms[w*P_MSHRS+:P_MSHRS] <= left_ms;
          wc_snap_sn[w*P_SNPS+:P_SNPS] <= left_sn;
          wc_snap_gt[w*P_GRANTS+:P_GRANTS] <= left_gt;
        end
      end
    end
  endgenerate

endmodule
