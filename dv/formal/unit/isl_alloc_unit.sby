[tasks]
proof
full

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
proof: read_slang -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_PA=16 -I rtl/include -I rtl/common rtl/common/isl_prio_enc.v rtl/slice/isl_alloc.v dv/formal/unit/isl_alloc_unit.sv --top isl_alloc_unit
full: read_slang -I rtl/include -I rtl/common rtl/common/isl_prio_enc.v rtl/slice/isl_alloc.v dv/formal/unit/isl_alloc_unit.sv --top isl_alloc_unit
prep -top isl_alloc_unit

[files]
rtl rtl
dv/formal/unit dv/formal/unit
