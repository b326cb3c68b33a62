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
    cf_pf_en,
    cf_pf_base,
    cf_pf_limit,
    cf_pf_dist,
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
    pf_cnt_issue,
    sl_pf_drop,
    sl_pf_read,
    sl_pf_late,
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
  output reg [PF_REGIONS-1:0] cf_pf_en;
  output reg [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  output reg [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  output reg [PF_DIST_W-1:0] cf_pf_dist;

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

  // Prefetch events
  input wire pf_cnt_issue;
  input wire [P_SLICES*PF_DROP_W-1:0] sl_pf_drop;
  input wire [P_SLICES-1:0] sl_pf_read;
  input wire [P_SLICES-1:0] sl_pf_late;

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

  // Event counters in register order
  localparam L2S_COUNTERS = 3;
  localparam L2S_OFFERED = 0;
  localparam L2S_ACCEPTED = 1;
  localparam L2S_SKIPPED = 2;
  localparam PF_COUNTERS = 4;
  localparam PF_ISSUED = 0;
  localparam PF_DROPPED = 1;
  localparam PF_READS = 2;
  localparam PF_LATE = 3;
  localparam EVENT_W = 32;

  // Occupancy counter width
  localparam OCC_W = $clog2(P_SLICES * P_SETS * P_WAYS + 1);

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
  reg [PF_REGIONS-1:0] cf_shadow_pf_en;
  reg [PF_REGIONS*PAGE_W-1:0] cf_shadow_pf_base;
  reg [PF_REGIONS*PAGE_W-1:0] cf_shadow_pf_limit;
  reg [PF_DIST_W-1:0] cf_shadow_pf_dist;

  // Maintenance slice field, kept at its full width so a slice beyond the block is seen
  reg [MNT_SLICE_FIELD_W-1:0] cf_mnt_slice_field;
  reg cf_mnt_done;
  reg cf_mnt_error;

  // Error status
  reg [ERR_BITS-1:0] cf_err_status;
  reg [ERR_BITS-1:0] cf_err_enable;
  reg cf_mnt_done_enable;
  wire [ERR_BITS-1:0] cf_err_set;

  // Log register images
  wire [31:0] cf_corr_word;
  wire [31:0] cf_corr_addr_word;
  wire [31:0] cf_uncorr_word;
  wire [31:0] cf_uncorr_addr_word;
  wire [31:0] cf_mem_word;
  wire [31:0] cf_mem_addr_word;
  wire [31:0] cf_parity_word;
  wire [31:0] cf_parity_addr_word;
  wire [31:0] cf_proto_word;
  wire [31:0] cf_scrub_word;
  wire [31:0] cf_scrub_addr_word;

  // Occupancy and event counts
  wire [PARTS*OCC_W-1:0] cf_occ;
  wire [L2S_COUNTERS*EVENT_W-1:0] cf_l2s_count;
  wire [(PARTS+1)*EVENT_W-1:0] cf_bw_beats;
  wire [PF_COUNTERS*EVENT_W-1:0] cf_pf_count;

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
  integer region;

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
  reg  cf_pf_bad;
  wire cf_commit_bad = cf_part_starved || cf_win_moved || cf_bw_bad || cf_pf_bad || cf_busy;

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
    cf_pf_bad = (|cf_shadow_pf_en) &&
        ((cf_shadow_pf_dist < PF_DIST_MIN) || (cf_shadow_pf_dist > PF_DIST_MAX));
    for (region = 0; region < PF_REGIONS; region = region + 1) begin
      if (cf_shadow_pf_en[region] &&
          (cf_shadow_pf_base[region*PAGE_W+:PAGE_W] > cf_shadow_pf_limit[region*PAGE_W+:PAGE_W]))
        cf_pf_bad = 1'b1;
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

  // Build bandwidth limit and hold images
  reg [31:0] cf_shadow_bw_word;
  reg [31:0] cf_bw_word;
  reg [31:0] cf_held_word;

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

  // Build prefetch control images
  reg [31:0] cf_shadow_pf_word;
  reg [31:0] cf_pf_word;

  always @* begin
    cf_shadow_pf_word = 32'd0;
    cf_shadow_pf_word[PF_CTRL_EN_LSB+:PF_REGIONS] = cf_shadow_pf_en;
    cf_shadow_pf_word[PF_CTRL_DIST_LSB+:PF_DIST_W] = cf_shadow_pf_dist;
    cf_pf_word = 32'd0;
    cf_pf_word[PF_CTRL_EN_LSB+:PF_REGIONS] = cf_pf_en;
    cf_pf_word[PF_CTRL_DIST_LSB+:PF_DIST_W] = cf_pf_dist;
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
          cf_rd_data = cf_corr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_CORR_ADDR: begin
          cf_rd_data = cf_corr_addr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_UNCORR_ADDR: begin
          cf_rd_data = cf_uncorr_addr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_UNCORR_INFO: begin
          cf_rd_data = cf_uncorr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_MEM_ADDR: begin
          cf_rd_data = cf_mem_addr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_MEM_INFO: begin
          cf_rd_data = cf_mem_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_PARITY_ADDR: begin
          cf_rd_data = cf_parity_addr_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_PARITY_INFO: begin
          cf_rd_data = cf_parity_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_PROTO_INFO: begin
          cf_rd_data = cf_proto_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_SCRUB_COUNT: begin
          cf_rd_data = cf_scrub_word;
          cf_rd_err  = pwrite;
        end
        REG_ERR_SCRUB_ADDR: begin
          cf_rd_data = cf_scrub_addr_word;
          cf_rd_err  = pwrite;
        end
        REG_L2S_OFFERED: cf_rd_data = cf_l2s_count[L2S_OFFERED*EVENT_W+:EVENT_W];
        REG_L2S_ACCEPTED: cf_rd_data = cf_l2s_count[L2S_ACCEPTED*EVENT_W+:EVENT_W];
        REG_L2S_SKIPPED: cf_rd_data = cf_l2s_count[L2S_SKIPPED*EVENT_W+:EVENT_W];
        REG_BW_BEATS_NONE: cf_rd_data = cf_bw_beats[PARTS*EVENT_W+:EVENT_W];
        REG_BW_HELD: begin
          cf_rd_data = cf_held_word;
          cf_rd_err  = pwrite;
        end
        REG_SHADOW_PF0_BASE: cf_rd_data[PAGE_W-1:0] = cf_shadow_pf_base[0+:PAGE_W];
        REG_SHADOW_PF0_LIMIT: cf_rd_data[PAGE_W-1:0] = cf_shadow_pf_limit[0+:PAGE_W];
        REG_SHADOW_PF1_BASE: cf_rd_data[PAGE_W-1:0] = cf_shadow_pf_base[PAGE_W+:PAGE_W];
        REG_SHADOW_PF1_LIMIT: cf_rd_data[PAGE_W-1:0] = cf_shadow_pf_limit[PAGE_W+:PAGE_W];
        REG_SHADOW_PF_CTRL: cf_rd_data = cf_shadow_pf_word;
        REG_PF0_BASE: begin
          cf_rd_data[PAGE_W-1:0] = cf_pf_base[0+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_PF0_LIMIT: begin
          cf_rd_data[PAGE_W-1:0] = cf_pf_limit[0+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_PF1_BASE: begin
          cf_rd_data[PAGE_W-1:0] = cf_pf_base[PAGE_W+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_PF1_LIMIT: begin
          cf_rd_data[PAGE_W-1:0] = cf_pf_limit[PAGE_W+:PAGE_W];
          cf_rd_err = pwrite;
        end
        REG_PF_CTRL: begin
          cf_rd_data = cf_pf_word;
          cf_rd_err  = pwrite;
        end
        REG_PF_ISSUED: cf_rd_data = cf_pf_count[PF_ISSUED*EVENT_W+:EVENT_W];
        REG_PF_DROPPED: cf_rd_data = cf_pf_count[PF_DROPPED*EVENT_W+:EVENT_W];
        REG_PF_READS: cf_rd_data = cf_pf_count[PF_READS*EVENT_W+:EVENT_W];
        REG_PF_LATE: cf_rd_data = cf_pf_count[PF_LATE*EVENT_W+:EVENT_W];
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
  wire [PARTS:0] cf_wr_bw = {cf_wr_bw_none, cf_wr_bw_part};
  wire [PF_COUNTERS-1:0] cf_wr_pf = {
    cf_wr && (paddr == REG_PF_LATE),
    cf_wr && (paddr == REG_PF_READS),
    cf_wr && (paddr == REG_PF_DROPPED),
    cf_wr && (paddr == REG_PF_ISSUED)
  };
  wire cf_wr_pf0_base = cf_wr && (paddr == REG_SHADOW_PF0_BASE);
  wire cf_wr_pf0_limit = cf_wr && (paddr == REG_SHADOW_PF0_LIMIT);
  wire cf_wr_pf1_base = cf_wr && (paddr == REG_SHADOW_PF1_BASE);
  wire cf_wr_pf1_limit = cf_wr && (paddr == REG_SHADOW_PF1_LIMIT);
  wire cf_wr_pf_ctrl = cf_wr && (paddr == REG_SHADOW_PF_CTRL);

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
  wire [PAGE_W-1:0] cf_pf0_base_new = (cf_shadow_pf_base[0+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_pf0_limit_new =
      (cf_shadow_pf_limit[0+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_pf1_base_new =
      (cf_shadow_pf_base[PAGE_W+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;
  wire [PAGE_W-1:0] cf_pf1_limit_new =
      (cf_shadow_pf_limit[PAGE_W+:PAGE_W] & ~cf_page_wmask) | cf_page_wdata;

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
      cf_shadow_pf_en <= {PF_REGIONS{1'b0}};
      cf_shadow_pf_base <= {PF_REGIONS * PAGE_W{1'b0}};
      cf_shadow_pf_limit <= {PF_REGIONS * PAGE_W{1'b0}};
      cf_shadow_pf_dist <= PF_DIST_RESET;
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
      if (cf_wr_pf0_base) cf_shadow_pf_base[0+:PAGE_W] <= cf_pf0_base_new;
      if (cf_wr_pf0_limit) cf_shadow_pf_limit[0+:PAGE_W] <= cf_pf0_limit_new;
      if (cf_wr_pf1_base) cf_shadow_pf_base[PAGE_W+:PAGE_W] <= cf_pf1_base_new;
      if (cf_wr_pf1_limit) cf_shadow_pf_limit[PAGE_W+:PAGE_W] <= cf_pf1_limit_new;
      if (cf_wr_pf_ctrl && pstrb[0]) cf_shadow_pf_en <= pwdata[PF_CTRL_EN_LSB+:PF_REGIONS];
      if (cf_wr_pf_ctrl && pstrb[1]) cf_shadow_pf_dist <= pwdata[PF_CTRL_DIST_LSB+:PF_DIST_W];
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
      cf_pf_en <= {PF_REGIONS{1'b0}};
      cf_pf_base <= {PF_REGIONS * PAGE_W{1'b0}};
      cf_pf_limit <= {PF_REGIONS * PAGE_W{1'b0}};
      cf_pf_dist <= PF_DIST_RESET;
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
      cf_pf_en <= cf_shadow_pf_en;
      cf_pf_base <= cf_shadow_pf_base;
      cf_pf_limit <= cf_shadow_pf_limit;
      cf_pf_dist <= cf_shadow_pf_dist;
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

  // Clear status bits written with one, and their logs with them
  wire [ERR_BITS-1:0] cf_status_clear = cf_wr_err_status && pstrb[0] ? pwdata[ERR_BITS-1:0] : {ERR_BITS{1'b0}};

  // Update status, enable and interrupt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_err_status <= {ERR_BITS{1'b0}};
      cf_err_enable <= {ERR_BITS{1'b1}};
      cf_mnt_done_enable <= 1'b0;
      irq <= 1'b0;
    end else begin
      cf_err_status <= (cf_err_status & ~cf_status_clear) | cf_err_set;
      if (cf_wr_err_enable && pstrb[0]) cf_err_enable <= pwdata[ERR_BITS-1:0];
      if (cf_wr_err_enable && pstrb[1]) cf_mnt_done_enable <= pwdata[ERR_EN_MNT_DONE];
      irq <= (|(cf_err_status & cf_err_enable)) || (cf_mnt_done && cf_mnt_done_enable);
    end
  end

  // Keep the error logs
  isl_cfg_log #(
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
  ) u_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .sl_err_valid       (sl_err_valid),
      .sl_err_kind        (sl_err_kind),
      .sl_err_addr        (sl_err_addr),
      .sl_err_info        (sl_err_info),
      .sl_err_more        (sl_err_more),
      .sl_err_drops       (sl_err_drops),
      .xb_err_valid       (xb_err_valid),
      .xb_err_kind        (xb_err_kind),
      .xb_err_slice       (xb_err_slice),
      .xb_err_info        (xb_err_info),
      .xb_err_many        (xb_err_many),
      .cf_status_clear    (cf_status_clear),
      .cf_err_set         (cf_err_set),
      .cf_corr_word       (cf_corr_word),
      .cf_corr_addr_word  (cf_corr_addr_word),
      .cf_uncorr_word     (cf_uncorr_word),
      .cf_uncorr_addr_word(cf_uncorr_addr_word),
      .cf_mem_word        (cf_mem_word),
      .cf_mem_addr_word   (cf_mem_addr_word),
      .cf_parity_word     (cf_parity_word),
      .cf_parity_addr_word(cf_parity_addr_word),
      .cf_proto_word      (cf_proto_word),
      .cf_scrub_word      (cf_scrub_word),
      .cf_scrub_addr_word (cf_scrub_addr_word)
  );

  // Count occupancy and events
  isl_cfg_mon #(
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
  ) u_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .tp_occ_inc   (tp_occ_inc),
      .tp_occ_dec   (tp_occ_dec),
      .of_cnt_offer (of_cnt_offer),
      .of_cnt_accept(of_cnt_accept),
      .of_cnt_skip  (of_cnt_skip),
      .bw_mon_part  (bw_mon_part),
      .bw_mon_none  (bw_mon_none),
      .pf_cnt_issue (pf_cnt_issue),
      .sl_pf_drop   (sl_pf_drop),
      .sl_pf_read   (sl_pf_read),
      .sl_pf_late   (sl_pf_late),
      .cf_l2s_clear (cf_wr_l2s),
      .cf_bw_clear  (cf_wr_bw),
      .cf_pf_clear  (cf_wr_pf),
      .cf_occ       (cf_occ),
      .cf_l2s_count (cf_l2s_count),
      .cf_bw_beats  (cf_bw_beats),
      .cf_pf_count  (cf_pf_count)
  );

endmodule
