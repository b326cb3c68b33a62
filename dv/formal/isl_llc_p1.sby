[options]
mode bmc
depth 23

[engines]
smtbmc yices

[script]
read_slang -D CHECK_P1 -D NO_APB -I rtl/include -I rtl/common -I rtl/slice -f rtl/isl_llc.f dv/formal/isl_tag_pipe_formal.sv dv/formal/isl_llc_formal.sv --top isl_llc_formal
prep -top isl_llc_formal
flatten
memory_map
opt -fast
async2sync
chformal -lower
sim -clock clk -n 14 -zinit -w

[files]
rtl rtl
dv/formal dv/formal
