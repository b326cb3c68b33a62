[options]
mode prove

[engines]
# Property-directed reachability finds the invariant that the two copies hold the same state
# from the first edge after reset on, which plain induction does not.
abc pdr

[script]
read_slang -I rtl/include -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 rtl/common/isl_rr_arb.v rtl/common/isl_prio_enc.v rtl/common/isl_fifo.v rtl/slice/isl_wat.v rtl/slice/isl_mem_master.v rtl/slice/isl_wb.v mutant/isl_wb.v --top isl_wb --top isl_wb_mutant
proc
memory_map
opt -fast
async2sync
miter -equiv -flatten -ignore_gold_x isl_wb isl_wb_mutant isl_wb_miter
read_verilog -sv -formal isl_unit_start.sv
read_verilog -sv -formal isl_wb_equiv.sv
hierarchy -top isl_wb_equiv
proc
flatten
setundef -undriven -anyseq
# Give constant x bits the same value in both copies
setundef -zero
# Start the unreset registers at zero in both copies, as in one chip
setundef -init -zero
async2sync
chformal -lower
# Lower memories and cells here, so no undefined constant reaches the AIGER writer
memory_map
techmap
opt -fast
setundef -zero
setundef -undriven -zero

[files]
rtl rtl
mutant mutant
isl_wb_equiv.sv dv/mutants/equiv/isl_wb_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
