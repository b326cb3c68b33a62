[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 -I rtl/include rtl/top/isl_cfg_count.v rtl/top/isl_cfg_log.v rtl/top/isl_cfg_mon.v rtl/top/isl_cfg.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_cfg_gen_contract.sv dv/formal/unit/isl_cfg_bw_contract.sv dv/formal/unit/isl_cfg_unit.sv --top isl_cfg
prep -top isl_cfg
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
dv/formal/unit dv/formal/unit
