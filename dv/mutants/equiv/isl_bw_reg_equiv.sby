[options]
mode prove
depth 1

[engines]
# The miter compares every register, which makes the step 1-inductive
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/slice/isl_bw_reg.v mutant/isl_bw_reg.v isl_unit_start.sv isl_bw_reg_equiv.sv --top isl_bw_reg_equiv
prep -top isl_bw_reg_equiv
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
mutant mutant
isl_bw_reg_equiv.sv dv/mutants/equiv/isl_bw_reg_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
