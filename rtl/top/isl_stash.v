// Stash port

module isl_stash (
    clk,
    rst_n,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    st_sw_valid,
    st_sw_ready,
    st_sw_addr,
    st_sw_data,
    st_sw_mask,
    st_sw_pin,
    st_sw_part,
    st_sw_tag,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err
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

  localparam TXN_W = $clog2(STASH_OUTSTANDING);
  localparam AWQ_DEPTH = 4;
  localparam SWQ_DEPTH = 4;

  // Lay out AW queue entries
  localparam AWQ_ADDR_LSB = 0;
  localparam AWQ_LEN_LSB = AWQ_ADDR_LSB + P_PA;
  localparam AWQ_SIZE_LSB = AWQ_LEN_LSB + 8;
  localparam AWQ_BURST_LSB = AWQ_SIZE_LSB + 3;
  localparam AWQ_WRAP_LSB = AWQ_BURST_LSB + 2;
  localparam AWQ_PIN_LSB = AWQ_WRAP_LSB + PAGE_OFS_W;
  localparam AWQ_PART_LSB = AWQ_PIN_LSB + 1;
  localparam AWQ_L2_LSB = AWQ_PART_LSB + PART_W;
  localparam AWQ_CORE_LSB = AWQ_L2_LSB + 1;
  localparam AWQ_TXN_LSB = AWQ_CORE_LSB + STASH_CORE_W;
  localparam AWQ_W = AWQ_TXN_LSB + TXN_W;

  // Lay out line write queue entries
  localparam SWQ_ADDR_LSB = 0;
  localparam SWQ_DATA_LSB = SWQ_ADDR_LSB + LINE_W;
  localparam SWQ_MASK_LSB = SWQ_DATA_LSB + LINE_BITS;
  localparam SWQ_PIN_LSB = SWQ_MASK_LSB + LINE_BYTES;
  localparam SWQ_PART_LSB = SWQ_PIN_LSB + 1;
  localparam SWQ_TAG_LSB = SWQ_PART_LSB + PART_W;
  localparam SWQ_W = SWQ_TAG_LSB + STAG_PART_LSB;

  localparam [PAGE_OFS_W-1:0] OFS_ONE = 1;
  localparam [31:0] CORES_INT = P_CORES;
  localparam [STASH_CORE_W:0] CORE_COUNT = CORES_INT[STASH_CORE_W:0];

  input clk;
  input rst_n;
  input s_awvalid;
  output s_awready;
  input [STASH_ID_W-1:0] s_awid;
  input [P_PA-1:0] s_awaddr;
  input [7:0] s_awlen;
  input [2:0] s_awsize;
  input [1:0] s_awburst;
  input [STASH_USER_W-1:0] s_awuser;
  input s_wvalid;
  output s_wready;
  input [STASH_DATA_W-1:0] s_wdata;
  input [STASH_STRB_W-1:0] s_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // The beat count ends the burst, and the checker compares WLAST with it.
  input s_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output s_bvalid;
  input s_bready;
  output [STASH_ID_W-1:0] s_bid;
  output [1:0] s_bresp;
  output [P_SLICES-1:0] st_sw_valid;
  input [P_SLICES-1:0] st_sw_ready;
  output [P_SLICES*LINE_W-1:0] st_sw_addr;
  output [P_SLICES*LINE_BITS-1:0] st_sw_data;
  output [P_SLICES*LINE_BYTES-1:0] st_sw_mask;
  output [P_SLICES-1:0] st_sw_pin;
  output [P_SLICES*PART_W-1:0] st_sw_part;
  output [P_SLICES*STASH_TAG_W-1:0] st_sw_tag;
  input [P_SLICES-1:0] tp_sa_valid;
  input [P_SLICES*STASH_TAG_W-1:0] tp_sa_tag;
  input [P_SLICES-1:0] tp_sa_err;

  // Keep ports closed until the first edge after reset
  reg st_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_run <= 1'b0;
    else st_run <= 1'b1;
  end

  // Declare the beat address signals
  wire ag_load;
  wire ag_active;
  wire [LINE_W-1:0] ag_line;
  wire [LINE_BYTES-1:0] ag_lanes;
  wire [SLICE_W-1:0] ag_slice;
  wire ag_last;
  wire ag_emit;
  wire w_fire;

  // Accept AW and allocate its transaction
  wire tx_free_any;
  wire [TXN_W-1:0] tx_free_idx;
  wire awq_full;
  wire awq_empty;
  wire [AWQ_W-1:0] awq_push_data;
  wire [AWQ_W-1:0] awq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue occupancy is not needed here.
  wire [$clog2(AWQ_DEPTH+1)-1:0] awq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire aw_fire;
  wire [PAGE_OFS_W-1:0] aw_wrap;
  wire [2:0] aw_size;

  assign s_awready = st_run && !awq_full && tx_free_any;
  assign aw_fire = s_awvalid && s_awready;

  // WRAP lengths are 2, 4, 8 or 16 beats, so the wrap mask is the length above the size bits.
  // Sizes above 64 bytes are taken as 64 bytes here too, as in the address generator.
  assign aw_size = (s_awsize > 3'd6) ? 3'd6 : s_awsize;
  assign aw_wrap = ({{(PAGE_OFS_W - 4) {1'b0}}, s_awlen[3:0]} << aw_size) |
      ((OFS_ONE << aw_size) - OFS_ONE);

  // Decode the L2 stash hint, which a core number beyond the block turns off
  wire [STASH_CORE_W-1:0] aw_core = s_awuser[AWUSER_CORE_LSB+:STASH_CORE_W];
  wire aw_l2 = s_awuser[AWUSER_L2] && ({1'b0, aw_core} < CORE_COUNT);

  assign awq_push_data = {
    tx_free_idx,
    aw_l2 ? aw_core : {STASH_CORE_W{1'b0}},
    aw_l2,
    s_awuser[AWUSER_PART_LSB+:PART_W],
    s_awuser[AWUSER_PIN],
    aw_wrap,
    s_awburst,
    s_awsize,
    s_awlen,
    s_awaddr
  };

  isl_fifo #(
      .WIDTH(AWQ_W),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (aw_fire),
      .fifo_push_data(awq_push_data),
      .fifo_pop      (ag_load),
      .fifo_pop_data (awq_head),
      .fifo_full     (awq_full),
      .fifo_empty    (awq_empty),
      .fifo_count    (awq_count)
  );

  // Generate beat addresses
  assign ag_load = !awq_empty && (!ag_active || (w_fire && ag_last));

  isl_stash_agen #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) u_agen (
      .clk           (clk),
      .rst_n         (rst_n),
      .ag_load       (ag_load),
      .ag_step       (w_fire),
      .ag_start_addr (awq_head[AWQ_ADDR_LSB+:P_PA]),
      .ag_start_len  (awq_head[AWQ_LEN_LSB+:8]),
      .ag_start_size (awq_head[AWQ_SIZE_LSB+:3]),
      .ag_start_burst(awq_head[AWQ_BURST_LSB+:2]),
      .ag_start_wrap (awq_head[AWQ_WRAP_LSB+:PAGE_OFS_W]),
      .ag_active     (ag_active),
      .ag_line       (ag_line),
      .ag_lanes      (ag_lanes),
      .ag_slice      (ag_slice),
      .ag_last       (ag_last),
      .ag_emit       (ag_emit)
  );

  // Hold hint and tag of the burst
  reg cur_pin;
  reg [PART_W-1:0] cur_part;
  reg cur_l2;
  reg [STASH_CORE_W-1:0] cur_core;
  reg [TXN_W-1:0] cur_txn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_pin  <= 1'b0;
      cur_part <= {PART_W{1'b0}};
      cur_l2   <= 1'b0;
      cur_core <= {STASH_CORE_W{1'b0}};
      cur_txn  <= {TXN_W{1'b0}};
    end else if (ag_load) begin
      cur_pin  <= awq_head[AWQ_PIN_LSB];
      cur_part <= awq_head[AWQ_PART_LSB+:PART_W];
      cur_l2   <= awq_head[AWQ_L2_LSB];
      cur_core <= awq_head[AWQ_CORE_LSB+:STASH_CORE_W];
      cur_txn  <= awq_head[AWQ_TXN_LSB+:TXN_W];
    end
  end

  // Accept a beat only when the queue of its slice has room
  wire [P_SLICES-1:0] swq_full;
  wire [P_SLICES-1:0] swq_empty;
  wire [P_SLICES-1:0] slice_onehot;
  wire slice_full;

  genvar s;
  generate
    for (s = 0; s < P_SLICES; s = s + 1) begin : g_slice_sel
      assign slice_onehot[s] = (ag_slice == s);
    end
  endgenerate

  assign slice_full = |(swq_full & slice_onehot);
  assign s_wready = st_run && ag_active && !slice_full;
  assign w_fire = s_wvalid && s_wready;

  // Merge the beat into the line buffer
  reg buf_valid;
  reg [LINE_BITS-1:0] buf_data;
  reg [LINE_BYTES-1:0] buf_mask;
  wire [LINE_BYTES-1:0] beat_mask;
  wire [LINE_BYTES-1:0] merged_mask;
  reg [LINE_BITS-1:0] merged_data;
  wire line_push;

  integer b;

  assign beat_mask   = s_wstrb & ag_lanes;
  assign merged_mask = (buf_valid ? buf_mask : {LINE_BYTES{1'b0}}) | beat_mask;

  always @* begin
    for (b = 0; b < LINE_BYTES; b = b + 1) begin
      merged_data[b*8+:8] = beat_mask[b] ? s_wdata[b*8+:8] : buf_data[b*8+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid <= 1'b0;
      buf_mask  <= {LINE_BYTES{1'b0}};
    end else if (w_fire) begin
      buf_valid <= !ag_emit;
      buf_mask  <= merged_mask;
    end
  end

  always @(posedge clk) begin
    if (w_fire) buf_data <= merged_data;
  end

  // A line with no strobe set is dropped here and never counted.
  assign line_push = w_fire && ag_emit && (|merged_mask);

  // Queue line writes per slice
  // The queue keeps the partition once, and the tag takes its top field from there.
  wire [SWQ_W-1:0] swq_push_data;
  wire [STAG_PART_LSB-1:0] line_tag;

  assign line_tag[STAG_TXN_LSB+:STASH_TXN_W] = cur_txn;
  assign line_tag[STAG_L2] = cur_l2;
  assign line_tag[STAG_CORE_LSB+:STASH_CORE_W] = cur_core;
  assign swq_push_data = {line_tag, cur_part, cur_pin, merged_mask, merged_data, ag_line};

  generate
    for (s = 0; s < P_SLICES; s = s + 1) begin : g_swq
      wire [SWQ_W-1:0] swq_head;
      /* verilator lint_off UNUSEDSIGNAL */
      // Queue occupancy is not needed here.
      wire [$clog2(SWQ_DEPTH+1)-1:0] swq_count;
      /* verilator lint_on UNUSEDSIGNAL */

      isl_fifo #(
          .WIDTH(SWQ_W),
          .DEPTH(SWQ_DEPTH)
      ) u_swq (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_push     (line_push && slice_onehot[s]),
          .fifo_push_data(swq_push_data),
          .fifo_pop      (st_sw_valid[s] && st_sw_ready[s]),
          .fifo_pop_data (swq_head),
          .fifo_full     (swq_full[s]),
          .fifo_empty    (swq_empty[s]),
          .fifo_count    (swq_count)
      );

      assign st_sw_valid[s] = !swq_empty[s];
      assign st_sw_addr[s*LINE_W+:LINE_W] = swq_head[SWQ_ADDR_LSB+:LINE_W];
      assign st_sw_data[s*LINE_BITS+:LINE_BITS] = swq_head[SWQ_DATA_LSB+:LINE_BITS];
      assign st_sw_mask[s*LINE_BYTES+:LINE_BYTES] = swq_head[SWQ_MASK_LSB+:LINE_BYTES];
      assign st_sw_pin[s] = swq_head[SWQ_PIN_LSB];
      assign st_sw_part[s*PART_W+:PART_W] = swq_head[SWQ_PART_LSB+:PART_W];
      assign st_sw_tag[s*STASH_TAG_W+:STASH_TAG_W] = {
        swq_head[SWQ_PART_LSB+:PART_W], swq_head[SWQ_TAG_LSB+:STAG_PART_LSB]
      };
    end
  endgenerate

  // Track lines and return B
  isl_stash_txn #(
      .P_CORES (P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS  (P_SETS),
      .P_WAYS  (P_WAYS),
      .P_MSHRS (P_MSHRS),
      .P_WBS   (P_WBS),
      .P_WATS  (P_WATS),
      .P_SNPS  (P_SNPS),
      .P_WAITS (P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA    (P_PA)
  ) u_txn (
      .clk        (clk),
      .rst_n      (rst_n),
      .tx_alloc   (aw_fire),
      .tx_alloc_id(s_awid),
      .tx_free_any(tx_free_any),
      .tx_free_idx(tx_free_idx),
      .tx_inc     (line_push),
      .tx_inc_idx (cur_txn),
      .tx_last    (w_fire && ag_last),
      .tx_last_idx(cur_txn),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag  (tp_sa_tag),
      .tp_sa_err  (tp_sa_err),
      .s_bvalid   (s_bvalid),
      .s_bready   (s_bready),
      .s_bid      (s_bid),
      .s_bresp    (s_bresp)
  );

endmodule
