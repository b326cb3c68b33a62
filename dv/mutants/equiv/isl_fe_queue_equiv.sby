[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include rtl/common/isl_fifo.v rtl/slice/isl_fe_queue.v mutant/isl_fe_queue.v isl_unit_start.sv isl_fe_queue_equiv.sv --top isl_fe_queue_equiv
prep -top isl_fe_queue_equiv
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
isl_fe_queue_equiv.sv dv/mutants/equiv/isl_fe_queue_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
