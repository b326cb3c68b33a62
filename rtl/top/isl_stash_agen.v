// Stash beat address generator

module isl_stash_agen (
    clk,
    rst_n,
    ag_load,
    ag_step,
    ag_start_addr,
    ag_start_len,
    ag_start_size,
    ag_start_burst,
    ag_start_wrap,
    ag_active,
    ag_line,
    ag_lanes,
    ag_slice,
    ag_last,
    ag_emit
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

  localparam [2:0] SIZE_MAX = 3'd6;
  localparam [6:0] BYTE_ONE = 7'd1;
  localparam [PAGE_OFS_W-1:0] OFS_ONE = 1;
  localparam [7:0] BEATS_ONE = 8'd1;

  input clk;
  input rst_n;
  input ag_load;
  input ag_step;
  input [P_PA-1:0] ag_start_addr;
  input [7:0] ag_start_len;
  input [2:0] ag_start_size;
  input [1:0] ag_start_burst;
  input [PAGE_OFS_W-1:0] ag_start_wrap;
  output reg ag_active;
  output [LINE_W-1:0] ag_line;
  output reg [LINE_BYTES-1:0] ag_lanes;
  output reg [SLICE_W-1:0] ag_slice;
  output ag_last;
  output ag_emit;

  // Hold the current beat, the next one and the burst shape
  reg [LINE_W-1:0] ag_cur_line;
  reg [PAGE_OFS_W-1:0] ag_nxt_ofs;
  reg [7:0] ag_beats_left;
  reg [2:0] ag_size;
  reg [1:0] ag_burst;
  reg [PAGE_OFS_W-1:0] ag_wrap;

  wire ag_advance = ag_load || (ag_active && ag_step);

  wire [P_PA-1:0] ag_new_addr;
  wire [2:0] ag_new_size_raw;
  wire [2:0] ag_new_size;
  wire [1:0] ag_new_burst;
  wire [PAGE_OFS_W-1:0] ag_new_wrap;
  wire [6:0] ag_new_bytes;
  wire [PAGE_OFS_W-1:0] ag_new_aligned;
  wire [PAGE_OFS_W-1:0] ag_new_incr;
  reg [PAGE_OFS_W-1:0] ag_new_nxt;
  wire [5:0] ag_new_lane_lo;
  wire [6:0] ag_new_lane_hi;
  wire [SLICE_W-1:0] ag_new_slice;
  reg [LINE_BYTES-1:0] ag_new_lanes;

  integer i;

  // Select the beat that becomes current
  assign ag_new_addr = ag_load ? ag_start_addr : {ag_cur_line[LINE_W-1:PAGE_OFS_W-LINE_OFS_W], ag_nxt_ofs};
  assign ag_new_size_raw = ag_load ? ag_start_size : ag_size;
  assign ag_new_size = (ag_new_size_raw > SIZE_MAX) ? SIZE_MAX : ag_new_size_raw;
  assign ag_new_burst = ag_load ? ag_start_burst : ag_burst;
  assign ag_new_wrap = ag_load ? ag_start_wrap : ag_wrap;

  // Step within the 4 KiB page, as AXI bursts never cross it
  assign ag_new_bytes = BYTE_ONE << ag_new_size;
  assign ag_new_aligned = ag_new_addr[PAGE_OFS_W-1:0] & ~({{(PAGE_OFS_W - 7) {1'b0}}, ag_new_bytes} - OFS_ONE);
  assign ag_new_incr = ag_new_aligned + {{(PAGE_OFS_W - 7) {1'b0}}, ag_new_bytes};

  always @* begin
    case (ag_new_burst)
      AXI_BURST_FIXED: ag_new_nxt = ag_new_addr[PAGE_OFS_W-1:0];
      AXI_BURST_WRAP: ag_new_nxt = (ag_new_aligned & ~ag_new_wrap) | (ag_new_incr & ag_new_wrap);
      default: ag_new_nxt = ag_new_incr;
    endcase
  end

  // Decode byte lanes of the beat
  assign ag_new_lane_lo = ag_new_addr[5:0];
  assign ag_new_lane_hi = {1'b0, ag_new_aligned[5:0]} + ag_new_bytes;

  always @* begin
    for (i = 0; i < LINE_BYTES; i = i + 1) begin
      ag_new_lanes[i] = (i >= ag_new_lane_lo) && (i < ag_new_lane_hi);
    end
  end

  // Hash the line to its slice
  isl_slice_hash #(
      .P_SLICES(P_SLICES),
      .P_PA    (P_PA)
  ) u_hash (
      .hash_line (ag_new_addr[P_PA-1:LINE_OFS_W]),
      .hash_slice(ag_new_slice)
  );

  // Load a burst or move to the next beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_active <= 1'b0;
      ag_cur_line <= {LINE_W{1'b0}};
      ag_nxt_ofs <= {PAGE_OFS_W{1'b0}};
      ag_beats_left <= 8'd0;
      ag_size <= 3'd0;
      ag_burst <= AXI_BURST_INCR;
      ag_wrap <= {PAGE_OFS_W{1'b0}};
      ag_lanes <= {LINE_BYTES{1'b0}};
      ag_slice <= {SLICE_W{1'b0}};
    end else begin
      if (ag_advance) begin
        ag_cur_line <= ag_new_addr[P_PA-1:LINE_OFS_W];
        ag_nxt_ofs <= ag_new_nxt;
        ag_size <= ag_new_size;
        ag_burst <= ag_new_burst;
        ag_wrap <= ag_new_wrap;
        ag_lanes <= ag_new_lanes;
        ag_slice <= ag_new_slice;
        ag_beats_left <= ag_load ? ag_start_len : ag_beats_left - BEATS_ONE;
      end
      if (ag_load) begin
        ag_active <= 1'b1;
      end else if (ag_active && ag_step && ag_last) begin
        ag_active <= 1'b0;
      end
    end
  end

  // Flush the line buffer when the next beat leaves the line
  assign ag_line = ag_cur_line;
  assign ag_last = (ag_beats_left == 8'd0);
  assign ag_emit = ag_last || (ag_nxt_ofs[PAGE_OFS_W-1:LINE_OFS_W] != ag_cur_line[PAGE_OFS_W-LINE_OFS_W-1:0]);

endmodule
