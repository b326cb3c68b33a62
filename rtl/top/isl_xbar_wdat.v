// Crossbar write data path

module isl_xbar_wdat (
    clk,
    rst_n,
    wdat_valid,
    wdat_home,
    wdat_beat,
    wdat_last,
    wdat_poison,
    wdat_data,
    xb_wd_valid,
    xb_wd_core,
    xb_wd_home,
    xb_wd_beat,
    xb_wd_last,
    xb_wd_poison,
    xb_wd_data,
    xw_bad,
    xw_bad_home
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

  // Beat RAM per core, two beats for every REQ and SNP credit
  localparam BEATS = 2 * (REQ_CREDITS + SNP_CREDITS);
  localparam PTR_W = $clog2(BEATS);
  localparam COUNT_W = $clog2(BEATS + 1);
  localparam [PTR_W-1:0] PTR_LAST = BEATS - 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // Head queue in flops, deep enough to refill at one beat per cycle
  localparam HEAD_BEATS = 3;
  localparam HEAD_PTR_W = 2;
  localparam HEAD_CNT_W = 2;
  localparam [HEAD_PTR_W-1:0] HEAD_LAST = HEAD_BEATS - 1;
  localparam [HEAD_PTR_W-1:0] HEAD_PTR_ONE = 1;
  localparam [HEAD_CNT_W-1:0] HEAD_FULL = HEAD_BEATS;
  localparam [HEAD_CNT_W-1:0] HEAD_CNT_ONE = 1;

  // Beat fields as stored
  localparam WD_W = HOME_W + 3 + BEAT_BITS;
  localparam DATA_LSB = 0;
  localparam POISON_LSB = DATA_LSB + BEAT_BITS;
  localparam LAST_LSB = POISON_LSB + 1;
  localparam BEAT_LSB = LAST_LSB + 1;
  localparam HOME_LSB = BEAT_LSB + 1;
  localparam SLICE_LSB = HOME_LSB + HOME_LOCAL_W;
  localparam BODY_W = WD_W - SLICE_W;
  localparam [SLICE_W:0] SLICE_COUNT = P_SLICES;

  input wire clk;
  input wire rst_n;

  // Core write data ports
  input wire [P_CORES-1:0] wdat_valid;
  input wire [P_CORES*HOME_W-1:0] wdat_home;
  input wire [P_CORES-1:0] wdat_beat;
  input wire [P_CORES-1:0] wdat_last;
  input wire [P_CORES-1:0] wdat_poison;
  input wire [P_CORES*BEAT_BITS-1:0] wdat_data;

  // Slice write data ports
  output reg [P_SLICES-1:0] xb_wd_valid;
  output reg [P_SLICES*CORE_W-1:0] xb_wd_core;
  output wire [P_SLICES*HOME_LOCAL_W-1:0] xb_wd_home;
  output wire [P_SLICES-1:0] xb_wd_beat;
  output wire [P_SLICES-1:0] xb_wd_last;
  output wire [P_SLICES-1:0] xb_wd_poison;
  output wire [P_SLICES*BEAT_BITS-1:0] xb_wd_data;

  // Beats dropped because their home names no slice
  output reg [P_CORES-1:0] xw_bad;
  output reg [P_CORES*HOME_W-1:0] xw_bad_home;

  // Queue heads and pops
  wire [P_CORES-1:0] xb_head_valid;
  wire [P_CORES*WD_W-1:0] xb_head_beat;
  wire [P_CORES*SLICE_W-1:0] xb_head_slice;
  wire [P_CORES*P_SLICES-1:0] xb_head_gnt;

  // Queue occupancy, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_CORES*COUNT_W-1:0] xb_wd_stored;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar core;
  genvar slice;

  generate
    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      wire    [      WD_W-1:0] in_beat;
      reg     [     PTR_W-1:0] wr_ptr;
      reg     [     PTR_W-1:0] rd_ptr;
      reg     [   COUNT_W-1:0] ram_count;
      reg                      ram_reading;
      wire    [      WD_W-1:0] ram_beat;
      reg     [      WD_W-1:0] head_mem    [0:HEAD_BEATS-1];
      reg     [HEAD_PTR_W-1:0] head_rd;
      reg     [HEAD_PTR_W-1:0] head_wr;
      reg     [HEAD_CNT_W-1:0] head_count;
      wire                     head_valid;
      wire    [      WD_W-1:0] head_beat;
      wire                     pop;
      integer                  gnt_slice;
      reg                      gnt_any;

      assign in_beat = {
        wdat_home[core*HOME_W+:HOME_W],
        wdat_beat[core],
        wdat_last[core],
        wdat_poison[core],
        wdat_data[core*BEAT_BITS+:BEAT_BITS]
      };

      // Drop a beat naming a slice that does not exist
      wire in_slice_ok = ({1'b0, wdat_home[core*HOME_W+HOME_LOCAL_W+:SLICE_W]} < SLICE_COUNT);
      wire in_valid = wdat_valid[core] && in_slice_ok;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xw_bad[core] <= 1'b0;
          xw_bad_home[core*HOME_W+:HOME_W] <= {HOME_W{1'b0}};
        end else begin
          xw_bad[core] <= wdat_valid[core] && !in_slice_ok;
          xw_bad_home[core*HOME_W+:HOME_W] <= wdat_home[core*HOME_W+:HOME_W];
        end
      end

      // A beat skips the RAM only when nothing older is stored or being read
      wire bypass = in_valid && (ram_count == {COUNT_W{1'b0}}) && !ram_reading &&
          (head_count != HEAD_FULL);
      wire ram_write = in_valid && !bypass;

      // Refill the head queue from registered state only, to keep the arbiter off the RAM address
      wire ram_read = (ram_count != {COUNT_W{1'b0}}) &&
          ({1'b0, head_count} + {{HEAD_CNT_W{1'b0}}, ram_reading} < {1'b0, HEAD_FULL});

      isl_ram_2p #(
          .DEPTH(BEATS),
          .WIDTH(WD_W)
      ) u_beats (
          .clk    (clk),
          .wr_en  (ram_write),
          .wr_addr(wr_ptr),
          .wr_data(in_beat),
          .rd_en  (ram_read),
          .rd_addr(rd_ptr),
          .rd_data(ram_beat)
      );

      // Advance RAM pointers and count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= {PTR_W{1'b0}};
          rd_ptr <= {PTR_W{1'b0}};
          ram_count <= {COUNT_W{1'b0}};
          ram_reading <= 1'b0;
        end else begin
          if (ram_write) wr_ptr <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + PTR_ONE;
          if (ram_read) rd_ptr <= (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + PTR_ONE;
          ram_count <= ram_count + (ram_write ? COUNT_ONE : {COUNT_W{1'b0}}) -
              (ram_read ? COUNT_ONE : {COUNT_W{1'b0}});
          ram_reading <= ram_read;
        end
      end

      // Fill and drain the head queue
      always @(posedge clk) begin
        if (ram_reading) head_mem[head_wr] <= ram_beat;
        else if (bypass) head_mem[head_wr] <= in_beat;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_rd <= {HEAD_PTR_W{1'b0}};
          head_wr <= {HEAD_PTR_W{1'b0}};
          head_count <= {HEAD_CNT_W{1'b0}};
        end else begin
          if (ram_reading || bypass) begin
            head_wr <= (head_wr == HEAD_LAST) ? {HEAD_PTR_W{1'b0}} : head_wr + HEAD_PTR_ONE;
          end
          if (pop) head_rd <= (head_rd == HEAD_LAST) ? {HEAD_PTR_W{1'b0}} : head_rd + HEAD_PTR_ONE;
          head_count <= head_count + ((ram_reading || bypass) ? HEAD_CNT_ONE : {HEAD_CNT_W{1'b0}}) -
              (pop ? HEAD_CNT_ONE : {HEAD_CNT_W{1'b0}});
        end
      end

      assign head_valid = (head_count != {HEAD_CNT_W{1'b0}});
      assign head_beat = (head_rd == HEAD_LAST) ? head_mem[HEAD_BEATS-1] :
          (head_rd == HEAD_PTR_ONE) ? head_mem[1] : head_mem[0];

      always @* begin
        gnt_any = 1'b0;
        for (gnt_slice = 0; gnt_slice < P_SLICES; gnt_slice = gnt_slice + 1)
        gnt_any = gnt_any | xb_head_gnt[core*P_SLICES+gnt_slice];
      end

      assign pop = gnt_any;

      assign xb_head_valid[core] = head_valid;
      assign xb_head_beat[core*WD_W+:WD_W] = head_beat;
      assign xb_head_slice[core*SLICE_W+:SLICE_W] = head_beat[SLICE_LSB+:SLICE_W];
      assign xb_wd_stored[core*COUNT_W+:COUNT_W] = ram_count;
    end
  endgenerate

  // Arbitrate per slice over cores
  reg [P_SLICES*BODY_W-1:0] xb_wd_body;

  generate
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin : g_slice
      wire    [P_CORES-1:0] arb_req;
      wire    [P_CORES-1:0] arb_gnt;
      wire                  take = |arb_gnt;
      reg     [ BODY_W-1:0] pick_body;
      reg     [ CORE_W-1:0] pick_core;
      integer               pick;

      for (core = 0; core < P_CORES; core = core + 1) begin : g_req
        assign arb_req[core] = xb_head_valid[core] &&
            (xb_head_slice[core*SLICE_W+:SLICE_W] == slice);
        assign xb_head_gnt[core*P_SLICES+slice] = arb_gnt[core];
      end

      isl_rr_arb #(
          .N(P_CORES)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .arb_req    (arb_req),
          .arb_gnt    (arb_gnt),
          .arb_advance(take)
      );

      // Select the granted beat
      always @* begin
        pick_body = {BODY_W{1'b0}};
        pick_core = {CORE_W{1'b0}};
        for (pick = 0; pick < P_CORES; pick = pick + 1) begin
          if (arb_gnt[pick]) begin
            pick_body = pick_body | xb_head_beat[pick*WD_W+:BODY_W];
            pick_core = pick_core | pick[CORE_W-1:0];
          end
        end
      end

      // Load the slice output register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xb_wd_valid[slice] <= 1'b0;
          xb_wd_core[slice*CORE_W+:CORE_W] <= {CORE_W{1'b0}};
        end else begin
          xb_wd_valid[slice] <= take;
          if (take) xb_wd_core[slice*CORE_W+:CORE_W] <= pick_core;
        end
      end

      always @(posedge clk) begin
        if (take) xb_wd_body[slice*BODY_W+:BODY_W] <= pick_body;
      end

      assign xb_wd_home[slice*HOME_LOCAL_W+:HOME_LOCAL_W] =
          xb_wd_body[slice*BODY_W+HOME_LSB+:HOME_LOCAL_W];
      assign xb_wd_beat[slice] = xb_wd_body[slice*BODY_W+BEAT_LSB];
      assign xb_wd_last[slice] = xb_wd_body[slice*BODY_W+LAST_LSB];
      assign xb_wd_poison[slice] = xb_wd_body[slice*BODY_W+POISON_LSB];
      assign xb_wd_data[slice*BEAT_BITS+:BEAT_BITS] = xb_wd_body[slice*BODY_W+DATA_LSB+:BEAT_BITS];
    end
  endgenerate

endmodule
