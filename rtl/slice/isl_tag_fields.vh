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

/* verilator lint_on UNUSEDPARAM */
