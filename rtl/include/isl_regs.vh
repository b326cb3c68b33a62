// Isotherm LLC register map (APB byte offsets)

// Modules include every constant of the block and use only some of them
/* verilator lint_off UNUSEDPARAM */

localparam REG_ADDR_W = 12;

// Identification and commit
localparam [REG_ADDR_W-1:0] REG_ID = 12'h000;
localparam [REG_ADDR_W-1:0] REG_COMMIT = 12'h004;
localparam [REG_ADDR_W-1:0] REG_SLICE_GEN = 12'h008;
localparam [REG_ADDR_W-1:0] REG_WIN_STATE = 12'h00C;

// Shadow settings
localparam [REG_ADDR_W-1:0] REG_SHADOW_MASK0 = 12'h020;
localparam [REG_ADDR_W-1:0] REG_SHADOW_PINNED = 12'h040;
localparam [REG_ADDR_W-1:0] REG_SHADOW_WIN0_BASE = 12'h050;
localparam [REG_ADDR_W-1:0] REG_SHADOW_WIN0_LIMIT = 12'h054;
localparam [REG_ADDR_W-1:0] REG_SHADOW_WIN1_BASE = 12'h058;
localparam [REG_ADDR_W-1:0] REG_SHADOW_WIN1_LIMIT = 12'h05C;
localparam [REG_ADDR_W-1:0] REG_SHADOW_WIN_EN = 12'h060;

// Committed settings, read only
localparam [REG_ADDR_W-1:0] REG_MASK0 = 12'h080;
localparam [REG_ADDR_W-1:0] REG_PINNED = 12'h0A0;
localparam [REG_ADDR_W-1:0] REG_WIN0_BASE = 12'h0B0;
localparam [REG_ADDR_W-1:0] REG_WIN0_LIMIT = 12'h0B4;
localparam [REG_ADDR_W-1:0] REG_WIN1_BASE = 12'h0B8;
localparam [REG_ADDR_W-1:0] REG_WIN1_LIMIT = 12'h0BC;
localparam [REG_ADDR_W-1:0] REG_WIN_EN = 12'h0C0;

// Maintenance
localparam [REG_ADDR_W-1:0] REG_MNT_CTRL = 12'h100;
localparam [REG_ADDR_W-1:0] REG_MNT_SET = 12'h104;
localparam [REG_ADDR_W-1:0] REG_MNT_BASE = 12'h108;
localparam [REG_ADDR_W-1:0] REG_MNT_LIMIT = 12'h10C;
localparam [REG_ADDR_W-1:0] REG_MNT_STATUS = 12'h110;

// Errors
localparam [REG_ADDR_W-1:0] REG_ERR_STATUS = 12'h200;
localparam [REG_ADDR_W-1:0] REG_ERR_ENABLE = 12'h204;
localparam [REG_ADDR_W-1:0] REG_ERR_CORR_COUNT = 12'h210;
localparam [REG_ADDR_W-1:0] REG_ERR_CORR_ADDR = 12'h214;
localparam [REG_ADDR_W-1:0] REG_ERR_UNCORR_ADDR = 12'h218;
localparam [REG_ADDR_W-1:0] REG_ERR_UNCORR_INFO = 12'h21C;
localparam [REG_ADDR_W-1:0] REG_ERR_MEM_ADDR = 12'h220;
localparam [REG_ADDR_W-1:0] REG_ERR_MEM_INFO = 12'h224;
localparam [REG_ADDR_W-1:0] REG_ERR_PARITY_ADDR = 12'h228;
localparam [REG_ADDR_W-1:0] REG_ERR_PARITY_INFO = 12'h22C;
localparam [REG_ADDR_W-1:0] REG_ERR_PROTO_INFO = 12'h230;
localparam [REG_ADDR_W-1:0] REG_ERR_SCRUB_COUNT = 12'h234;
localparam [REG_ADDR_W-1:0] REG_ERR_SCRUB_ADDR = 12'h238;

// Occupancy, one register per partition
localparam [REG_ADDR_W-1:0] REG_OCC0 = 12'h300;

// L2 stash offer counters, summed over the slices
localparam [REG_ADDR_W-1:0] REG_L2S_OFFERED = 12'h340;
localparam [REG_ADDR_W-1:0] REG_L2S_ACCEPTED = 12'h344;
localparam [REG_ADDR_W-1:0] REG_L2S_SKIPPED = 12'h348;

