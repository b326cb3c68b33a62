// Maintenance and reconfiguration engine

module isl_maint (
    clk,
    rst_n,
    cf_mnt_start,
    cf_mnt_op,
    cf_mnt_range,
    cf_mnt_slice,
    cf_mnt_set,
    cf_mnt_way,
    cf_mnt_base,
    cf_mnt_limit,
    cf_win_base,
    cf_win_limit,
    mt_busy,
    mt_done,
    mt_err,
    mt_slice_busy,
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
    wc_open_ready,
    mt_open_go,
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

  input wire clk;
  input wire rst_n;

  // Operation from the configuration block
  input wire cf_mnt_start;
  input wire [MNT_OP_W-1:0] cf_mnt_op;
  input wire cf_mnt_range;
  input wire [SLICE_W-1:0] cf_mnt_slice;
  input wire [SET_W-1:0] cf_mnt_set;
  input wire [WAY_W-1:0] cf_mnt_way;
  input wire [PAGE_W-1:0] cf_mnt_base;
  input wire [PAGE_W-1:0] cf_mnt_limit;
  input wire [WINDOWS*PAGE_W-1:0] cf_win_base;
  input wire [WINDOWS*PAGE_W-1:0] cf_win_limit;

  // Status to the configuration block
  output wire mt_busy;
  output reg mt_done;
  output reg mt_err;

  // Work in progress per slice, for the prefetch queues
  output reg [P_SLICES-1:0] mt_slice_busy;

  // Slice maintenance queues and results
  output wire [P_SLICES-1:0] mt_op_valid;
  input wire [P_SLICES-1:0] fe_mt_ready;
  output wire [P_SLICES*MNT_OP_W-1:0] mt_op;
  output wire [P_SLICES*SET_W-1:0] mt_set;
  output wire [P_SLICES*WAY_W-1:0] mt_way;
  output wire [P_SLICES-1:0] mt_by_range;
  output wire [P_SLICES*PAGE_W-1:0] mt_base;
  output wire [P_SLICES*PAGE_W-1:0] mt_limit;
  input wire [P_SLICES-1:0] tp_mt_done;
  input wire [P_SLICES*SET_W-1:0] tp_mt_set;
  input wire [P_SLICES-1:0] tp_mt_scan;
  input wire [P_SLICES*P_WAYS-1:0] tp_mt_ways;
  input wire [P_SLICES-1:0] tp_mt_retry;
  input wire [P_SLICES-1:0] tp_mt_err;

  // Window sequencing
  input wire [P_SLICES*WINDOWS-1:0] wc_open_ready;
  output reg [WINDOWS-1:0] mt_open_go;
  input wire [P_SLICES*WINDOWS-1:0] wc_sweep_req;
  output wire [P_SLICES*WINDOWS-1:0] mt_sweep_done;

  wire [P_SLICES-1:0] mt_wk_start;
  wire [P_SLICES-1:0] mt_wk_active;
  wire [P_SLICES-1:0] mt_wk_software;
  wire [P_SLICES-1:0] mt_wk_err;

  reg mt_run;
  reg mt_err_seen;

  // Start the walkers an operation concerns
  genvar slice;

  generate
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_walk
      assign mt_wk_start[slice] = cf_mnt_start && (cf_mnt_range || (cf_mnt_slice == slice));

      isl_maint_walk #(
          .P_CORES(P_CORES),
          .P_SLICES(P_SLICES),
          .P_SETS(P_SETS),
          .P_WAYS(P_WAYS),
          .P_MSHRS(P_MSHRS),
          .P_WBS(P_WBS),
          .P_WATS(P_WATS),
          .P_SNPS(P_SNPS),
          .P_WAITS(P_WAITS),
          .P_GRANTS(P_GRANTS),
          .P_PA(P_PA)
      ) u_walk (
          .clk(clk),
          .rst_n(rst_n),
          .wk_start(mt_wk_start[slice]),
          .wk_start_op(cf_mnt_op),
          .wk_start_range(cf_mnt_range),
          .wk_start_set(cf_mnt_set),
          .wk_start_way(cf_mnt_way),
          .wk_start_base(cf_mnt_base),
          .wk_start_limit(cf_mnt_limit),
          .cf_win_base(cf_win_base),
          .cf_win_limit(cf_win_limit),
          .wk_active(mt_wk_active[slice]),
          .wk_software(mt_wk_software[slice]),
          .wk_err_event(mt_wk_err[slice]),
          .mt_op_valid(mt_op_valid[slice]),
          .fe_mt_ready(fe_mt_ready[slice]),
          .mt_op(mt_op[slice*MNT_OP_W+:MNT_OP_W]),
          .mt_set(mt_set[slice*SET_W+:SET_W]),
          .mt_way(mt_way[slice*WAY_W+:WAY_W]),
          .mt_by_range(mt_by_range[slice]),
          .mt_base(mt_base[slice*PAGE_W+:PAGE_W]),
          .mt_limit(mt_limit[slice*PAGE_W+:PAGE_W]),
          .tp_mt_done(tp_mt_done[slice]),
          .tp_mt_set(tp_mt_set[slice*SET_W+:SET_W]),
          .tp_mt_scan(tp_mt_scan[slice]),
          .tp_mt_ways(tp_mt_ways[slice*P_WAYS+:P_WAYS]),
          .tp_mt_retry(tp_mt_retry[slice]),
          .tp_mt_err(tp_mt_err[slice]),
          .wc_sweep_req(wc_sweep_req[slice*WINDOWS+:WINDOWS]),
          .mt_sweep_done(mt_sweep_done[slice*WINDOWS+:WINDOWS])
      );
    end
  endgenerate

  // Finish the operation when every walker it started is idle
  wire mt_finish = mt_run && !(|mt_wk_software);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_run <= 1'b0;
      mt_err_seen <= 1'b0;
      mt_done <= 1'b0;
      mt_err <= 1'b0;
    end else begin
      mt_done <= mt_finish;
      mt_err  <= mt_finish && (mt_err_seen || (|mt_wk_err));
      if (cf_mnt_start) begin
        mt_run <= 1'b1;
        mt_err_seen <= 1'b0;
      end else if (mt_finish) begin
        mt_run <= 1'b0;
        mt_err_seen <= 1'b0;
      end else if (|mt_wk_err) begin
        mt_err_seen <= 1'b1;
      end
    end
  end

  assign mt_busy = mt_run || mt_done || (|mt_wk_active);

  // Hold each slice busy from start to DONE, or while its walker has work
  // A slice whose walker finishes early stays busy until the last walker is idle, so no slice
  // takes a prefetch before software can read DONE.
  reg [P_SLICES-1:0] mt_op_slices;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_op_slices  <= {P_SLICES{1'b0}};
      mt_slice_busy <= {P_SLICES{1'b0}};
    end else begin
      if (cf_mnt_start) mt_op_slices <= mt_wk_start;
      else if (mt_finish) mt_op_slices <= {P_SLICES{1'b0}};
      mt_slice_busy <= mt_wk_start | (mt_op_slices & {P_SLICES{!mt_finish}}) | mt_wk_active;
    end
  end

  // Release the range recall once every slice is ready
  reg [WINDOWS-1:0] mt_go_sent;
  reg [WINDOWS-1:0] mt_all_ready;
  reg [WINDOWS-1:0] mt_any_ready;
  integer win;
  integer ready_slice;

  always @* begin
    mt_all_ready = {WINDOWS{1'b1}};
    mt_any_ready = {WINDOWS{1'b0}};
    for (ready_slice = 0; ready_slice < P_SLICES; ready_slice = ready_slice + 1) begin
      mt_all_ready = mt_all_ready & wc_open_ready[ready_slice*WINDOWS+:WINDOWS];
      mt_any_ready = mt_any_ready | wc_open_ready[ready_slice*WINDOWS+:WINDOWS];
    end
  end

  // A slice drops its ready a cycle or two after the pulse, so the pulse is held off until
  // every ready has fallen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_open_go <= {WINDOWS{1'b0}};
      mt_go_sent <= {WINDOWS{1'b0}};
    end else begin
      for (win = 0; win < WINDOWS; win = win + 1) begin
        mt_open_go[win] <= mt_all_ready[win] && !mt_go_sent[win];
        if (mt_all_ready[win] && !mt_go_sent[win]) mt_go_sent[win] <= 1'b1;
        else if (!mt_any_ready[win]) mt_go_sent[win] <= 1'b0;
      end
    end
  end

endmodule
