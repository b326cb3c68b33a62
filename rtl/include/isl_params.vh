// Isotherm LLC derived sizes

// Modules include every constant of the block and use only some of them
/* verilator lint_off UNUSEDPARAM */
//
// Include inside a module body, after the standard parameter list:
//   P_CORES, P_SLICES, P_SETS, P_WAYS, P_MSHRS, P_WBS, P_WATS, P_SNPS,
//   P_WAITS, P_GRANTS, P_PA.
// Every width below is at least one bit, so the proof size elaborates.

// Address split
localparam LINE_OFS_W = 6;
localparam LINE_W = P_PA - LINE_OFS_W;
localparam SET_W = (P_SETS > 1) ? $clog2(P_SETS) : 1;
localparam TAG_W = LINE_W - SET_W;
localparam BANKS = 4;
localparam BANK_W = 2;
localparam BANK_SETS = P_SETS / BANKS;
localparam BANK_SET_W = (BANK_SETS > 1) ? $clog2(BANK_SETS) : 1;
localparam PAGE_OFS_W = 12;
localparam PAGE_W = P_PA - PAGE_OFS_W;

// Indices
localparam CORE_W = (P_CORES > 1) ? $clog2(P_CORES) : 1;
localparam SLICE_W = (P_SLICES > 1) ? $clog2(P_SLICES) : 1;
localparam WAY_W = (P_WAYS > 1) ? $clog2(P_WAYS) : 1;
localparam MSHR_W = (P_MSHRS > 1) ? $clog2(P_MSHRS) : 1;
localparam WB_W = (P_WBS > 1) ? $clog2(P_WBS) : 1;
localparam WAT_W = (P_WATS > 1) ? $clog2(P_WATS) : 1;
localparam SNP_W = (P_SNPS > 1) ? $clog2(P_SNPS) : 1;
localparam WAIT_W = (P_WAITS > 1) ? $clog2(P_WAITS) : 1;
localparam GRANT_W = (P_GRANTS > 1) ? $clog2(P_GRANTS) : 1;

// Home tag: slice, kind and entry index, echoed by the L2
localparam HOME_IDX_W = 6;
localparam HOME_LOCAL_W = HOME_KIND_W + HOME_IDX_W;
localparam HOME_W = SLICE_W + HOME_LOCAL_W;

// Replacement state per set
localparam RRPV_SET_W = P_WAYS * RRPV_W;
localparam RANK_W = WAY_W;
localparam RANK_SET_W = P_WAYS * RANK_W;

// Line state per way (tag, valid, pending, dirty, exclusive, poison, presence, partition)
localparam WAY_STATE_W = TAG_W + 5 + P_CORES + PART_W;

// MSHRs that keep partial stash data
localparam MSHR_MERGE = (P_MSHRS < 4) ? P_MSHRS : 4;

// Entries kept for maintenance
localparam WB_KEPT = (P_WBS > 2) ? 2 : 1;
localparam SNP_KEPT = 1;

// Debt that core requests can add to a bandwidth level: four beats for each request a core can
// have outstanding, and a victim write for each writeback entry. The prefetch share and the level
// width are in isl_bw_params.vh.
localparam BW_CORE_DEBT_BEATS = 4 * REQ_CREDITS * P_CORES + 2 * P_WBS;

/* verilator lint_on UNUSEDPARAM */
