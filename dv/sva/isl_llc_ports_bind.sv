// Top-level port checks, bound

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
) u_isl_llc_ports_sva (.*);
