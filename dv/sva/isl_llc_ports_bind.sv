// Top-level port checks, bound

// A netlist keeps no window state by name, so the gate-level runs check single writers only
`ifdef ISL_GATE_LEVEL
bind isl_llc isl_llc_ports_sva #(
    .P_CORES(P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS(P_SETS),
    .P_WAYS(P_WAYS),
    .P_MSHRS(P_MSHRS),
    .P_WBS(P_WBS),
    .P_WATS(P_WATS),
    .P_SNPS(P_SNPS),
    .P_WAITS(P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA(P_PA)
) u_isl_llc_ports_sva (
    .*,
    .win_state('0),
    .slice_gen('0),
    .cf_gen('0),
    .cf_win_base('0),
    .cf_win_limit('0)
);
`else
bind isl_llc isl_llc_ports_sva #(
    .P_CORES(P_CORES),
    .P_SLICES(P_SLICES),
    .P_SETS(P_SETS),
    .P_WAYS(P_WAYS),
    .P_MSHRS(P_MSHRS),
    .P_WBS(P_WBS),
    .P_WATS(P_WATS),
    .P_SNPS(P_SNPS),
    .P_WAITS(P_WAITS),
    .P_GRANTS(P_GRANTS),
    .P_PA(P_PA),
    .P_CHECK_WINDOWS(1)
) u_isl_llc_ports_sva (
    .*,
    .win_state(wc_win_state),
    .slice_gen(tp_gen),
    .cf_gen(cf_gen),
    .cf_win_base(cf_win_base),
    .cf_win_limit(cf_win_limit)
);
`endif
