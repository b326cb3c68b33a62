[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -I rtl/include rtl/common/isl_fifo.v rtl/common/isl_slice_hash.v rtl/common/isl_rr_arb.v rtl/common/isl_prio_enc.v rtl/top/isl_stash_agen.v rtl/top/isl_stash_txn.v rtl/top/isl_stash.v mutant/isl_stash.v isl_unit_start.sv isl_stash_equiv.sv --top isl_stash_equiv
prep -top isl_stash_equiv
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
isl_stash_equiv.sv dv/mutants/equiv/isl_stash_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
