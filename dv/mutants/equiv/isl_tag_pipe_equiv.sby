[options]
mode prove

[engines]
abc scorr; pdr

[script]
# Read the tag pipeline twice, as it is and with the fault, and flatten each copy
read_slang -I rtl/include -I rtl/common -I rtl/slice -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 rtl/common/isl_prio_enc.v rtl/common/isl_ram_sp.v rtl/slice/isl_tag_arrays.v rtl/slice/isl_alloc.v rtl/slice/isl_grant_tab.v rtl/slice/isl_tag_decide.v rtl/slice/isl_tag_resolve.v rtl/slice/isl_tag_choose.v rtl/slice/isl_tag_issue.v rtl/slice/isl_tag_pipe.v --top isl_tag_pipe
hierarchy -top isl_tag_pipe
proc
flatten
rename isl_tag_pipe isl_tag_pipe_gold
design -stash gold
read_slang -I gate/include -I gate/common -I gate/slice -G P_CORES=2 -G P_SLICES=1 -G P_SETS=4 -G P_WAYS=4 -G P_MSHRS=4 -G P_WBS=2 -G P_WATS=2 -G P_SNPS=2 -G P_WAITS=2 -G P_GRANTS=4 -G P_PA=16 gate/common/isl_prio_enc.v gate/common/isl_ram_sp.v gate/slice/isl_tag_arrays.v gate/slice/isl_alloc.v gate/slice/isl_grant_tab.v gate/slice/isl_tag_decide.v gate/slice/isl_tag_resolve.v gate/slice/isl_tag_choose.v gate/slice/isl_tag_issue.v gate/slice/isl_tag_pipe.v --top isl_tag_pipe
hierarchy -top isl_tag_pipe
proc
flatten
rename isl_tag_pipe isl_tag_pipe_gate
design -copy-from gold -as isl_tag_pipe_gold isl_tag_pipe_gold
memory_map
opt -fast
async2sync
miter -equiv -flatten -ignore_gold_x isl_tag_pipe_gold isl_tag_pipe_gate isl_tag_pipe_miter
read_verilog -sv -formal isl_unit_start.sv
read_verilog -sv -formal isl_tag_pipe_equiv.sv
hierarchy -top isl_tag_pipe_equiv
proc
flatten
setundef -undriven -anyseq
setundef -zero
# Start the unreset registers and arrays at zero in both copies, as in one chip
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
gate gate
isl_tag_pipe_equiv.sv dv/mutants/equiv/isl_tag_pipe_equiv.sv
isl_unit_start.sv dv/formal/unit/isl_unit_start.sv
