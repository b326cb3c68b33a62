// Isotherm LLC bandwidth level sizes

// Include after isl_params.vh in a module that also has P_PF_QUEUE and P_PF_MSHRS.
//
// Lowest level in beats: the core debt, and four beats (fill and victim write) for each
// prefetch in the slice's queue or prefetch MSHRs, since those can be charged after a hold
// starts. The level keeps one spare bit beyond it.
localparam BW_PF_DEBT_BEATS = 4 * (P_PF_QUEUE + P_PF_MSHRS);
localparam BW_DEBT_BEATS = BW_CORE_DEBT_BEATS + BW_PF_DEBT_BEATS;
localparam BW_LEVEL_W = $clog2((BW_DEBT_BEATS + 4) * (1 << BW_UNIT_W)) + 2;
