[options]
mode prove

[engines]
# Merge the matching registers of the two copies before the proof, which
# otherwise takes minutes.
abc scorr; pdr

[script]
read_slang -I rtl/include rtl/common/isl_ram_2p.v rtl/common/isl_prio_enc.v rtl/slice/isl_fe_bank_chk.v rtl/slice/isl_wait_buf.v mutant/isl_wait_buf.v isl_unit_start.sv isl_wait_buf_equiv.sv --top isl_wait_buf_equiv
prep -top isl_wait_buf_equiv
flatten
memory_map
opt -fast
async2sync
# Start the unreset RAM contents at zero in both copies, so the two hold the
# same data as they would in one chip.
setundef -init -zero
chformal -lower

[files]
rtl rtl
mutant mutant
isl_wait_buf_equiv.sv dv/mutants/equiv/isl_wait_buf_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
