[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 -I rtl/include -I rtl/common rtl/common/isl_prio_enc.v rtl/slice/isl_win_ctl.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_range_snoop_contract.sv dv/formal/unit/isl_win_ctl_unit.sv --top isl_win_ctl
prep -top isl_win_ctl
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
dv/formal/unit dv/formal/unit
