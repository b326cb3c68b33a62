[options]
mode prove

[engines]
abc &get -n; &scorr; &put; pdr

[script]
read_slang -I rtl/include rtl/slice/isl_rsp.v mutant/isl_rsp.v isl_unit_start.sv isl_rsp_equiv.sv --top isl_rsp_equiv
prep -top isl_rsp_equiv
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
isl_rsp_equiv.sv dv/mutants/equiv/isl_rsp_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