// Bandwidth limits and beat monitors, one register per partition
localparam [REG_ADDR_W-1:0] REG_SHADOW_BW0 = 12'h400;
localparam [REG_ADDR_W-1:0] REG_BW0 = 12'h420;
localparam [REG_ADDR_W-1:0] REG_BW_BEATS0 = 12'h440;
localparam [REG_ADDR_W-1:0] REG_BW_BEATS_NONE = 12'h460;
localparam [REG_ADDR_W-1:0] REG_BW_HELD = 12'h464;

// Prefetch regions (pages), control and counters summed over the slices
localparam [REG_ADDR_W-1:0] REG_SHADOW_PF0_BASE = 12'h480;
localparam [REG_ADDR_W-1:0] REG_SHADOW_PF0_LIMIT = 12'h484;
localparam [REG_ADDR_W-1:0] REG_SHADOW_PF1_BASE = 12'h488;
localparam [REG_ADDR_W-1:0] REG_SHADOW_PF1_LIMIT = 12'h48C;
localparam [REG_ADDR_W-1:0] REG_SHADOW_PF_CTRL = 12'h490;
localparam [REG_ADDR_W-1:0] REG_PF0_BASE = 12'h4A0;
localparam [REG_ADDR_W-1:0] REG_PF0_LIMIT = 12'h4A4;
localparam [REG_ADDR_W-1:0] REG_PF1_BASE = 12'h4A8;
localparam [REG_ADDR_W-1:0] REG_PF1_LIMIT = 12'h4AC;
localparam [REG_ADDR_W-1:0] REG_PF_CTRL = 12'h4B0;
localparam [REG_ADDR_W-1:0] REG_PF_ISSUED = 12'h4C0;
localparam [REG_ADDR_W-1:0] REG_PF_DROPPED = 12'h4C4;
localparam [REG_ADDR_W-1:0] REG_PF_READS = 12'h4C8;
localparam [REG_ADDR_W-1:0] REG_PF_LATE = 12'h4CC;

// PF_CTRL fields: one enable bit per region, then DISTANCE
localparam PF_CTRL_EN_LSB = 0;
localparam PF_CTRL_DIST_LSB = 8;

// Bandwidth limit fields
localparam BW_RATE_LSB = 0;
localparam BW_BURST_LSB = 16;
localparam BW_EN_BIT = 31;

// Error status bits
localparam ERR_BITS = 6;
localparam ERR_CORR = 0;
localparam ERR_UNCORR = 1;
localparam ERR_MEM_READ = 2;
localparam ERR_MEM_WRITE = 3;
localparam ERR_PARITY = 4;
localparam ERR_PROTO = 5;

// Interrupt enable of MNT_STATUS.DONE, in ERR_ENABLE byte 1
localparam ERR_EN_MNT_DONE = 8;

// Protocol log kinds beside ERR_PROTO, reported by the crossbar
localparam [2:0] ERR_KIND_NO_CREDIT = 3'd6;
localparam [2:0] ERR_KIND_NO_SLICE = 3'd7;

// Log register fields
localparam LOG_COUNT_W = 16;
localparam LOG_LINE_HI_LSB = 16;
localparam LOG_SLICE_LSB = 20;
localparam LOG_KIND_LSB = 24;
localparam LOG_OVERFLOW = 30;
localparam LOG_VALID = 31;

// Bit of the data error INFO set when the error's scrub was dropped
localparam INFO_SCRUB_DROP = 15;

// MNT_CTRL fields
localparam MNT_CTRL_START = 0;
localparam MNT_CTRL_OP_LSB = 1;
localparam MNT_CTRL_RANGE = 4;
localparam MNT_CTRL_SLICE_LSB = 8;
localparam MNT_SLICE_FIELD_W = 2;

// MNT_STATUS bits
localparam MNT_ST_BUSY = 0;
localparam MNT_ST_DONE = 1;
localparam MNT_ST_ERROR = 2;

// Identification value
localparam [31:0] ISL_ID_VALUE = 32'h4953_4C04;

/* verilator lint_on UNUSEDPARAM */
