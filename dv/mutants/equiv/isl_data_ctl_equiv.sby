[options]
mode prove
depth 1

[engines]
# The miter asserts that every register agrees in both copies, which makes the step
# 1-inductive. abc pdr after register correspondence had not finished after 10 minutes.
smtbmc bitwuzla

[script]
read_slang -I rtl/include -I rtl/common rtl/common/isl_ram_sp.v rtl/common/isl_secded_enc.v rtl/common/isl_secded_dec.v rtl/slice/isl_data_ctl.v mutant/isl_data_ctl.v isl_unit_start.sv isl_data_ctl_equiv.sv --top isl_data_ctl_equiv
prep -top isl_data_ctl_equiv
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
isl_data_ctl_equiv.sv dv/mutants/equiv/isl_data_ctl_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
