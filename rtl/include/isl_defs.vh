// Isotherm LLC constants

// Modules include every constant of the block and use only some of them
/* verilator lint_off UNUSEDPARAM */

// Line and beat
localparam LINE_BITS = 512;
localparam BEAT_BITS = 256;
localparam BEAT_BYTES = 32;
localparam LINE_BYTES = 64;
localparam WORD_BITS = 64;
localparam CHECK_BITS = 8;

// Core request opcodes (REQ)
localparam REQ_OP_W = 3;
localparam [REQ_OP_W-1:0] REQ_READ_SHARED = 3'd0;
localparam [REQ_OP_W-1:0] REQ_READ_UNIQUE = 3'd1;
localparam [REQ_OP_W-1:0] REQ_CLEAN_UNIQUE = 3'd2;
localparam [REQ_OP_W-1:0] REQ_WRITE_BACK = 3'd3;
localparam [REQ_OP_W-1:0] REQ_EVICT = 3'd4;

// Core response opcodes (RDAT)
localparam RSP_OP_W = 3;
localparam [RSP_OP_W-1:0] RSP_DATA = 3'd0;
localparam [RSP_OP_W-1:0] RSP_GRANT = 3'd1;
localparam [RSP_OP_W-1:0] RSP_WRITE_GO = 3'd2;
localparam [RSP_OP_W-1:0] RSP_WRITE_STALE = 3'd3;
localparam [RSP_OP_W-1:0] RSP_EVICT_ACK = 3'd4;
localparam [RSP_OP_W-1:0] RSP_ERROR = 3'd5;

// Grant classes
localparam GNT_W = 2;
localparam [GNT_W-1:0] GNT_NONE = 2'd0;
localparam [GNT_W-1:0] GNT_S = 2'd1;
localparam [GNT_W-1:0] GNT_E = 2'd2;
localparam [GNT_W-1:0] GNT_RO = 2'd3;

// Snoop opcodes (SNP)
localparam SNP_OP_W = 3;
localparam [SNP_OP_W-1:0] SNP_SHARED = 3'd0;
localparam [SNP_OP_W-1:0] SNP_INV = 3'd1;
localparam [SNP_OP_W-1:0] SNP_RANGE_RECALL = 3'd2;
localparam [SNP_OP_W-1:0] SNP_RANGE_INV = 3'd3;
localparam [SNP_OP_W-1:0] SNP_STASH = 3'd4;

// Snoop response opcodes (SRSP)
// Opcodes from SRSP_STASH_ACCEPT up go to the offer table, the others by their home kind.
localparam SRSP_OP_W = 3;
localparam [SRSP_OP_W-1:0] SRSP_ACK = 3'd0;
localparam [SRSP_OP_W-1:0] SRSP_ACK_DATA = 3'd1;
localparam [SRSP_OP_W-1:0] SRSP_COMP_ACK = 3'd2;
localparam [SRSP_OP_W-1:0] SRSP_RANGE_ACK = 3'd3;
localparam [SRSP_OP_W-1:0] SRSP_STASH_ACCEPT = 3'd4;
localparam [SRSP_OP_W-1:0] SRSP_STASH_DECLINE = 3'd5;

// Home tag kinds
localparam HOME_KIND_W = 2;
localparam [HOME_KIND_W-1:0] HOME_GRANT = 2'd0;
localparam [HOME_KIND_W-1:0] HOME_SNOOP = 2'd1;
localparam [HOME_KIND_W-1:0] HOME_WBUF = 2'd2;
localparam [HOME_KIND_W-1:0] HOME_RANGE = 2'd3;

// Core port sizes
localparam TXID_W = 4;
localparam PART_W = 3;
localparam PARTS = 8;
localparam REQ_CREDITS = 16;
localparam SNP_CREDITS = 4;

// RDAT lane classes, in crossbar priority order
localparam RCLS_W = 2;
localparam [RCLS_W-1:0] RCLS_CRIT = 2'd0;
localparam [RCLS_W-1:0] RCLS_FILL = 2'd1;
localparam [RCLS_W-1:0] RCLS_OTHER = 2'd2;

// Stash port
localparam STASH_DATA_W = 512;
localparam STASH_STRB_W = 64;
localparam STASH_ID_W = 4;
localparam STASH_USER_W = 8;
localparam STASH_OUTSTANDING = 32;

// Stash hint fields of AWUSER
localparam AWUSER_PIN = 0;
localparam AWUSER_PART_LSB = 1;
localparam AWUSER_L2 = 4;
localparam AWUSER_CORE_LSB = 5;
localparam STASH_CORE_W = 3;

// Stash line tag: transaction index, then the L2 stash hint and the partition, which ride
// with the line write to its acknowledgment so that the slice can make the offer there
localparam STASH_TXN_W = 5;
localparam STAG_TXN_LSB = 0;
localparam STAG_L2 = STAG_TXN_LSB + STASH_TXN_W;
localparam STAG_CORE_LSB = STAG_L2 + 1;
localparam STAG_PART_LSB = STAG_CORE_LSB + STASH_CORE_W;
localparam STASH_TAG_W = STAG_PART_LSB + PART_W;

// Memory master
localparam MEM_DATA_W = 256;
localparam MEM_ID_W = 6;
localparam MEM_LEN_W = 8;

// AXI encodings
localparam [1:0] AXI_BURST_FIXED = 2'd0;
localparam [1:0] AXI_BURST_INCR = 2'd1;
localparam [1:0] AXI_BURST_WRAP = 2'd2;
localparam [1:0] AXI_RESP_OKAY = 2'd0;
localparam [1:0] AXI_RESP_EXOKAY = 2'd1;
localparam [1:0] AXI_RESP_SLVERR = 2'd2;
localparam [1:0] AXI_RESP_DECERR = 2'd3;

