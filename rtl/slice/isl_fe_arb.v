// Front-end slot arbiter

module isl_fe_arb (
    clk,
    rst_n,
    fe_alive,
    ms_in_valid,
    ms_in_set,
    sn_cp_valid,
    sn_cp_set,
    wb_wd_valid,
    wb_wd_set,
    dc_sc_valid,
    dc_sc_set,
    fe_wt_rp_valid,
    fe_wt_rp_stash,
    fe_wt_rp_claim,
    fe_wt_rp_addr,
    fe_mt_empty,
    fe_mt_set,
    fe_st_empty,
    fe_st_set,
    fe_st_behind_p0,
    fe_rq_empty,
    fe_rq_addr,
    fe_rq_claim,
    fe_rq_behind_p0,
    fe_rq_next_valid,
    fe_rq2_addr,
    fe_rq2_claim,
    fe_rq2_behind_p0,
    fe_wt_free_any,
    fe_room_ok,
    fe_ms_open,
    fe_hist_valid,
    fe_hist_set,
    fe_hist_stash,
    fe_sa_hold,
    fe_pf_go,
    fe_pf_set,
    fe_in_hold,
    fe_init_active,
    fe_init_set,
    fe_init_win_p0,
    fe_in_win_p0,
    fe_cp_win_p0,
    fe_wd_win_p0,
    fe_sc_win_p0,
    fe_rp_win_p0,
    fe_mt_win_p0,
    fe_st_win_p0,
    fe_rq_win_p0,
    fe_rq_take2,
    fe_rq_divert,
    fe_rq_sel_behind,
    fe_pf_win_p0,
    fe_issue_p0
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

  localparam [31:0] SET_LAST_INT = P_SETS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_INT[SET_W-1:0];
  localparam [SET_W-1:0] SET_ONE = 1;
  localparam INIT_PHASE_W = 3;
  localparam [INIT_PHASE_W-1:0] INIT_SKIP = 3'd4;
  localparam [INIT_PHASE_W-1:0] INIT_PHASE_ONE = 3'd1;
  localparam STARVE_W = 3;
  localparam [STARVE_W-1:0] STARVE_MAX = 3'd7;
  localparam [STARVE_W-1:0] STARVE_ONE = 3'd1;

  input wire clk;
  input wire rst_n;
  input wire fe_alive;

  // Completions
  input wire ms_in_valid;
  input wire [SET_W-1:0] ms_in_set;
  input wire sn_cp_valid;
  input wire [SET_W-1:0] sn_cp_set;
  input wire wb_wd_valid;
  input wire [SET_W-1:0] wb_wd_set;
  input wire dc_sc_valid;
  input wire [SET_W-1:0] dc_sc_set;

  // Replay, maintenance, stash and core request heads
  input wire fe_wt_rp_valid;
  input wire fe_wt_rp_stash;
  input wire fe_wt_rp_claim;
  input wire [LINE_W-1:0] fe_wt_rp_addr;
  input wire fe_mt_empty;
  input wire [SET_W-1:0] fe_mt_set;
  input wire fe_st_empty;
  input wire [SET_W-1:0] fe_st_set;
  input wire fe_st_behind_p0;
  input wire fe_rq_empty;
  input wire [LINE_W-1:0] fe_rq_addr;
  input wire fe_rq_claim;
  input wire fe_rq_behind_p0;
  input wire fe_rq_next_valid;
  input wire [LINE_W-1:0] fe_rq2_addr;
  input wire fe_rq2_claim;
  input wire fe_rq2_behind_p0;

  // Room for the op
  input wire fe_wt_free_any;
  input wire fe_room_ok;
  input wire fe_ms_open;

  // Ops in P1 to P4
  input wire [3:0] fe_hist_valid;
  input wire [4*SET_W-1:0] fe_hist_set;
  input wire [3:0] fe_hist_stash;

  // Stash recall acknowledgment waiting
  input wire fe_sa_hold;

  // Prefetch head, and a fill cancelled at P5
  input wire fe_pf_go;
  input wire [SET_W-1:0] fe_pf_set;
  input wire fe_in_hold;

  // Tag walk
  output reg fe_init_active;
  output reg [SET_W-1:0] fe_init_set;

  // Winners
  output wire fe_init_win_p0;
  output wire fe_in_win_p0;
  output wire fe_cp_win_p0;
  output wire fe_wd_win_p0;
  output wire fe_sc_win_p0;
  output wire fe_rp_win_p0;
  output wire fe_mt_win_p0;
  output wire fe_st_win_p0;
  output wire fe_rq_win_p0;
  output wire fe_rq_take2;
  output wire fe_rq_divert;
  output wire fe_rq_sel_behind;
  output wire fe_pf_win_p0;
  output wire fe_issue_p0;

  reg [INIT_PHASE_W-1:0] fe_init_phase;
  reg fe_st_turn;
  reg [STARVE_W-1:0] fe_mt_starve;
  reg fe_rq_set_held_p0;
  integer hist;

  wire fe_in_block_p0;
  wire fe_cp_block_p0;
  wire fe_wd_block_p0;
  wire fe_sc_block_p0;
  wire fe_mt_block_p0;
  wire fe_st_block_p0;
  wire fe_rq_block_p0;
  wire fe_rq2_block_p0;
  wire fe_pf_block_p0;
  wire fe_any_want_p0;
  wire fe_serve_p0;
  wire fe_in_cand_p0;
  wire fe_cp_cand_p0;
  wire fe_wd_cand_p0;
  wire fe_sc_cand_p0;
  wire fe_rp_cand_p0;
  wire fe_mt_cand_p0;
  wire fe_st_cand_p0;
  wire fe_rq_cand_p0;
  wire fe_rq2_cand_p0;
  wire fe_rq_any_cand_p0;
  wire fe_done_any_p0;
  wire fe_mt_force_p0;
  wire fe_upper_p0;
  wire fe_rp_yield_p0;
  wire fe_rp_go_p0;

  // Check bank and set rules per candidate
  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_in_chk (
      .chk_set       (ms_in_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_in_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_cp_chk (
      .chk_set       (sn_cp_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_cp_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_wd_chk (
      .chk_set       (wb_wd_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_wd_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_sc_chk (
      .chk_set       (dc_sc_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_sc_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_mt_chk (
      .chk_set       (fe_mt_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_mt_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_st_chk (
      .chk_set       (fe_st_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_st_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_rq_chk (
      .chk_set       (fe_rq_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_rq_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_rq2_chk (
      .chk_set       (fe_rq2_addr[SET_W-1:0]),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_rq2_block_p0)
  );

  isl_fe_bank_chk #(
      .SET_BITS(SET_W)
  ) u_pf_chk (
      .chk_set       (fe_pf_set),
      .chk_hist_valid(fe_hist_valid),
      .chk_hist_set  (fe_hist_set),
      .chk_hist_stash(fe_hist_stash),
      .chk_block     (fe_pf_block_p0)
  );

  // Find candidates
  // A request to a line with parked ops needs no pipeline slot, because it
  // goes straight into its wait-buffer slot behind them. A read that could
  // miss waits at the head while the MSHR gate is shut, like a head held by
  // the bank rules, so it meets its entry at P4 instead of parking.
  assign fe_serve_p0 = fe_alive && !fe_init_active;
  // An install waits while P5 cancels a fill, because that fill's set is open to issue now
  assign fe_in_cand_p0 = fe_serve_p0 && ms_in_valid && !fe_in_block_p0 && !fe_in_hold;
  assign fe_cp_cand_p0 = fe_serve_p0 && sn_cp_valid && !fe_cp_block_p0;
  assign fe_wd_cand_p0 = fe_serve_p0 && wb_wd_valid && !fe_wd_block_p0;
  assign fe_sc_cand_p0 = fe_serve_p0 && dc_sc_valid && !fe_sc_block_p0;
  assign fe_rp_cand_p0 = fe_serve_p0 && fe_wt_rp_valid && (fe_ms_open || !fe_wt_rp_claim) &&
      !(fe_wt_rp_stash && fe_sa_hold);
  assign fe_mt_cand_p0 = fe_serve_p0 && !fe_mt_empty && !fe_mt_block_p0;
  assign fe_st_cand_p0 = fe_serve_p0 && !fe_st_empty && fe_wt_free_any &&
      (fe_st_behind_p0 || (!fe_st_block_p0 && !fe_sa_hold));
  assign fe_rq_cand_p0 = fe_serve_p0 && !fe_rq_empty && fe_wt_free_any &&
      (fe_rq_behind_p0 || (!fe_rq_block_p0 && fe_room_ok && (fe_ms_open || !fe_rq_claim)));

  // Let the next request pass a head held by the bank or set rules
  // Only a request to another line with no waiting op passes, which keeps
  // per-line order. Parks already reorder requests to different lines.
  assign fe_rq2_cand_p0 = fe_serve_p0 && !fe_rq_empty && fe_rq_next_valid && fe_wt_free_any &&
      fe_room_ok && fe_rq_block_p0 && !fe_rq_behind_p0 && !fe_rq2_block_p0 &&
      !fe_rq2_behind_p0 && (fe_rq2_addr != fe_rq_addr) && (fe_ms_open || !fe_rq2_claim);
  assign fe_rq_any_cand_p0 = fe_rq_cand_p0 || fe_rq2_cand_p0;

  // Grant one op by priority
  // Completions go first because they free entries and never park. Maintenance
  // takes idle slots and jumps ahead of replays and requests after seven
  // slots without a turn. A core replay takes turns with stash requests like
  // a new core request, since blocked requests also replay.
  assign fe_done_any_p0 = fe_in_cand_p0 || fe_cp_cand_p0 || fe_wd_cand_p0 || fe_sc_cand_p0;
  assign fe_mt_force_p0 = fe_mt_cand_p0 && (fe_mt_starve == STARVE_MAX);
  assign fe_rp_yield_p0 = fe_st_cand_p0 && fe_st_turn && !fe_wt_rp_stash;
  assign fe_rp_go_p0 = fe_rp_cand_p0 && !fe_rp_yield_p0;
  assign fe_upper_p0 = fe_done_any_p0 || fe_mt_force_p0 || fe_rp_go_p0;

  assign fe_init_win_p0 = fe_alive && fe_init_active && (fe_init_phase != INIT_SKIP);
  assign fe_in_win_p0 = fe_in_cand_p0;
  assign fe_cp_win_p0 = fe_cp_cand_p0 && !fe_in_cand_p0;
  assign fe_wd_win_p0 = fe_wd_cand_p0 && !fe_in_cand_p0 && !fe_cp_cand_p0;
  assign fe_sc_win_p0 = fe_sc_cand_p0 && !fe_in_cand_p0 && !fe_cp_cand_p0 && !fe_wd_cand_p0;
  assign fe_rp_win_p0 = fe_rp_go_p0 && !fe_done_any_p0 && !fe_mt_force_p0;
  assign fe_st_win_p0 = fe_st_cand_p0 && !fe_upper_p0 && (!fe_rq_any_cand_p0 || fe_st_turn);
  assign fe_rq_win_p0 = fe_rq_any_cand_p0 && !fe_upper_p0 && (!fe_st_cand_p0 || !fe_st_turn);
  assign fe_mt_win_p0 = fe_mt_cand_p0 && !fe_done_any_p0 &&
      (fe_mt_force_p0 || !(fe_rp_cand_p0 || fe_st_cand_p0 || fe_rq_any_cand_p0));

  // Give a prefetch only a slot that no other source wants
  assign fe_any_want_p0 = ms_in_valid || sn_cp_valid || wb_wd_valid || dc_sc_valid ||
      fe_wt_rp_valid || !fe_mt_empty || !fe_st_empty || !fe_rq_empty;
  assign fe_pf_win_p0 = fe_serve_p0 && fe_pf_go && !fe_pf_block_p0 && !fe_any_want_p0;

  // Select the head or the second request
  assign fe_rq_take2 = fe_rq_win_p0 && !fe_rq_cand_p0;
  assign fe_rq_sel_behind = fe_rq_behind_p0 && !fe_rq_take2;

  assign fe_issue_p0 = fe_init_win_p0 || fe_done_any_p0 || fe_rp_win_p0 || fe_mt_win_p0 ||
      (fe_st_win_p0 && !fe_st_behind_p0) || (fe_rq_win_p0 && !fe_rq_sel_behind) || fe_pf_win_p0;

  // Find a held set for the head
  always @* begin
    fe_rq_set_held_p0 = 1'b0;
    for (hist = 0; hist < 4; hist = hist + 1) begin
      if (fe_hist_valid[hist] && (fe_hist_set[hist*SET_W+:SET_W] == fe_rq_addr[SET_W-1:0])) begin
        fe_rq_set_held_p0 = 1'b1;
      end
    end
  end

  // Move a head held only by the bank rules into the wait buffer
  // It then replays with the ready slots instead of holding the requests
  // behind it. No stage holds its set and no replay of its line starts now,
  // which means no older op on its line is in flight. A later request to the
  // line queues behind its slot.
  assign fe_rq_divert = fe_serve_p0 && !fe_rq_empty && fe_wt_free_any && fe_rq_block_p0 &&
      !fe_rq_behind_p0 && !fe_rq_set_held_p0 && !fe_rq_win_p0 && !fe_st_win_p0 &&
      !(fe_rp_win_p0 && (fe_wt_rp_addr == fe_rq_addr));

  // Track fairness and the maintenance share
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_st_turn   <= 1'b0;
      fe_mt_starve <= {STARVE_W{1'b0}};
    end else begin

      if (fe_st_win_p0) fe_st_turn <= 1'b0;
      else if (fe_rq_win_p0 || (fe_rp_win_p0 && !fe_wt_rp_stash)) fe_st_turn <= 1'b1;

      if (fe_mt_win_p0) fe_mt_starve <= {STARVE_W{1'b0}};
      else if (fe_serve_p0 && !fe_mt_empty && fe_mt_starve != STARVE_MAX)
        fe_mt_starve <= fe_mt_starve + STARVE_ONE;
    end
  end

  // Walk every set after reset
  // The walk goes through the sets in order, so every fourth op after an op
  // uses its bank. Skipping every fifth cycle keeps the tag bank rule without
  // a compare, which keeps the set counter off the arbitration path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_init_active <= 1'b1;
      fe_init_set    <= {SET_W{1'b0}};
      fe_init_phase  <= {INIT_PHASE_W{1'b0}};
    end else if (fe_alive && fe_init_active) begin
      fe_init_phase <= (fe_init_phase == INIT_SKIP) ? {INIT_PHASE_W{1'b0}} :
          fe_init_phase + INIT_PHASE_ONE;
      if (fe_init_win_p0) begin
        fe_init_set <= fe_init_set + SET_ONE;
        if (fe_init_set == SET_LAST) fe_init_active <= 1'b0;
      end
    end
  end

endmodule
