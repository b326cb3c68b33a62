[options]
mode prove
depth 1

[engines]
# The miter compares every register, which makes the step 1-inductive
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/common/isl_rr_arb.v rtl/common/isl_slice_hash.v rtl/top/isl_pf.v mutant/isl_pf.v isl_unit_start.sv isl_pf_equiv.sv --top isl_pf_equiv
prep -top isl_pf_equiv
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
mutant mutant
isl_pf_equiv.sv dv/mutants/equiv/isl_pf_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