// Configuration
localparam GEN_W = 8;
localparam WINDOWS = 2;
localparam WIN_ST_W = 2;
localparam [WIN_ST_W-1:0] WIN_CLOSED = 2'd0;
localparam [WIN_ST_W-1:0] WIN_OPENING = 2'd1;
localparam [WIN_ST_W-1:0] WIN_OPEN = 2'd2;
localparam [WIN_ST_W-1:0] WIN_CLOSING = 2'd3;

// Bandwidth limits: settings, level units and monitor pulses
localparam BW_RATE_W = 12;
localparam BW_BURST_W = 8;
localparam [BW_RATE_W-1:0] BW_RATE_MIN = 12'd1;
localparam [BW_RATE_W-1:0] BW_RATE_MAX = 12'd2048;
localparam [BW_BURST_W-1:0] BW_BURST_MIN = 8'd4;
localparam BW_UNIT_W = 10;
localparam BW_MON_W = 3;

// Stream prefetcher: regions, DISTANCE and its reset value, streams per core at full size
localparam PF_REGIONS = 2;
localparam PF_DIST_W = 6;
localparam [PF_DIST_W-1:0] PF_DIST_MIN = 6'd1;
localparam [PF_DIST_W-1:0] PF_DIST_MAX = 6'd32;
localparam [PF_DIST_W-1:0] PF_DIST_RESET = 6'd16;
localparam PF_DROP_W = 2;

// Prefetch drop reasons, for checkers and cover points
localparam PFD_W = 3;
localparam [PFD_W-1:0] PFD_SWEEP = 3'd0;
localparam [PFD_W-1:0] PFD_HIT = 3'd1;
localparam [PFD_W-1:0] PFD_BUSY = 3'd2;
localparam [PFD_W-1:0] PFD_WIN = 3'd3;
localparam [PFD_W-1:0] PFD_HELD = 3'd4;
localparam [PFD_W-1:0] PFD_MSHR = 3'd5;
localparam [PFD_W-1:0] PFD_WAY = 3'd6;
localparam [PFD_W-1:0] PFD_WB = 3'd7;

// Protocol log INFO of an SRSP or WDAT message: core, SRSP opcode, WDAT, SRSP, home tag
localparam PINFO_CORE_LSB = 13;
localparam PINFO_OP_LSB = 10;
localparam PINFO_WDAT = 9;
localparam PINFO_SRSP = 8;

// Slice error events
// A held event waits at most a dozen cycles for its turn and gains at most two further events a
// cycle, so their count never passes 31.
localparam ERR_MORE_W = 5;

// Replacement
localparam RRPV_W = 2;
localparam [RRPV_W-1:0] RRPV_INSERT = 2'd2;
localparam [RRPV_W-1:0] RRPV_MAX = 2'd3;

// Maintenance operations
localparam MNT_OP_W = 3;
localparam [MNT_OP_W-1:0] MNT_NONE = 3'd0;
localparam [MNT_OP_W-1:0] MNT_CLEAN = 3'd1;
localparam [MNT_OP_W-1:0] MNT_RECALL = 3'd2;
localparam [MNT_OP_W-1:0] MNT_INVALIDATE = 3'd3;
localparam [MNT_OP_W-1:0] MNT_WIN_SWEEP = 3'd4;

// Slice op kinds
localparam OPK_W = 3;
localparam [OPK_W-1:0] OPK_CORE = 3'd0;
localparam [OPK_W-1:0] OPK_STASH = 3'd1;
localparam [OPK_W-1:0] OPK_INSTALL = 3'd2;
localparam [OPK_W-1:0] OPK_SNP_DONE = 3'd3;
localparam [OPK_W-1:0] OPK_WB_DATA = 3'd4;
localparam [OPK_W-1:0] OPK_SCRUB = 3'd5;
localparam [OPK_W-1:0] OPK_MAINT = 3'd6;
localparam [OPK_W-1:0] OPK_INIT = 3'd7;

// Park reasons
localparam PK_W = 3;
localparam [PK_W-1:0] PK_LINE = 3'd0;
localparam [PK_W-1:0] PK_MSHR = 3'd1;
localparam [PK_W-1:0] PK_WB = 3'd2;
localparam [PK_W-1:0] PK_SNP = 3'd3;
localparam [PK_W-1:0] PK_GRANT = 3'd4;
localparam [PK_W-1:0] PK_WAY = 3'd5;
localparam [PK_W-1:0] PK_RSP = 3'd6;
localparam [PK_W-1:0] PK_WIN = 3'd7;

// MSHR kinds
localparam MSK_W = 2;
localparam [MSK_W-1:0] MSK_CORE_RS = 2'd0;
localparam [MSK_W-1:0] MSK_CORE_RU = 2'd1;
localparam [MSK_W-1:0] MSK_STASH = 2'd2;
localparam [MSK_W-1:0] MSK_PF = 2'd3;

// Writeback entry kinds
localparam WBK_W = 1;
localparam [WBK_W-1:0] WBK_VICTIM = 1'b0;
localparam [WBK_W-1:0] WBK_WRITEGO = 1'b1;

// Data array commands
localparam DC_OP_W = 3;
localparam [DC_OP_W-1:0] DC_RD = 3'd0;
localparam [DC_OP_W-1:0] DC_RD_WB = 3'd1;
localparam [DC_OP_W-1:0] DC_WR = 3'd2;
localparam [DC_OP_W-1:0] DC_RD_WB_WR = 3'd3;
localparam [DC_OP_W-1:0] DC_MERGE = 3'd4;

/* verilator lint_on UNUSEDPARAM */
