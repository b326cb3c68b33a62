// Maintenance walker for one slice

module isl_maint_walk (
    clk,
    rst_n,
    wk_start,
    wk_start_op,
    wk_start_range,
    wk_start_set,
    wk_start_way,
    wk_start_base,
    wk_start_limit,
    cf_win_base,
    cf_win_limit,
    wk_active,
    wk_software,
    wk_err_event,
    mt_op_valid,
    fe_mt_ready,
    mt_op,
    mt_set,
    mt_way,
    mt_by_range,
    mt_base,
    mt_limit,
    tp_mt_done,
    tp_mt_set,
    tp_mt_scan,
    tp_mt_ways,
    tp_mt_retry,
    tp_mt_err,
    wc_sweep_req,
    mt_sweep_done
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

  // Ops in flight per slice, and scan results waiting for their actions
  localparam IN_FLIGHT = 8;
  localparam ACT_DEPTH = 8;
  localparam SLOT_W = $clog2(IN_FLIGHT + 1);
  localparam ACT_COUNT_W = $clog2(ACT_DEPTH + 1);
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [SLOT_W-1:0] SLOTS_ALL = IN_FLIGHT;
  localparam [SLOT_W:0] ACT_ROOM = ACT_DEPTH;
  localparam [31:0] SET_LAST_INT = P_SETS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_INT[SET_W-1:0];
  localparam [SET_W-1:0] SET_ONE = 1;
  localparam [P_WAYS-1:0] WAY_ONE = 1;
  localparam WIN_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;
  localparam [WINDOWS-1:0] WIN_ONE = 1;

  // Recorded op: scan flag, set and way
  localparam REC_W = 1 + SET_W + WAY_W;
  localparam ACT_W = SET_W + P_WAYS;

  input wire clk;
  input wire rst_n;

  // Software operation start
  input wire wk_start;
  input wire [MNT_OP_W-1:0] wk_start_op;
  input wire wk_start_range;
  input wire [SET_W-1:0] wk_start_set;
  input wire [WAY_W-1:0] wk_start_way;
  input wire [PAGE_W-1:0] wk_start_base;
  input wire [PAGE_W-1:0] wk_start_limit;

  // Committed window ranges
  input wire [WINDOWS*PAGE_W-1:0] cf_win_base;
  input wire [WINDOWS*PAGE_W-1:0] cf_win_limit;

  // Status to the engine
  output reg wk_active;
  output reg wk_software;
  output reg wk_err_event;

  // Slice maintenance queue
  output reg mt_op_valid;
  input wire fe_mt_ready;
  output reg [MNT_OP_W-1:0] mt_op;
  output reg [SET_W-1:0] mt_set;
  output reg [WAY_W-1:0] mt_way;
  output reg mt_by_range;
  output reg [PAGE_W-1:0] mt_base;
  output reg [PAGE_W-1:0] mt_limit;

  // Slice results, one per op in issue order
  input wire tp_mt_done;
  input wire [SET_W-1:0] tp_mt_set;
  // The scan echo is checked against the recorded op by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire tp_mt_scan;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [P_WAYS-1:0] tp_mt_ways;
  input wire tp_mt_retry;
  input wire tp_mt_err;

  // Window sweeps
  input wire [WINDOWS-1:0] wc_sweep_req;
  output reg [WINDOWS-1:0] mt_sweep_done;

  // Walk state
  reg wk_sweep;
  reg [WIN_W-1:0] wk_win;
  reg wk_scan_left;
  reg [SET_W-1:0] wk_scan_set;
  reg [SLOT_W-1:0] wk_slots;
  reg [SLOT_W-1:0] wk_scans_out;
  reg [WINDOWS-1:0] wk_swept;

  // Action being split into ways
  reg wk_cur_valid;
  reg [SET_W-1:0] wk_cur_set;
  reg [P_WAYS-1:0] wk_cur_ways;

  // Queues
  wire wk_act_push;
  wire wk_act_pop;
  wire [ACT_W-1:0] wk_act_head;
  wire wk_act_empty;
  wire [ACT_COUNT_W-1:0] wk_act_count;
  wire wk_retry_push;
  wire wk_retry_pop;
  wire [REC_W-1:0] wk_retry_head;
  wire wk_retry_empty;
  wire wk_sent;
  wire [REC_W-1:0] wk_sent_head;

  // Queue fullness cannot be reached because every entry holds a slot or a reservation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wk_act_full;
  wire wk_retry_full;
  wire wk_sent_full;
  wire wk_sent_empty;
  wire [SLOT_W-1:0] wk_retry_count;
  wire [SLOT_W-1:0] wk_sent_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the next way of the current action
  wire wk_way_any;
  wire [WAY_W-1:0] wk_way_idx;
  wire [P_WAYS-1:0] wk_way_onehot;

  isl_prio_enc #(
      .N(P_WAYS)
  ) u_way_pick (
      .pe_vec   (wk_cur_ways),
      .pe_any   (wk_way_any),
      .pe_idx   (wk_way_idx),
      .pe_onehot(wk_way_onehot)
  );

  // Choose the next op: retries, then actions, then scans
  wire wk_out_free = !mt_op_valid || fe_mt_ready;
  wire wk_slot_free = (wk_slots != SLOTS_ALL);
  wire [SLOT_W:0] wk_act_held = {{(SLOT_W + 1 - ACT_COUNT_W) {1'b0}}, wk_act_count};
  wire wk_act_room = (wk_act_held + {1'b0, wk_scans_out}) < ACT_ROOM;
  wire wk_load_retry = wk_out_free && !wk_retry_empty;
  wire wk_load_action = wk_out_free && wk_retry_empty && wk_cur_valid && wk_way_any && wk_slot_free;
  wire wk_load_scan = wk_out_free && wk_retry_empty && !wk_load_action && wk_active &&
      wk_scan_left && wk_slot_free && (wk_sweep || wk_act_room);
  wire wk_load_new = wk_load_action || wk_load_scan;

  wire [P_WAYS-1:0] wk_cur_left = wk_cur_ways & ~(wk_load_action ? wk_way_onehot : {P_WAYS{1'b0}});

  // Take the next scan result when the current action is used up
  assign wk_act_pop = !wk_act_empty && (!wk_cur_valid || (wk_cur_left == {P_WAYS{1'b0}}));

  // Decode results against the ops sent
  wire wk_rec_scan = wk_sent_head[REC_W-1];
  wire wk_final = tp_mt_done && !tp_mt_retry;
  assign wk_retry_push = tp_mt_done && tp_mt_retry;
  assign wk_act_push = wk_final && wk_rec_scan && !wk_sweep && (tp_mt_ways != {P_WAYS{1'b0}});
  assign wk_retry_pop = wk_load_retry;
  assign wk_sent = mt_op_valid && fe_mt_ready;

  isl_fifo #(
      .WIDTH(ACT_W),
      .DEPTH(ACT_DEPTH)
  ) u_actions (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (wk_act_push),
      .fifo_push_data({tp_mt_set, tp_mt_ways}),
      .fifo_pop      (wk_act_pop),
      .fifo_pop_data (wk_act_head),
      .fifo_full     (wk_act_full),
      .fifo_empty    (wk_act_empty),
      .fifo_count    (wk_act_count)
  );

  isl_fifo #(
      .WIDTH(REC_W),
      .DEPTH(IN_FLIGHT)
  ) u_retries (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (wk_retry_push),
      .fifo_push_data(wk_sent_head),
      .fifo_pop      (wk_retry_pop),
      .fifo_pop_data (wk_retry_head),
      .fifo_full     (wk_retry_full),
      .fifo_empty    (wk_retry_empty),
      .fifo_count    (wk_retry_count)
  );

  isl_fifo #(
      .WIDTH(REC_W),
      .DEPTH(IN_FLIGHT)
  ) u_sent (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (wk_sent),
      .fifo_push_data({mt_by_range, mt_set, mt_way}),
      .fifo_pop      (tp_mt_done),
      .fifo_pop_data (wk_sent_head),
      .fifo_full     (wk_sent_full),
      .fifo_empty    (wk_sent_empty),
      .fifo_count    (wk_sent_count)
  );

  // Find a window waiting for its sweep
  wire [WINDOWS-1:0] wk_sweep_wait = wc_sweep_req & ~wk_swept;
  wire wk_sweep_any;
  wire [WIN_W-1:0] wk_sweep_win;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOWS-1:0] wk_sweep_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  isl_prio_enc #(
      .N(WINDOWS)
  ) u_sweep_pick (
      .pe_vec   (wk_sweep_wait),
      .pe_any   (wk_sweep_any),
      .pe_idx   (wk_sweep_win),
      .pe_onehot(wk_sweep_onehot)
  );

  wire wk_sweep_start = !wk_active && !wk_start && wk_sweep_any;
  wire wk_idle_next = wk_active && !wk_scan_left && (wk_slots == {SLOT_W{1'b0}}) &&
      wk_act_empty && !wk_cur_valid;

  // Track the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_active <= 1'b0;
      wk_software <= 1'b0;
      wk_sweep <= 1'b0;
      wk_win <= {WIN_W{1'b0}};
      wk_scan_left <= 1'b0;
      wk_scan_set <= {SET_W{1'b0}};
      mt_op <= MNT_NONE;
      mt_base <= {PAGE_W{1'b0}};
      mt_limit <= {PAGE_W{1'b0}};
    end else if (wk_start) begin
      wk_active <= 1'b1;
      wk_software <= 1'b1;
      wk_sweep <= 1'b0;
      wk_scan_left <= wk_start_range;
      wk_scan_set <= {SET_W{1'b0}};
      mt_op <= wk_start_op;
      mt_base <= wk_start_range ? wk_start_base : {PAGE_W{1'b0}};
      mt_limit <= wk_start_range ? wk_start_limit : {PAGE_W{1'b1}};
    end else if (wk_sweep_start) begin
      wk_active <= 1'b1;
      wk_software <= 1'b0;
      wk_sweep <= 1'b1;
      wk_win <= wk_sweep_win;
      wk_scan_left <= 1'b1;
      wk_scan_set <= {SET_W{1'b0}};
      mt_op <= MNT_WIN_SWEEP;
      mt_base <= cf_win_base[wk_sweep_win*PAGE_W+:PAGE_W];
      mt_limit <= cf_win_limit[wk_sweep_win*PAGE_W+:PAGE_W];
    end else begin
      if (wk_load_scan) begin
        wk_scan_set  <= wk_scan_set + SET_ONE;
        wk_scan_left <= (wk_scan_set != SET_LAST);
      end
      if (wk_idle_next) begin
        wk_active   <= 1'b0;
        wk_software <= 1'b0;
        wk_sweep    <= 1'b0;
      end
    end
  end

  // Report the end of a sweep once, until the slice drops its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_sweep_done <= {WINDOWS{1'b0}};
      wk_swept <= {WINDOWS{1'b0}};
    end else begin
      mt_sweep_done <= {WINDOWS{1'b0}};
      if (wk_idle_next && wk_sweep) mt_sweep_done[wk_win] <= 1'b1;
      wk_swept <= (wk_swept & wc_sweep_req) |
          ((wk_idle_next && wk_sweep) ? (WIN_ONE << wk_win) : {WINDOWS{1'b0}});
    end
  end

  // Split actions into ways
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_cur_valid <= 1'b0;
      wk_cur_set   <= {SET_W{1'b0}};
      wk_cur_ways  <= {P_WAYS{1'b0}};
    end else if (wk_start && !wk_start_range) begin
      wk_cur_valid <= 1'b1;
      wk_cur_set   <= wk_start_set;
      wk_cur_ways  <= WAY_ONE << wk_start_way;
    end else if (wk_act_pop) begin
      wk_cur_valid <= 1'b1;
      wk_cur_set   <= wk_act_head[ACT_W-1-:SET_W];
      wk_cur_ways  <= wk_act_head[P_WAYS-1:0];
    end else begin
      wk_cur_ways <= wk_cur_left;
      if (wk_cur_left == {P_WAYS{1'b0}}) wk_cur_valid <= 1'b0;
    end
  end

  // Count slots and outstanding scans
  wire wk_scan_final = wk_final && wk_rec_scan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_slots <= {SLOT_W{1'b0}};
      wk_scans_out <= {SLOT_W{1'b0}};
    end else begin
      wk_slots <= wk_slots + (wk_load_new ? SLOT_ONE : {SLOT_W{1'b0}}) -
          (wk_final ? SLOT_ONE : {SLOT_W{1'b0}});
      wk_scans_out <= wk_scans_out + (wk_load_scan ? SLOT_ONE : {SLOT_W{1'b0}}) -
          (wk_scan_final ? SLOT_ONE : {SLOT_W{1'b0}});
    end
  end

  // Load the op register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_op_valid <= 1'b0;
      mt_set <= {SET_W{1'b0}};
      mt_way <= {WAY_W{1'b0}};
      mt_by_range <= 1'b0;
    end else if (wk_load_retry) begin
      mt_op_valid <= 1'b1;
      {mt_by_range, mt_set, mt_way} <= wk_retry_head;
    end else if (wk_load_action) begin
      mt_op_valid <= 1'b1;
      mt_by_range <= 1'b0;
      mt_set <= wk_cur_set;
      mt_way <= wk_way_idx;
    end else if (wk_load_scan) begin
      mt_op_valid <= 1'b1;
      mt_by_range <= 1'b1;
      mt_set <= wk_scan_set;
      mt_way <= {WAY_W{1'b0}};
    end else if (fe_mt_ready) begin
      mt_op_valid <= 1'b0;
    end
  end

  // Flag errors reported by the slice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_err_event <= 1'b0;
    end else begin
      wk_err_event <= wk_final && tp_mt_err;
    end
  end

endmodule
