[options]
mode prove

[engines]
# Merge the matching registers of the two copies before the proof, which
# otherwise takes minutes.
abc scorr; pdr

[script]
read_slang -I rtl/include rtl/common/isl_ram_2p.v rtl/common/isl_prio_enc.v rtl/common/isl_fifo.v rtl/slice/isl_fe_bank_chk.v rtl/slice/isl_wait_buf.v rtl/slice/isl_fe_queue.v rtl/slice/isl_fe_arb.v rtl/slice/isl_fe_ms_gate.v rtl/slice/isl_slice_fe.v mutant/isl_slice_fe.v isl_unit_start.sv isl_slice_fe_equiv.sv --top isl_slice_fe_equiv
prep -top isl_slice_fe_equiv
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
isl_slice_fe_equiv.sv dv/mutants/equiv/isl_slice_fe_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
