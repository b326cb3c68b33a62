// Tag and replacement word layout

// Each tag pipeline unit uses only some of the field offsets
/* verilator lint_off UNUSEDPARAM */

// Fields of one way, parity above the word
localparam WAY_FLAGS = 4;
localparam WAY_WORD_W = TAG_W + WAY_FLAGS + P_CORES + PART_W;
localparam WAY_CELL_W = WAY_WORD_W + 1;
localparam WAY_TAG = 0;
localparam WAY_VALID = TAG_W;
localparam WAY_PENDING = TAG_W + 1;
localparam WAY_DIRTY = TAG_W + 2;
localparam WAY_EXCL = TAG_W + 3;
localparam WAY_PRES = TAG_W + WAY_FLAGS;
localparam WAY_PART = WAY_PRES + P_CORES;

// One set of ways
localparam TAG_SET_W = P_WAYS * WAY_CELL_W;

// Replacement word, RRPVs low, ranks above, parity on top
localparam REPL_WORD_W = RRPV_SET_W + RANK_SET_W;
localparam REPL_CELL_W = REPL_WORD_W + 1;

// Op fields carried down the pipeline
localparam OFS_KIND = 0;
localparam OFS_SLOT = OFS_KIND + OPK_W;
localparam OFS_ADDR = OFS_SLOT + WAIT_W;
localparam OFS_CORE = OFS_ADDR + LINE_W;
localparam OFS_REQ = OFS_CORE + CORE_W;
localparam OFS_BEAT = OFS_REQ + REQ_OP_W;
localparam OFS_TXID = OFS_BEAT + 1;
localparam OFS_PART = OFS_TXID + TXID_W;
localparam OFS_PIN = OFS_PART + PART_W;
// A core op keeps its pull flag in the pin bit
localparam OFS_PULL = OFS_PIN;
localparam OFS_STAG = OFS_PIN + 1;
localparam OFS_MASK = OFS_STAG + STASH_TAG_W;
localparam OFS_DATA = OFS_MASK + LINE_BYTES;
localparam OFS_POISON = OFS_DATA + LINE_BITS;
localparam OFS_TGT = OFS_POISON + 2;
localparam OFS_GRANT = OFS_TGT + P_CORES;
localparam OFS_DIRTY = OFS_GRANT + GNT_W;
localparam OFS_ERR = OFS_DIRTY + 1;
localparam OFS_SACK = OFS_ERR + 1;
localparam OFS_SNP = OFS_SACK + 1;
localparam OFS_HASDATA = OFS_SNP + SNP_OP_W;
localparam OFS_GDROP = OFS_HASDATA + 1;
// A prefetch rides as a core ReadShared with this flag set
localparam OFS_PF = OFS_GDROP + P_GRANTS;
localparam OFS_REPLAY = OFS_PF + 1;
localparam PAY_W = OFS_REPLAY + 1;

// Entries open to core ops, the rest kept for maintenance
localparam [P_WBS-1:0] WB_OPEN = {P_WBS{1'b1}} >> WB_KEPT;
localparam [P_SNPS-1:0] SN_OPEN = {P_SNPS{1'b1}} >> SNP_KEPT;
localparam [P_MSHRS-1:0] MS_MERGE_OPEN = {P_MSHRS{1'b1}} >> (P_MSHRS - MSHR_MERGE);

// One-hot seeds and error information
localparam [PARTS-1:0] PART_ONE = 1;
localparam [P_CORES-1:0] CORE_ONE = 1;
localparam [P_WAYS-1:0] WAY_ONE = 1;
localparam PAGE_LINE_W = LINE_W - PAGE_W;
localparam INFO_W = 16;
localparam INFO_TAG_BIT = 7;
localparam INFO_REPL_BIT = 8;

/* verilator lint_on UNUSEDPARAM */
