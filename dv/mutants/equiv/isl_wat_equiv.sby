[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include rtl/common/isl_prio_enc.v rtl/slice/isl_wat.v mutant/isl_wat.v isl_unit_start.sv isl_wat_equiv.sv --top isl_wat_equiv
prep -top isl_wat_equiv
flatten
memory_map
opt -fast
async2sync
# Start the unreset registers and arrays at zero in both copies, as in one chip
setundef -init -zero
chformal -lower

[files]
rtl rtl
mutant mutant
isl_wat_equiv.sv dv/mutants/equiv/isl_wat_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
