[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include rtl/common/isl_rr_arb.v rtl/top/isl_xbar_rdat.v mutant/isl_xbar_rdat.v isl_unit_start.sv isl_xbar_rdat_equiv.sv --top isl_xbar_rdat_equiv
prep -top isl_xbar_rdat_equiv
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
isl_xbar_rdat_equiv.sv dv/mutants/equiv/isl_xbar_rdat_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
