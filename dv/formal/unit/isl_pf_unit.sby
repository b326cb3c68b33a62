[tasks]
proof
streams
cover

[options]
proof: mode prove
proof: depth 2
streams: mode prove
cover: mode cover
cover: depth 12

[engines]
proof: smtbmc yices
streams: abc pdr
cover: smtbmc yices

[script]
proof: read_slang -D FORMAL -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 -G P_PF_STREAMS=1 -I rtl/include rtl/common/isl_rr_arb.v rtl/common/isl_slice_hash.v rtl/top/isl_pf.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_pf_unit.sv --top isl_pf
streams: read_slang -D FORMAL -G P_PA=16 -I rtl/include rtl/common/isl_rr_arb.v rtl/common/isl_slice_hash.v rtl/top/isl_pf.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_pf_unit.sv --top isl_pf
cover: read_slang -D FORMAL -D COVER_PF -G P_CORES=2 -G P_SLICES=2 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 -I rtl/include rtl/common/isl_rr_arb.v rtl/common/isl_slice_hash.v rtl/top/isl_pf.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_pf_unit.sv --top isl_pf
prep -top isl_pf
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
dv/formal/unit dv/formal/unit
