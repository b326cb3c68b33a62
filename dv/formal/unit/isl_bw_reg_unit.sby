[tasks]
proof
full

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
proof: read_slang -D FORMAL -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 -G P_PF_QUEUE=2 -G P_PF_MSHRS=2 -I rtl/include rtl/slice/isl_bw_reg.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_bw_reg_unit.sv --top isl_bw_reg
full: read_slang -D FORMAL -I rtl/include rtl/slice/isl_bw_reg.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_bw_reg_unit.sv --top isl_bw_reg
prep -top isl_bw_reg
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
dv/formal/unit dv/formal/unit
