// Configuration and error block

module isl_cfg (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    cf_gen,
    cf_masks,
    cf_pinned,
    cf_win_base,
    cf_win_limit,
    cf_win_en,
    cf_bw_en,
    cf_bw_rate,
    cf_bw_burst,
    tp_gen,
    wc_win_state,
    sl_err_valid,
    sl_err_kind,
    sl_err_addr,
    sl_err_info,
    sl_err_more,
    sl_err_drops,
    tp_occ_inc,
    tp_occ_dec,
    of_cnt_offer,
    of_cnt_accept,
    of_cnt_skip,
    bw_hold,
    bw_mon_part,
    bw_mon_none,
    xb_err_valid,
    xb_err_kind,
    xb_err_slice,
    xb_err_info,
    xb_err_many,
    cf_mnt_start,
    cf_mnt_op,
    cf_mnt_range,
    cf_mnt_slice,
    cf_mnt_set,
    cf_mnt_way,
    cf_mnt_base,
    cf_mnt_limit,
    mt_busy,
    mt_done,
    mt_err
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

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [REG_ADDR_W-1:0] paddr;
  // Fields are narrower than the bus, so upper write data bits can go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pstrb;
  // Protection attributes are accepted and ignored, because every register is open to any master.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg irq;

  // Committed set to the slices
  output reg [GEN_W-1:0] cf_gen;
  output reg [PARTS*P_WAYS-1:0] cf_masks;
  output reg [P_WAYS-1:0] cf_pinned;
  output reg [WINDOWS*PAGE_W-1:0] cf_win_base;
  output reg [WINDOWS*PAGE_W-1:0] cf_win_limit;
  output reg [WINDOWS-1:0] cf_win_en;
  output reg [PARTS-1:0] cf_bw_en;
  output reg [PARTS*BW_RATE_W-1:0] cf_bw_rate;
  output reg [PARTS*BW_BURST_W-1:0] cf_bw_burst;

  // Slice status and events
  input wire [P_SLICES*GEN_W-1:0] tp_gen;
  input wire [P_SLICES*WINDOWS*WIN_ST_W-1:0] wc_win_state;
  input wire [P_SLICES-1:0] sl_err_valid;
  input wire [P_SLICES*3-1:0] sl_err_kind;
  input wire [P_SLICES*LINE_W-1:0] sl_err_addr;
  input wire [P_SLICES*16-1:0] sl_err_info;
  input wire [P_SLICES*ERR_MORE_W-1:0] sl_err_more;
  input wire [P_SLICES*ERR_MORE_W-1:0] sl_err_drops;
  input wire [P_SLICES*PARTS-1:0] tp_occ_inc;
  input wire [P_SLICES*PARTS-1:0] tp_occ_dec;
  input wire [P_SLICES-1:0] of_cnt_offer;
  input wire [P_SLICES-1:0] of_cnt_accept;
  input wire [P_SLICES-1:0] of_cnt_skip;

  // Slice bandwidth holds and charged beats
  input wire [P_SLICES*PARTS-1:0] bw_hold;
  input wire [P_SLICES*PARTS*BW_MON_W-1:0] bw_mon_part;
  input wire [P_SLICES*BW_MON_W-1:0] bw_mon_none;

  // Crossbar protocol events
  input wire xb_err_valid;
  input wire [2:0] xb_err_kind;
  input wire [SLICE_W-1:0] xb_err_slice;
  input wire [15:0] xb_err_info;
  input wire xb_err_many;

  // Maintenance operation and engine status
  output reg cf_mnt_start;
  output reg [MNT_OP_W-1:0] cf_mnt_op;
  output reg cf_mnt_range;
  output wire [SLICE_W-1:0] cf_mnt_slice;
  output reg [SET_W-1:0] cf_mnt_set;
  output reg [WAY_W-1:0] cf_mnt_way;
  output reg [PAGE_W-1:0] cf_mnt_base;
  output reg [PAGE_W-1:0] cf_mnt_limit;
  input wire mt_busy;
  input wire mt_done;
  input wire mt_err;

  // Error logs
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

  // Event counters: the L2 stash offers, then the beats of each partition and of none
  localparam L2S_COUNTERS = 3;
  localparam L2S_OFFERED = 0;
  localparam L2S_ACCEPTED = 1;
  localparam L2S_SKIPPED = 2;
  localparam BW_BEATS0 = L2S_COUNTERS;
  localparam BW_BEATS_NONE = L2S_COUNTERS + PARTS;
  localparam EVENT_COUNTERS = L2S_COUNTERS + PARTS + 1;
  localparam EVENT_W = 32;
  localparam EVENT_DELTA_W = $clog2(P_SLICES * ((1 << BW_MON_W) - 1) + 1);

  // Occupancy counter width
  localparam OCC_W = $clog2(P_SLICES * P_SETS * P_WAYS + 1);
  localparam DELTA_W = $clog2(P_SLICES + 1) + 1;

  // Corrected errors per slice event, one plus those passed on with it
  localparam CORR_WEIGHT_W = ERR_MORE_W + 1;
  localparam CORR_DELTA_W = $clog2(P_SLICES * (1 << ERR_MORE_W) + 1);
  localparam [CORR_WEIGHT_W-1:0] CORR_ONE = 1;

  localparam [MNT_SLICE_FIELD_W:0] SLICE_COUNT = P_SLICES;

  // Register groups of eight, indexed by paddr[4:2]
  localparam GROUP_LSB = 5;
  localparam GROUP_W = REG_ADDR_W - GROUP_LSB;

  // Shadow and committed settings
  reg [PARTS*P_WAYS-1:0] cf_shadow_masks;
  reg [P_WAYS-1:0] cf_shadow_pinned;
  reg [WINDOWS*PAGE_W-1:0] cf_shadow_win_base;
  reg [WINDOWS*PAGE_W-1:0] cf_shadow_win_limit;
  reg [WINDOWS-1:0] cf_shadow_win_en;
  reg [PARTS-1:0] cf_shadow_bw_en;
  reg [PARTS*BW_RATE_W-1:0] cf_shadow_bw_rate;
  reg [PARTS*BW_BURST_W-1:0] cf_shadow_bw_burst;

  // Maintenance slice field, kept at its full width so a slice beyond the block is seen
  reg [MNT_SLICE_FIELD_W-1:0] cf_mnt_slice_field;
  reg cf_mnt_done;
  reg cf_mnt_error;

  // Error status and logs
  reg [ERR_BITS-1:0] cf_err_status;
  reg [ERR_BITS-1:0] cf_err_enable;
  reg cf_mnt_done_enable;
  reg [LOGS-1:0] cf_log_valid;
  reg [LOGS-1:0] cf_log_overflow;
  reg [LOGS*SLICE_W-1:0] cf_log_slice;
  reg [LOGS*ERR_KIND_W-1:0] cf_log_kind;
  reg [LOGS*LINE_W-1:0] cf_log_addr;
  reg [LOGS*INFO_W-1:0] cf_log_info;
  reg [COUNT_W-1:0] cf_corr_count;

  // Dropped-scrub log
  reg cf_scrub_valid;
  reg cf_scrub_overflow;
  reg [SLICE_W-1:0] cf_scrub_slice;
  reg [LINE_W-1:0] cf_scrub_addr;
  reg [COUNT_W-1:0] cf_scrub_count;

  // Occupancy per partition
  reg [PARTS*OCC_W-1:0] cf_occ;

  // Offer and beat counters, and the slice offer pulses
  reg [EVENT_COUNTERS*EVENT_W-1:0] cf_event_count;
  reg [L2S_COUNTERS*P_SLICES-1:0] cf_l2s_ev_d1;

  // Registered slice events
  reg [P_SLICES-1:0] cf_ev_valid_d1;
  reg [P_SLICES*3-1:0] cf_ev_kind_d1;
  reg [P_SLICES*LINE_W-1:0] cf_ev_addr_d1;
  reg [P_SLICES*16-1:0] cf_ev_info_d1;
  reg [P_SLICES-1:0] cf_ev_more_d1;
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_corr_d1;
  reg [P_SLICES*CORR_WEIGHT_W-1:0] cf_ev_scrub_d1;
  reg [P_SLICES*PARTS-1:0] cf_occ_inc_d1;
  reg [P_SLICES*PARTS-1:0] cf_occ_dec_d1;
  reg cf_xb_valid_d1;
  reg [ERR_KIND_W-1:0] cf_xb_kind_d1;
  reg [SLICE_W-1:0] cf_xb_slice_d1;
  reg [INFO_W-1:0] cf_xb_info_d1;
  reg cf_xb_many_d1;

  // APB phase registers
  reg [31:0] cf_rd_data;
  reg cf_rd_err;
  reg cf_access_err;
  reg cf_captured;

  // A transfer is decoded once, normally in its setup phase
  wire cf_capture = psel && !cf_captured;
  wire cf_done = psel && penable && cf_captured;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cf_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_W-1:0] cf_group = paddr[REG_ADDR_W-1:GROUP_LSB];
  wire [PART_W-1:0] cf_index = paddr[GROUP_LSB-1:2];
  wire cf_aligned = (paddr[1:0] == 2'b00);

  // Find window transitions still running, or not yet reached by a slice
  reg cf_win_busy;

  integer part;
  integer win;
  integer slice;
  integer log;

  always @* begin
    cf_win_busy = 1'b0;
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      for (win = 0; win < WINDOWS; win = win + 1) begin
        if (wc_win_state[(slice*WINDOWS+win)*WIN_ST_W+:WIN_ST_W] !=
            (cf_win_en[win] ? WIN_OPEN : WIN_CLOSED))
          cf_win_busy = 1'b1;
      end
    end
  end

  // The start pulse is counted as busy for the cycle before the engine sees it.
  wire cf_busy = mt_busy || cf_mnt_start || cf_win_busy;

  // Check the commit
  reg  cf_part_starved;
  reg  cf_win_moved;
  reg  cf_bw_bad;
  wire cf_commit_bad = cf_part_starved || cf_win_moved || cf_bw_bad || cf_busy;

  always @* begin
    cf_part_starved = 1'b0;
    for (part = 0; part < PARTS; part = part + 1) begin
      if (~|(cf_shadow_masks[part*P_WAYS+:P_WAYS] & ~cf_shadow_pinned)) cf_part_starved = 1'b1;
    end
    cf_win_moved = 1'b0;
    for (win = 0; win < WINDOWS; win = win + 1) begin
      if (cf_win_en[win] &&
          ((cf_shadow_win_base[win*PAGE_W+:PAGE_W] != cf_win_base[win*PAGE_W+:PAGE_W]) ||
           (cf_shadow_win_limit[win*PAGE_W+:PAGE_W] != cf_win_limit[win*PAGE_W+:PAGE_W])))
        cf_win_moved = 1'b1;
    end
    cf_bw_bad = 1'b0;
    for (part = 0; part < PARTS; part = part + 1) begin
      if (cf_shadow_bw_en[part] &&
          ((cf_shadow_bw_rate[part*BW_RATE_W+:BW_RATE_W] < BW_RATE_MIN) ||
           (cf_shadow_bw_rate[part*BW_RATE_W+:BW_RATE_W] > BW_RATE_MAX) ||
           (cf_shadow_bw_burst[part*BW_BURST_W+:BW_BURST_W] < BW_BURST_MIN)))
        cf_bw_bad = 1'b1;
    end
  end

  // Compare adopted generations
  reg cf_adopt_pending;

  always @* begin
    cf_adopt_pending = 1'b0;
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      if (tp_gen[slice*GEN_W+:GEN_W] != cf_gen) cf_adopt_pending = 1'b1;
    end
  end

  // Check a maintenance start against the fields it would use
  wire [MNT_OP_W-1:0] cf_start_op = pwdata[MNT_CTRL_OP_LSB+:MNT_OP_W];
  wire [MNT_SLICE_FIELD_W-1:0] cf_start_slice =
      pstrb[1] ? pwdata[MNT_CTRL_SLICE_LSB+:MNT_SLICE_FIELD_W] : cf_mnt_slice_field;
  wire cf_start_op_bad = (cf_start_op != MNT_CLEAN) && (cf_start_op != MNT_RECALL) &&
      (cf_start_op != MNT_INVALIDATE);
  wire cf_start_slice_bad = !pwdata[MNT_CTRL_RANGE] && ({1'b0, cf_start_slice} >= SLICE_COUNT);
  wire cf_start_req = pwrite && pstrb[0] && pwdata[MNT_CTRL_START];
  wire cf_start_bad = cf_busy || cf_start_op_bad || cf_start_slice_bad;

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

  // Build the dropped-scrub register image
  reg [31:0] cf_scrub_word;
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

  // Build bandwidth limit and hold images
  reg [31:0] cf_shadow_bw_word;
  reg [31:0] cf_bw_word;
  reg [31:0] cf_held_word;
  wire [PARTS*EVENT_W-1:0] cf_bw_beats = cf_event_count[BW_BEATS0*EVENT_W+:PARTS*EVENT_W];

  always @* begin
    cf_shadow_bw_word = 32'd0;
    cf_shadow_bw_word[BW_RATE_LSB+:BW_RATE_W] = cf_shadow_bw_rate[cf_index*BW_RATE_W+:BW_RATE_W];
    cf_shadow_bw_word[BW_BURST_LSB+:BW_BURST_W] = cf_shadow_bw_burst[cf_index*BW_BURST_W+:BW_BURST_W];
    cf_shadow_bw_word[BW_EN_BIT] = cf_shadow_bw_en[cf_index];
    cf_bw_word = 32'd0;
    cf_bw_word[BW_RATE_LSB+:BW_RATE_W] = cf_bw_rate[cf_index*BW_RATE_W+:BW_RATE_W];
    cf_bw_word[BW_BURST_LSB+:BW_BURST_W] = cf_bw_burst[cf_index*BW_BURST_W+:BW_BURST_W];
    cf_bw_word[BW_EN_BIT] = cf_bw_en[cf_index];
    cf_held_word = 32'd0;
    cf_held_word[P_SLICES*PARTS-1:0] = bw_hold;
  end

  // Decode reads and access errors
  always @* begin
    cf_rd_data = 32'd0;
    cf_rd_err  = 1'b0;
    if (!cf_aligned) begin
      cf_rd_err = 1'b1;
    end else if (cf_group == REG_SHADOW_MASK0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data[P_WAYS-1:0] = cf_shadow_masks[cf_index*P_WAYS+:P_WAYS];
    end else if (cf_group == REG_MASK0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data[P_WAYS-1:0] = cf_masks[cf_index*P_WAYS+:P_WAYS];
      cf_rd_err = pwrite;
    end else if (cf_group == REG_OCC0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data[OCC_W-1:0] = cf_occ[cf_index*OCC_W+:OCC_W];
      cf_rd_err = pwrite;
    end else if (cf_group == REG_SHADOW_BW0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data = cf_shadow_bw_word;
    end else if (cf_group == REG_BW0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data = cf_bw_word;
      cf_rd_err  = pwrite;
    end else if (cf_group == REG_BW_BEATS0[REG_ADDR_W-1:GROUP_LSB]) begin
      cf_rd_data = cf_bw_beats[cf_index*EVENT_W+:EVENT_W];
    end else begin
      case (paddr)
        REG_ID: begin
          cf_rd_data = ISL_ID_VALUE;
          cf_rd_err  = pwrite;
        end
        REG_COMMIT: begin
          cf_rd_data[GEN_W-1:0] = cf_gen;
          cf_rd_data[8] = cf_adopt_pending;
          cf_rd_err = pwrite && pstrb[0] && pwdata[0] && cf_commit_bad;
        end
        REG_SLICE_GEN: begin
          cf_rd_data[P_SLICES*GEN_W-1:0] = tp_gen;
          cf_rd_err = pwrite;
        end
        REG_WIN_STATE: begin
          cf_rd_data[P_SLICES*WINDOWS*WIN_ST_W-1:0] = wc_win_state;
          cf_rd_err = pwrite;
        end
        REG_SHADOW_PINNED: cf_rd_data[P_WAYS-1:0] = cf_shadow_pinned;
        REG_SHADOW_WIN0_BASE: cf_rd_data[PAGE_W-1:0] = cf_shadow_win_base[0+:PAGE_W];
        REG_SHADOW_WIN0_LIMIT: cf_rd_data[PAGE_W-1:0] = cf_shadow_win_limit[0+:PAGE_W];
        REG_SHADOW_WIN1_BASE: cf_rd_data[PAGE_W-1:0] = cf_shadow_win_base[PAGE_W+:PAGE_W];
        REG_SHADOW_WIN1_LIMIT: cf_rd_data[PAGE_W-1:0] = cf_shadow_win_limit[PAGE_W+:PAGE_W];
        REG_SHADOW_WIN_EN: cf_rd_data[WINDOWS-1:0] = cf_shadow_win_en;
        REG_PINNED: begin
          cf_rd_data[P_WAYS-1:0] = cf_pinned;
          cf_rd_err = pwrite;
        end
        REG_WIN0_BASE: begin
          cf_rd_data[PAGE_W-1:0] = cf_win_base[0+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_WIN0_LIMIT: begin
          cf_rd_data[PAGE_W-1:0] = cf_win_limit[0+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_WIN1_BASE: begin
          cf_rd_data[PAGE_W-1:0] = cf_win_base[PAGE_W+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_WIN1_LIMIT: begin
          cf_rd_data[PAGE_W-1:0] = cf_win_limit[PAGE_W+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_WIN_EN: begin
          cf_rd_data[WINDOWS-1:0] = cf_win_en;
          cf_rd_err = pwrite;
        end
        REG_MNT_CTRL: begin
          cf_rd_data[MNT_CTRL_OP_LSB+:MNT_OP_W] = cf_mnt_op;
          cf_rd_data[MNT_CTRL_RANGE] = cf_mnt_range;
          cf_rd_data[MNT_CTRL_SLICE_LSB+:MNT_SLICE_FIELD_W] = cf_mnt_slice_field;
          cf_rd_err = cf_start_req && cf_start_bad;
        end
        REG_MNT_SET: begin
          cf_rd_data[SET_W-1:0] = cf_mnt_set;
          cf_rd_data[16+:WAY_W] = cf_mnt_way;
        end
        REG_MNT_BASE: cf_rd_data[PAGE_W-1:0] = cf_mnt_base;
        REG_MNT_LIMIT: cf_rd_data[PAGE_W-1:0] = cf_mnt_limit;
        REG_MNT_STATUS: begin
          cf_rd_data[MNT_ST_BUSY]  = cf_busy;
          cf_rd_data[MNT_ST_DONE]  = cf_mnt_done;
          cf_rd_data[MNT_ST_ERROR] = cf_mnt_error;
        end
        REG_ERR_STATUS: cf_rd_data[ERR_BITS-1:0] = cf_err_status;
        REG_ERR_ENABLE: begin
          cf_rd_data[ERR_BITS-1:0] = cf_err_enable;
          cf_rd_data[ERR_EN_MNT_DONE] = cf_mnt_done_enable;
        end
        REG_ERR_CORR_COUNT: begin
          cf_rd_data = cf_log_word[LOG_CORR*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_CORR_ADDR: begin
          cf_rd_data = cf_log_addr_word[LOG_CORR*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_UNCORR_ADDR: begin
          cf_rd_data = cf_log_addr_word[LOG_UNCORR*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_UNCORR_INFO: begin
          cf_rd_data = cf_log_word[LOG_UNCORR*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_MEM_ADDR: begin
          cf_rd_data = cf_log_addr_word[LOG_MEM*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_MEM_INFO: begin
          cf_rd_data = cf_log_word[LOG_MEM*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_PARITY_ADDR: begin
          cf_rd_data = cf_log_addr_word[LOG_PARITY*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_PARITY_INFO: begin
          cf_rd_data = cf_log_word[LOG_PARITY*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_PROTO_INFO: begin
          cf_rd_data = cf_log_word[LOG_PROTO*32+:32];
          cf_rd_err  = pwrite;
        end
        REG_ERR_SCRUB_COUNT: begin
          cf_rd_data = cf_scrub_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_SCRUB_ADDR: begin
          cf_rd_data = cf_scrub_line_ext[31:0];
          cf_rd_err  = pwrite;
        end
        REG_L2S_OFFERED: cf_rd_data = cf_event_count[L2S_OFFERED*EVENT_W+:EVENT_W];
        REG_L2S_ACCEPTED: cf_rd_data = cf_event_count[L2S_ACCEPTED*EVENT_W+:EVENT_W];
        REG_L2S_SKIPPED: cf_rd_data = cf_event_count[L2S_SKIPPED*EVENT_W+:EVENT_W];
        REG_BW_BEATS_NONE: cf_rd_data = cf_event_count[BW_BEATS_NONE*EVENT_W+:EVENT_W];
        REG_BW_HELD: begin
          cf_rd_data = cf_held_word;
          cf_rd_err  = pwrite;
        end
        default: cf_rd_err = 1'b1;
      endcase
    end
  end

  // Capture read data and error before the access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata <= 32'd0;
      cf_access_err <= 1'b0;
      cf_captured <= 1'b0;
    end else begin
      if (cf_capture) begin
        prdata <= cf_rd_data;
        cf_access_err <= cf_rd_err;
      end
      cf_captured <= cf_capture || (cf_captured && !cf_done);
    end
  end

  // A setup phase that met the internal reset is decoded in the first access cycle after it, so
  // PREADY is low for that one cycle. Otherwise transfers have no wait state.
  assign pready  = cf_captured;
  assign pslverr = cf_done && cf_access_err;

  // Decode writes in the access phase
  wire cf_wr = cf_done && pwrite && !cf_access_err;
  wire cf_wr_group_shadow = cf_wr && (cf_group == REG_SHADOW_MASK0[REG_ADDR_W-1:GROUP_LSB]);
  wire cf_wr_pinned = cf_wr && (paddr == REG_SHADOW_PINNED);
  wire cf_wr_win0_base = cf_wr && (paddr == REG_SHADOW_WIN0_BASE);
  wire cf_wr_win0_limit = cf_wr && (paddr == REG_SHADOW_WIN0_LIMIT);
  wire cf_wr_win1_base = cf_wr && (paddr == REG_SHADOW_WIN1_BASE);
  wire cf_wr_win1_limit = cf_wr && (paddr == REG_SHADOW_WIN1_LIMIT);
  wire cf_wr_win_en = cf_wr && (paddr == REG_SHADOW_WIN_EN);
  wire cf_wr_commit = cf_wr && (paddr == REG_COMMIT) && pstrb[0] && pwdata[0];
  wire cf_wr_mnt_ctrl = cf_wr && (paddr == REG_MNT_CTRL);
  wire cf_wr_mnt_set = cf_wr && (paddr == REG_MNT_SET);
  wire cf_wr_mnt_base = cf_wr && (paddr == REG_MNT_BASE);
  wire cf_wr_mnt_limit = cf_wr && (paddr == REG_MNT_LIMIT);
  wire cf_wr_mnt_status = cf_wr && (paddr == REG_MNT_STATUS);
  wire cf_wr_err_status = cf_wr && (paddr == REG_ERR_STATUS);
  wire cf_wr_err_enable = cf_wr && (paddr == REG_ERR_ENABLE);
  wire [L2S_COUNTERS-1:0] cf_wr_l2s = {
    cf_wr && (paddr == REG_L2S_SKIPPED),
    cf_wr && (paddr == REG_L2S_ACCEPTED),
    cf_wr && (paddr == REG_L2S_OFFERED)
  };
  wire cf_wr_shadow_bw = cf_wr && (cf_group == REG_SHADOW_BW0[REG_ADDR_W-1:GROUP_LSB]);
  wire cf_wr_bw_beats = cf_wr && (cf_group == REG_BW_BEATS0[REG_ADDR_W-1:GROUP_LSB]);
  wire cf_wr_bw_none = cf_wr && (paddr == REG_BW_BEATS_NONE);
  wire [PARTS-1:0] cf_wr_bw_part = {{(PARTS - 1) {1'b0}}, cf_wr_bw_beats} << cf_index;
  wire [EVENT_COUNTERS-1:0] cf_wr_event = {cf_wr_bw_none, cf_wr_bw_part, cf_wr_l2s};

  // Merge writes under byte strobes
  wire [P_WAYS-1:0] cf_ways_wmask = cf_wmask[P_WAYS-1:0];
  wire [PAGE_W-1:0] cf_page_wmask = cf_wmask[PAGE_W-1:0];
  wire [P_WAYS-1:0] cf_ways_wdata = pwdata[P_WAYS-1:0] & cf_ways_wmask;
  wire [PAGE_W-1:0] cf_page_wdata = pwdata[PAGE_W-1:0] & cf_page_wmask;
  wire [P_WAYS-1:0] cf_mask_new =
      (cf_shadow_masks[cf_index*P_WAYS+:P_WAYS] & ~cf_ways_wmask) | cf_ways_wdata;
  wire [P_WAYS-1:0] cf_pinned_new = (cf_shadow_pinned & ~cf_ways_wmask) | cf_ways_wdata;
  wire [SET_W-1:0] cf_mnt_set_new =
      (cf_mnt_set & ~cf_wmask[SET_W-1:0]) | (pwdata[SET_W-1:0] & cf_wmask[SET_W-1:0]);
  wire [WAY_W-1:0] cf_mnt_way_new =
      (cf_mnt_way & ~cf_wmask[16+:WAY_W]) | (pwdata[16+:WAY_W] & cf_wmask[16+:WAY_W]);
  wire [PAGE_W-1:0] cf_mnt_base_new = (cf_mnt_base & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_mnt_limit_new = (cf_mnt_limit & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_win0_base_new = (cf_shadow_win_base[0+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_win0_limit_new =
      (cf_shadow_win_limit[0+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_win1_base_new =
      (cf_shadow_win_base[PAGE_W+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_win1_limit_new =
      (cf_shadow_win_limit[PAGE_W+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [BW_RATE_W-1:0] cf_rate_wmask = cf_wmask[BW_RATE_LSB+:BW_RATE_W];
  wire [BW_BURST_W-1:0] cf_burst_wmask = cf_wmask[BW_BURST_LSB+:BW_BURST_W];
  wire [BW_RATE_W-1:0] cf_bw_rate_new =
      (cf_shadow_bw_rate[cf_index*BW_RATE_W+:BW_RATE_W] & ~cf_rate_wmask) |
      (pwdata[BW_RATE_LSB+:BW_RATE_W] & cf_rate_wmask);
  wire [BW_BURST_W-1:0] cf_bw_burst_new =
      (cf_shadow_bw_burst[cf_index*BW_BURST_W+:BW_BURST_W] & ~cf_burst_wmask) |
      (pwdata[BW_BURST_LSB+:BW_BURST_W] & cf_burst_wmask);
  wire cf_bw_en_new = cf_wmask[BW_EN_BIT] ? pwdata[BW_EN_BIT] : cf_shadow_bw_en[cf_index];

  // Write shadow registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_shadow_masks <= {PARTS * P_WAYS{1'b1}};
      cf_shadow_pinned <= {P_WAYS{1'b0}};
      cf_shadow_win_base <= {WINDOWS * PAGE_W{1'b0}};
      cf_shadow_win_limit <= {WINDOWS * PAGE_W{1'b0}};
      cf_shadow_win_en <= {WINDOWS{1'b0}};
      cf_shadow_bw_en <= {PARTS{1'b0}};
      cf_shadow_bw_rate <= {PARTS * BW_RATE_W{1'b0}};
      cf_shadow_bw_burst <= {PARTS * BW_BURST_W{1'b0}};
    end else begin
      if (cf_wr_group_shadow) cf_shadow_masks[cf_index*P_WAYS+:P_WAYS] <= cf_mask_new;
      if (cf_wr_pinned) cf_shadow_pinned <= cf_pinned_new;
      if (cf_wr_win0_base) cf_shadow_win_base[0+:PAGE_W] <= cf_win0_base_new;
      if (cf_wr_win0_limit) cf_shadow_win_limit[0+:PAGE_W] <= cf_win0_limit_new;
      if (cf_wr_win1_base) cf_shadow_win_base[PAGE_W+:PAGE_W] <= cf_win1_base_new;
      if (cf_wr_win1_limit) cf_shadow_win_limit[PAGE_W+:PAGE_W] <= cf_win1_limit_new;
      if (cf_wr_win_en && pstrb[0]) cf_shadow_win_en <= pwdata[WINDOWS-1:0];
      if (cf_wr_shadow_bw) begin
        cf_shadow_bw_en[cf_index] <= cf_bw_en_new;
        cf_shadow_bw_rate[cf_index*BW_RATE_W+:BW_RATE_W] <= cf_bw_rate_new;
        cf_shadow_bw_burst[cf_index*BW_BURST_W+:BW_BURST_W] <= cf_bw_burst_new;
      end
    end
  end

  // Commit shadow to committed set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_gen <= {GEN_W{1'b0}};
      cf_masks <= {PARTS * P_WAYS{1'b1}};
      cf_pinned <= {P_WAYS{1'b0}};
      cf_win_base <= {WINDOWS * PAGE_W{1'b0}};
      cf_win_limit <= {WINDOWS * PAGE_W{1'b0}};
      cf_win_en <= {WINDOWS{1'b0}};
      cf_bw_en <= {PARTS{1'b0}};
      cf_bw_rate <= {PARTS * BW_RATE_W{1'b0}};
      cf_bw_burst <= {PARTS * BW_BURST_W{1'b0}};
    end else if (cf_wr_commit) begin
      cf_gen <= cf_gen + 1'b1;
      cf_masks <= cf_shadow_masks;
      cf_pinned <= cf_shadow_pinned;
      cf_win_base <= cf_shadow_win_base;
      cf_win_limit <= cf_shadow_win_limit;
      cf_win_en <= cf_shadow_win_en;
      cf_bw_en <= cf_shadow_bw_en;
      cf_bw_rate <= cf_shadow_bw_rate;
      cf_bw_burst <= cf_shadow_bw_burst;
    end
  end

  // Hold maintenance request fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_mnt_start <= 1'b0;
      cf_mnt_op <= MNT_NONE;
      cf_mnt_range <= 1'b0;
      cf_mnt_slice_field <= {MNT_SLICE_FIELD_W{1'b0}};
      cf_mnt_set <= {SET_W{1'b0}};
      cf_mnt_way <= {WAY_W{1'b0}};
      cf_mnt_base <= {PAGE_W{1'b0}};
      cf_mnt_limit <= {PAGE_W{1'b0}};
    end else begin
      cf_mnt_start <= cf_wr_mnt_ctrl && pstrb[0] && pwdata[MNT_CTRL_START];
      if (cf_wr_mnt_ctrl && pstrb[0]) begin
        cf_mnt_op <= pwdata[MNT_CTRL_OP_LSB+:MNT_OP_W];
        cf_mnt_range <= pwdata[MNT_CTRL_RANGE];
      end
      if (cf_wr_mnt_ctrl && pstrb[1]) begin
        cf_mnt_slice_field <= pwdata[MNT_CTRL_SLICE_LSB+:MNT_SLICE_FIELD_W];
      end
      if (cf_wr_mnt_set) begin
        cf_mnt_set <= cf_mnt_set_new;
        cf_mnt_way <= cf_mnt_way_new;
      end
      if (cf_wr_mnt_base) cf_mnt_base <= cf_mnt_base_new;
      if (cf_wr_mnt_limit) cf_mnt_limit <= cf_mnt_limit_new;
    end
  end

  assign cf_mnt_slice = cf_mnt_slice_field[SLICE_W-1:0];

  // Record the end of an operation
  wire cf_mnt_clear_done = cf_wr_mnt_status && pstrb[0] && pwdata[MNT_ST_DONE];
  wire cf_mnt_clear_error = cf_wr_mnt_status && pstrb[0] && pwdata[MNT_ST_ERROR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_mnt_done  <= 1'b0;
      cf_mnt_error <= 1'b0;
    end else begin
      cf_mnt_done  <= mt_done || (cf_mnt_done && !cf_mnt_clear_done);
      cf_mnt_error <= (mt_done && mt_err) || (cf_mnt_error && !cf_mnt_clear_error);
    end
  end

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
      cf_occ_inc_d1  <= {P_SLICES * PARTS{1'b0}};
      cf_occ_dec_d1  <= {P_SLICES * PARTS{1'b0}};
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
      cf_occ_inc_d1  <= tp_occ_inc;
      cf_occ_dec_d1  <= tp_occ_dec;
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

  // Re-arm logs with their status bits
  wire [ERR_BITS-1:0] cf_status_clear = cf_wr_err_status && pstrb[0] ? pwdata[ERR_BITS-1:0] : {ERR_BITS{1'b0}};
  wire [LOGS-1:0] cf_log_clear = {
    cf_status_clear[ERR_PROTO],
    cf_status_clear[ERR_PARITY],
    cf_status_clear[ERR_MEM_READ] | cf_status_clear[ERR_MEM_WRITE],
    cf_status_clear[ERR_UNCORR],
    cf_status_clear[ERR_CORR]
  };

  // Update status, enable and interrupt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_err_status <= {ERR_BITS{1'b0}};
      cf_err_enable <= {ERR_BITS{1'b1}};
      cf_mnt_done_enable <= 1'b0;
      irq <= 1'b0;
    end else begin
      cf_err_status <= (cf_err_status & ~cf_status_clear) | cf_ev_set_all;
      if (cf_wr_err_enable && pstrb[0]) cf_err_enable <= pwdata[ERR_BITS-1:0];
      if (cf_wr_err_enable && pstrb[1]) cf_mnt_done_enable <= pwdata[ERR_EN_MNT_DONE];
      irq <= (|(cf_err_status & cf_err_enable)) || (cf_mnt_done && cf_mnt_done_enable);
    end
  end

  // Compute next count and occupancy
  reg [COUNT_W:0] cf_corr_sum;
  reg [DELTA_W-1:0] cf_occ_up;
  reg [DELTA_W-1:0] cf_occ_down;
  reg [PARTS*OCC_W-1:0] cf_occ_next;

  always @* begin
    cf_corr_sum = (cf_log_clear[LOG_CORR] ? {(COUNT_W + 1) {1'b0}} : {1'b0, cf_corr_count}) +
        {{(COUNT_W + 1 - CORR_DELTA_W) {1'b0}}, cf_corr_events};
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
  reg [COUNT_W:0] cf_scrub_sum;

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
    cf_scrub_sum = (cf_log_clear[LOG_CORR] ? {(COUNT_W + 1) {1'b0}} : {1'b0, cf_scrub_count}) +
        {{(COUNT_W + 1 - CORR_DELTA_W) {1'b0}}, cf_scrub_events};
  end

  // Keep the first dropped scrub, cleared and re-armed with the corrected log
  wire cf_scrub_take = cf_scrub_hit && (!cf_scrub_valid || cf_log_clear[LOG_CORR]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_scrub_valid <= 1'b0;
      cf_scrub_overflow <= 1'b0;
      cf_scrub_slice <= {SLICE_W{1'b0}};
      cf_scrub_addr <= {LINE_W{1'b0}};
      cf_scrub_count <= {COUNT_W{1'b0}};
    end else begin
      cf_scrub_count <= cf_scrub_sum[COUNT_W] ? {COUNT_W{1'b1}} : cf_scrub_sum[COUNT_W-1:0];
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

  // Gather the events of each counter
  // The beat monitors add the slices' outputs as they arrive, with no register, so that a beat is
  // counted within three cycles of its handshake.
  reg [EVENT_COUNTERS*EVENT_DELTA_W-1:0] cf_event_delta;
  integer counter;

  always @* begin
    cf_event_delta = {EVENT_COUNTERS * EVENT_DELTA_W{1'b0}};
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      for (counter = 0; counter < L2S_COUNTERS; counter = counter + 1) begin
        cf_event_delta[counter*EVENT_DELTA_W+:EVENT_DELTA_W] =
            cf_event_delta[counter*EVENT_DELTA_W+:EVENT_DELTA_W] +
            {{(EVENT_DELTA_W - 1) {1'b0}}, cf_l2s_ev_d1[counter*P_SLICES+slice]};
      end
      for (part = 0; part < PARTS; part = part + 1) begin
        cf_event_delta[(BW_BEATS0+part)*EVENT_DELTA_W+:EVENT_DELTA_W] =
            cf_event_delta[(BW_BEATS0+part)*EVENT_DELTA_W+:EVENT_DELTA_W] +
            {{(EVENT_DELTA_W - BW_MON_W) {1'b0}},
             bw_mon_part[(slice*PARTS+part)*BW_MON_W+:BW_MON_W]};
      end
      cf_event_delta[BW_BEATS_NONE*EVENT_DELTA_W+:EVENT_DELTA_W] =
          cf_event_delta[BW_BEATS_NONE*EVENT_DELTA_W+:EVENT_DELTA_W] +
          {{(EVENT_DELTA_W - BW_MON_W) {1'b0}}, bw_mon_none[slice*BW_MON_W+:BW_MON_W]};
    end
  end

  // Count events, each write clearing ahead of the events it meets
  // The events add into the low byte alone, and its carry selects the upper part or its
  // increment, which is formed from the register in parallel. This keeps the long carry chain
  // off the slice inputs. The write selects last, so the APB decode stays off the chain too.
  localparam EVENT_LOW_W = 8;
  localparam EVENT_HIGH_W = EVENT_W - EVENT_LOW_W;

  reg [EVENT_LOW_W:0] cf_event_low;
  reg [EVENT_HIGH_W-1:0] cf_event_high;
  reg [EVENT_COUNTERS*EVENT_W-1:0] cf_event_next;

  always @* begin
    for (counter = 0; counter < EVENT_COUNTERS; counter = counter + 1) begin
      cf_event_high = cf_event_count[counter*EVENT_W+EVENT_LOW_W+:EVENT_HIGH_W];
      cf_event_low = {1'b0, cf_event_count[counter*EVENT_W+:EVENT_LOW_W]} +
          {{(EVENT_LOW_W + 1 - EVENT_DELTA_W) {1'b0}},
           cf_event_delta[counter*EVENT_DELTA_W+:EVENT_DELTA_W]};
      if (cf_wr_event[counter]) begin
        cf_event_next[counter*EVENT_W+:EVENT_W] = {
          {(EVENT_W - EVENT_DELTA_W) {1'b0}}, cf_event_delta[counter*EVENT_DELTA_W+:EVENT_DELTA_W]
        };
      end else if (!cf_event_low[EVENT_LOW_W]) begin
        cf_event_next[counter*EVENT_W+:EVENT_W] = {cf_event_high, cf_event_low[EVENT_LOW_W-1:0]};
      end else if (&cf_event_high) begin
        cf_event_next[counter*EVENT_W+:EVENT_W] = {EVENT_W{1'b1}};
      end else begin
        cf_event_next[counter*EVENT_W+:EVENT_W] = {
          cf_event_high + 1'b1, cf_event_low[EVENT_LOW_W-1:0]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_l2s_ev_d1   <= {L2S_COUNTERS * P_SLICES{1'b0}};
      cf_event_count <= {EVENT_COUNTERS * EVENT_W{1'b0}};
    end else begin
      cf_l2s_ev_d1   <= {of_cnt_skip, of_cnt_accept, of_cnt_offer};
      cf_event_count <= cf_event_next;
    end
  end

  // Register count and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_corr_count <= {COUNT_W{1'b0}};
      cf_occ <= {PARTS * OCC_W{1'b0}};
    end else begin
      cf_corr_count <= cf_corr_sum[COUNT_W] ? {COUNT_W{1'b1}} : cf_corr_sum[COUNT_W-1:0];
      cf_occ <= cf_occ_next;
    end
  end

endmodule
