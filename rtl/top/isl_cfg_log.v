// Error logs

module isl_cfg_log (
    clk,
    rst_n,
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info,
    sl_err_more,
    sl_err_drops,
    xb_err_valid,
    xb_err_kind,
    xb_err_slice,
    xb_err_info,
    xb_err_many,
    cf_status_clear,
    cf_err_set,
    cf_corr_word,
    cf_corr_addr_word,
    cf_uncorr_word,
    cf_uncorr_addr_word,
    cf_mem_word,
    cf_mem_addr_word,
    cf_parity_word,
    cf_parity_addr_word,
    cf_proto_word,
    cf_scrub_word,
    cf_scrub_addr_word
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
  `include "isl_regs.vh"

  input wire clk;
  input wire rst_n;

  // Slice error events
  input wire [P_SLICES-1:0] sl_err_valid;
  input wire [P_SLICES*3-1:0] sl_err_kind;
  input wire [P_SLICES*LINE_W-1:0] sl_err_addr;
  input wire [P_SLICES*16-1:0] sl_err_info;
  input wire [P_SLICES*ERR_MORE_W-1:0] sl_err_more;
  input wire [P_SLICES*ERR_MORE_W-1:0] sl_err_drops;

  // Crossbar protocol events
  input wire xb_err_valid;
  input wire [2:0] xb_err_kind;
  input wire [SLICE_W-1:0] xb_err_slice;
  input wire [15:0] xb_err_info;
  input wire xb_err_many;

  // Status bits cleared by software, and those raised by events
  input wire [ERR_BITS-1:0] cf_status_clear;
  output wire [ERR_BITS-1:0] cf_err_set;

  // Log register images
  output wire [31:0] cf_corr_word;
  output wire [31:0] cf_corr_addr_word;
  output wire [31:0] cf_uncorr_word;
  output wire [31:0] cf_uncorr_addr_word;
  output wire [31:0] cf_mem_word;
  output wire [31:0] cf_mem_addr_word;
  output wire [31:0] cf_parity_word;
  output wire [31:0] cf_parity_addr_word;
  output wire [31:0] cf_proto_word;
  output reg [31:0] cf_scrub_word;
  output wire [31:0] cf_scrub_addr_word;

  // Logs
  localparam LOGS = 5;
  localparam LOG_CORR = 0;
  localparam LOG_UNCORR = 1;
  localparam LOG_MEM = 2;
  localparam LOG_PARITY = 3;
  localparam LOG_PROTO = 4;
  localparam ERR_KIND_W = 3;
  localparam INFO_W = 16;
  localparam COUNT_W = 16;
  localparam LINE_EXT_W = 36;
  localparam [ERR_KIND_W-1:0] KIND_CORR = ERR_CORR;
  localparam [ERR_KIND_W-1:0] KIND_UNCORR = ERR_UNCORR;
  localparam [ERR_KIND_W-1:0] KIND_MEM_READ = ERR_MEM_READ;
  localparam [ERR_KIND_W-1:0] KIND_MEM_WRITE = ERR_MEM_WRITE;
  localparam [ERR_KIND_W-1:0] KIND_PARITY = ERR_PARITY;
  localparam [ERR_KIND_W-1:0] KIND_PROTO = ERR_PROTO;

  // Corrected errors per slice event, one plus those passed on with it
  localparam CORR_WEIGHT_W = ERR_MORE_W + 1;
  localparam CORR_DELTA_W = $clog2(P_SLICES * (1 << ERR_MORE_W) + 1);
  localparam [CORR_WEIGHT_W-1:0] CORR_ONE = 1;

  // Logs and corrected count
  reg [LOGS-1:0] cf_log_valid;
  reg [LOGS-1:0] cf_log_overflow;
  reg [LOGS*SLICE_W-1:0] cf_log_slice;
  reg [LOGS*ERR_KIND_W-1:0] cf_log_kind;
  reg [LOGS*LINE_W-1:0] cf_log_addr;
  reg [LOGS*INFO_W-1:0] cf_log_info;
  wire [COUNT_W-1:0] cf_corr_count;

  // Dropped-scrub log
  reg cf_scrub_valid;
  reg cf_scrub_overflow;
  reg [SLICE_W-1:0] cf_scrub_slice;
  reg [LINE_W-1:0] cf_scrub_addr;
  wire [COUNT_W-1:0] cf_scrub_count;

  // Registered slice events
  reg [P_SLICES-1:0] cf_ev_valid_d1;
  reg [P_SLICES*3-1:0] cf_ev_kind_d1;
  reg [P_SLICES*LINE_W-1:0] cf_ev_addr_d1;
  reg [P_SLICES*16-1:0] cf_ev_info_d1;
  reg [P_SLICES-1:0] cf_ev_more_d1;
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_corr_d1;
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_scrub_d1;
  reg cf_xb_valid_d1;
  reg [ERR_KIND_W-1:0] cf_xb_kind_d1;
  reg [SLICE_W-1:0] cf_xb_slice_d1;
  reg [INFO_W-1:0] cf_xb_info_d1;
  reg cf_xb_many_d1;

  integer slice;
  integer log;

  // Weigh corrected events ahead of the register to keep the count update short
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_corr_new;
  reg [P_SLICES-1:0] cf_ev_more_new;
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_scrub_new;

  always @* begin
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      cf_ev_more_new[slice] = |sl_err_more[slice*ERR_MORE_W+:ERR_MORE_W];

      // Count the event's own dropped scrub and those passed on with it
      if (sl_err_valid[slice] && ((sl_err_kind[slice*3+:3] == KIND_CORR) ||
                                  (sl_err_kind[slice*3+:3] == KIND_UNCORR))) begin
        cf_ev_scrub_new[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W] =
            {1'b0, sl_err_drops[slice*ERR_MORE_W+:ERR_MORE_W]} +
            {{(CORR_WEIGHT_W - 1) {1'b0}}, sl_err_info[slice*16+INFO_SCRUB_DROP]};
      end else begin
        cf_ev_scrub_new[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W] = {CORR_WEIGHT_W{1'b0}};
      end

      if (sl_err_valid[slice] && (sl_err_kind[slice*3+:3] == KIND_CORR)) begin
        cf_ev_corr_new[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W] =
            {1'b0, sl_err_more[slice*ERR_MORE_W+:ERR_MORE_W]} + CORR_ONE;
      end else begin
        cf_ev_corr_new[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W] = {CORR_WEIGHT_W{1'b0}};
      end
    end
  end

  // Register slice events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_ev_valid_d1 <= {P_SLICES{1'b0}};
      cf_ev_kind_d1  <= {P_SLICES * 3{1'b0}};
      cf_ev_addr_d1  <= {P_SLICES * LINE_W{1'b0}};
      cf_ev_info_d1  <= {P_SLICES * 16{1'b0}};
      cf_ev_more_d1  <= {P_SLICES{1'b0}};
      cf_ev_corr_d1  <= {P_SLICES * CORR_WEIGHT_W{1'b0}};
      cf_ev_scrub_d1 <= {P_SLICES * CORR_WEIGHT_W{1'b0}};
      cf_xb_valid_d1 <= 1'b0;
      cf_xb_kind_d1  <= {ERR_KIND_W{1'b0}};
      cf_xb_slice_d1 <= {SLICE_W{1'b0}};
      cf_xb_info_d1  <= {INFO_W{1'b0}};
      cf_xb_many_d1  <= 1'b0;
    end else begin
      cf_ev_valid_d1 <= sl_err_valid;
      cf_ev_kind_d1  <= sl_err_kind;
      cf_ev_addr_d1  <= sl_err_addr;
      cf_ev_info_d1  <= sl_err_info;
      cf_ev_more_d1  <= sl_err_valid & cf_ev_more_new;
      cf_ev_corr_d1  <= cf_ev_corr_new;
      cf_ev_scrub_d1 <= cf_ev_scrub_new;
      cf_xb_valid_d1 <= xb_err_valid;
      cf_xb_kind_d1  <= xb_err_kind;
      cf_xb_slice_d1 <= xb_err_slice;
      cf_xb_info_d1  <= xb_err_info;
      cf_xb_many_d1  <= xb_err_many;
    end
  end

  // Map event kinds to status bits and logs
  reg [P_SLICES*ERR_BITS-1:0] cf_ev_bit;
  reg [P_SLICES*LOGS-1:0] cf_ev_log;
  reg [ERR_BITS-1:0] cf_ev_set;
  reg [LOGS-1:0] cf_log_hit;
  reg [LOGS-1:0] cf_log_many;
  reg [LOGS*SLICE_W-1:0] cf_log_first;
  reg [CORR_DELTA_W-1:0] cf_corr_events;

  always @* begin
    cf_ev_bit = {P_SLICES * ERR_BITS{1'b0}};
    cf_ev_log = {P_SLICES * LOGS{1'b0}};
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      if (cf_ev_valid_d1[slice]) begin
        case (cf_ev_kind_d1[slice*3+:3])
          KIND_CORR: begin
            cf_ev_bit[slice*ERR_BITS+ERR_CORR] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_CORR] = 1'b1;
          end
          KIND_UNCORR: begin
            cf_ev_bit[slice*ERR_BITS+ERR_UNCORR] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_UNCORR] = 1'b1;
          end
          KIND_MEM_READ: begin
            cf_ev_bit[slice*ERR_BITS+ERR_MEM_READ] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_MEM] = 1'b1;
          end
          KIND_MEM_WRITE: begin
            cf_ev_bit[slice*ERR_BITS+ERR_MEM_WRITE] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_MEM] = 1'b1;
          end
          KIND_PARITY: begin
            cf_ev_bit[slice*ERR_BITS+ERR_PARITY] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_PARITY] = 1'b1;
          end
          KIND_PROTO: begin
            cf_ev_bit[slice*ERR_BITS+ERR_PROTO] = 1'b1;
            cf_ev_log[slice*LOGS+LOG_PROTO] = 1'b1;
          end
          default: ;
        endcase
      end
    end

    cf_ev_set = {ERR_BITS{1'b0}};
    cf_log_hit = {LOGS{1'b0}};
    cf_log_many = {LOGS{1'b0}};
    cf_log_first = {LOGS * SLICE_W{1'b0}};
    cf_corr_events = {CORR_DELTA_W{1'b0}};
    for (slice = P_SLICES - 1; slice >= 0; slice = slice - 1) begin
      cf_ev_set = cf_ev_set | cf_ev_bit[slice*ERR_BITS+:ERR_BITS];
      cf_corr_events = cf_corr_events +
          {{(CORR_DELTA_W - CORR_WEIGHT_W) {1'b0}}, cf_ev_corr_d1[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W]};
      for (log = 0; log < LOGS; log = log + 1) begin
        if (cf_ev_log[slice*LOGS+log]) begin
          cf_log_many[log] = cf_log_many[log] | cf_log_hit[log] | cf_ev_more_d1[slice];
          cf_log_hit[log] = 1'b1;
          cf_log_first[log*SLICE_W+:SLICE_W] = slice[SLICE_W-1:0];
        end
      end
    end
  end

  // Slice events come first in the protocol log, then the crossbar's
  wire cf_xb_logged = cf_xb_valid_d1 && !cf_log_hit[LOG_PROTO];
  wire [LOGS-1:0] cf_log_hit_all = cf_log_hit | ({{(LOGS - 1) {1'b0}}, cf_xb_valid_d1} << LOG_PROTO);
  wire [LOGS-1:0] cf_log_many_all = cf_log_many |
      ({{(LOGS - 1) {1'b0}}, cf_xb_valid_d1 && (cf_log_hit[LOG_PROTO] || cf_xb_many_d1)} << LOG_PROTO);
  wire [ERR_BITS-1:0] cf_ev_set_all = cf_ev_set |
      ({{(ERR_BITS - 1) {1'b0}}, cf_xb_valid_d1} << ERR_PROTO);
  assign cf_err_set = cf_ev_set_all;

  // Re-arm logs with their status bits
  wire [LOGS-1:0] cf_log_clear = {
    cf_status_clear[ERR_PROTO],
    cf_status_clear[ERR_PARITY],
    cf_status_clear[ERR_MEM_READ] | cf_status_clear[ERR_MEM_WRITE],
    cf_status_clear[ERR_UNCORR],
    cf_status_clear[ERR_CORR]
  };

  // Pad events to a power of two so the slice index never selects past the end
  localparam SLICE_SLOTS = 1 << SLICE_W;

  reg [SLICE_SLOTS*ERR_KIND_W-1:0] cf_ev_kind_pad;
  reg [SLICE_SLOTS*LINE_W-1:0] cf_ev_addr_pad;
  reg [SLICE_SLOTS*INFO_W-1:0] cf_ev_info_pad;

  always @* begin
    cf_ev_kind_pad = {SLICE_SLOTS * ERR_KIND_W{1'b0}};
    cf_ev_addr_pad = {SLICE_SLOTS * LINE_W{1'b0}};
    cf_ev_info_pad = {SLICE_SLOTS * INFO_W{1'b0}};
    cf_ev_kind_pad[P_SLICES*ERR_KIND_W-1:0] = cf_ev_kind_d1;
    cf_ev_addr_pad[P_SLICES*LINE_W-1:0] = cf_ev_addr_d1;
    cf_ev_info_pad[P_SLICES*INFO_W-1:0] = cf_ev_info_d1;
  end

  // Keep the first error of each log
  genvar glog;
  generate
    for (glog = 0; glog < LOGS; glog = glog + 1) begin : g_log
      wire [SLICE_W-1:0] first_slice = cf_log_first[glog*SLICE_W+:SLICE_W];
      wire from_xbar = (glog == LOG_PROTO) && cf_xb_logged;
      wire take = cf_log_hit_all[glog] && (!cf_log_valid[glog] || cf_log_clear[glog]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          {cf_log_valid[glog], cf_log_overflow[glog]} <= 2'b00;
          cf_log_slice[glog*SLICE_W+:SLICE_W] <= {SLICE_W{1'b0}};
          cf_log_kind[glog*ERR_KIND_W+:ERR_KIND_W] <= {ERR_KIND_W{1'b0}};
          cf_log_addr[glog*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          cf_log_info[glog*INFO_W+:INFO_W] <= {INFO_W{1'b0}};
        end else if (take && from_xbar) begin
          cf_log_valid[glog] <= 1'b1;
          cf_log_overflow[glog] <= cf_log_many_all[glog];
          cf_log_slice[glog*SLICE_W+:SLICE_W] <= cf_xb_slice_d1;
          cf_log_kind[glog*ERR_KIND_W+:ERR_KIND_W] <= cf_xb_kind_d1;
          cf_log_addr[glog*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          cf_log_info[glog*INFO_W+:INFO_W] <= cf_xb_info_d1;
        end else if (take) begin
          cf_log_valid[glog] <= 1'b1;
          cf_log_overflow[glog] <= cf_log_many_all[glog];
          cf_log_slice[glog*SLICE_W+:SLICE_W] <= first_slice;
          cf_log_kind[glog*ERR_KIND_W+:ERR_KIND_W] <= cf_ev_kind_pad[first_slice*ERR_KIND_W+:ERR_KIND_W];
          cf_log_addr[glog*LINE_W+:LINE_W] <= cf_ev_addr_pad[first_slice*LINE_W+:LINE_W];
          cf_log_info[glog*INFO_W+:INFO_W] <= cf_ev_info_pad[first_slice*INFO_W+:INFO_W];
        end else if (cf_log_hit_all[glog]) begin
          cf_log_overflow[glog] <= 1'b1;
        end else if (cf_log_clear[glog]) begin
          cf_log_valid[glog] <= 1'b0;
          cf_log_overflow[glog] <= 1'b0;
        end
      end
    end
  endgenerate

  // Find the dropped scrubs of this cycle, the lowest slice first
  reg cf_scrub_hit;
  reg cf_scrub_many;
  reg [SLICE_W-1:0] cf_scrub_first;
  reg [CORR_DELTA_W-1:0] cf_scrub_events;

  always @* begin
    cf_scrub_hit = 1'b0;
    cf_scrub_many = 1'b0;
    cf_scrub_first = {SLICE_W{1'b0}};
    cf_scrub_events = {CORR_DELTA_W{1'b0}};
    for (slice = P_SLICES - 1; slice >= 0; slice = slice - 1) begin
      cf_scrub_events = cf_scrub_events +
          {{(CORR_DELTA_W - CORR_WEIGHT_W) {1'b0}}, cf_ev_scrub_d1[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W]};
      if (cf_ev_scrub_d1[slice*CORR_WEIGHT_W+:CORR_WEIGHT_W] != {CORR_WEIGHT_W{1'b0}}) begin
        cf_scrub_many  = cf_scrub_hit || (|cf_ev_scrub_d1[slice*CORR_WEIGHT_W+1+:CORR_WEIGHT_W-1]);
        cf_scrub_hit   = 1'b1;
        cf_scrub_first = slice[SLICE_W-1:0];
      end
    end
  end

  // Keep the first dropped scrub, cleared and re-armed with the corrected log
  wire cf_scrub_take = cf_scrub_hit && (!cf_scrub_valid || cf_log_clear[LOG_CORR]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_scrub_valid <= 1'b0;
      cf_scrub_overflow <= 1'b0;
      cf_scrub_slice <= {SLICE_W{1'b0}};
      cf_scrub_addr <= {LINE_W{1'b0}};
    end else begin
      if (cf_scrub_take) begin
        cf_scrub_valid <= 1'b1;
        cf_scrub_overflow <= cf_scrub_many;
        cf_scrub_slice <= cf_scrub_first;
        cf_scrub_addr <= cf_ev_addr_pad[cf_scrub_first*LINE_W+:LINE_W];
      end else if (cf_scrub_hit) begin
        cf_scrub_overflow <= 1'b1;
      end else if (cf_log_clear[LOG_CORR]) begin
        cf_scrub_valid <= 1'b0;
        cf_scrub_overflow <= 1'b0;
      end
    end
  end

  // Count corrected errors and dropped scrubs, both cleared with the corrected log
  isl_cfg_count #(
      .COUNT_W(COUNT_W),
      .DELTA_W(CORR_DELTA_W)
  ) u_corr_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .cf_clear(cf_log_clear[LOG_CORR]),
      .cf_delta(cf_corr_events),
      .cf_count(cf_corr_count)
  );

  isl_cfg_count #(
      .COUNT_W(COUNT_W),
      .DELTA_W(CORR_DELTA_W)
  ) u_scrub_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .cf_clear(cf_log_clear[LOG_CORR]),
      .cf_delta(cf_scrub_events),
      .cf_count(cf_scrub_count)
  );

  // Build log register images
  reg [LOGS*32-1:0] cf_log_word;
  reg [LOG_PROTO*32-1:0] cf_log_addr_word;
  reg [LINE_EXT_W-1:0] cf_line_ext;

  always @* begin
    cf_log_word = {LOGS * 32{1'b0}};
    cf_log_addr_word = {LOG_PROTO * 32{1'b0}};
    for (log = 0; log < LOGS; log = log + 1) begin
      cf_line_ext = {LINE_EXT_W{1'b0}};
      cf_line_ext[LINE_W-1:0] = cf_log_addr[log*LINE_W+:LINE_W];
      if (log < LOG_PROTO) cf_log_addr_word[log*32+:32] = cf_line_ext[31:0];
      cf_log_word[log*32+:16] = cf_log_info[log*INFO_W+:INFO_W];
      cf_log_word[log*32+16+:4] = cf_line_ext[LINE_EXT_W-1:32];
      cf_log_word[log*32+20+:SLICE_W] = cf_log_slice[log*SLICE_W+:SLICE_W];
      cf_log_word[log*32+24+:ERR_KIND_W] = cf_log_kind[log*ERR_KIND_W+:ERR_KIND_W];
      cf_log_word[log*32+30] = cf_log_overflow[log];
      cf_log_word[log*32+31] = cf_log_valid[log];
    end
    cf_log_word[LOG_CORR*32+:16] = cf_corr_count;
    cf_log_word[LOG_PROTO*32+16+:4] = 4'd0;
  end

  assign cf_corr_word = cf_log_word[LOG_CORR*32+:32];
  assign cf_corr_addr_word = cf_log_addr_word[LOG_CORR*32+:32];
  assign cf_uncorr_word = cf_log_word[LOG_UNCORR*32+:32];
  assign cf_uncorr_addr_word = cf_log_addr_word[LOG_UNCORR*32+:32];
  assign cf_mem_word = cf_log_word[LOG_MEM*32+:32];
  assign cf_mem_addr_word = cf_log_addr_word[LOG_MEM*32+:32];
  assign cf_parity_word = cf_log_word[LOG_PARITY*32+:32];
  assign cf_parity_addr_word = cf_log_addr_word[LOG_PARITY*32+:32];
  assign cf_proto_word = cf_log_word[LOG_PROTO*32+:32];

  // Build the dropped-scrub register image
  reg [LINE_EXT_W-1:0] cf_scrub_line_ext;

  always @* begin
    cf_scrub_line_ext = {LINE_EXT_W{1'b0}};
    cf_scrub_line_ext[LINE_W-1:0] = cf_scrub_addr;
    cf_scrub_word = 32'd0;
    cf_scrub_word[LOG_COUNT_W-1:0] = cf_scrub_count;
    cf_scrub_word[LOG_LINE_HI_LSB+:4] = cf_scrub_line_ext[LINE_EXT_W-1:32];
    cf_scrub_word[LOG_SLICE_LSB+:SLICE_W] = cf_scrub_slice;
    cf_scrub_word[LOG_OVERFLOW] = cf_scrub_overflow;
    cf_scrub_word[LOG_VALID] = cf_scrub_valid;
  end

  assign cf_scrub_addr_word = cf_scrub_line_ext[31:0];

endmodule
