[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -I rtl/include -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 rtl/common/isl_prio_enc.v rtl/common/isl_fifo.v rtl/top/isl_maint_walk.v mutant/isl_maint_walk.v --top isl_maint_walk --top isl_maint_walk_mutant
proc
memory_map
opt -fast
async2sync
miter -equiv -flatten -ignore_gold_x isl_maint_walk isl_maint_walk_mutant isl_maint_walk_miter
read_verilog -sv -formal isl_unit_start.sv
read_verilog -sv -formal isl_maint_walk_equiv.sv
hierarchy -top isl_maint_walk_equiv
proc
flatten
setundef -undriven -anyseq
setundef -zero
# Start the unreset registers at zero in both copies, as in one chip
setundef -init -zero
async2sync
chformal -lower
memory_map
techmap
opt -fast
setundef -zero
setundef -undriven -zero

[files]
rtl rtl
mutant mutant
isl_maint_walk_equiv.sv dv/mutants/equiv/isl_maint_walk_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
