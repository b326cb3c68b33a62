[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include -I rtl/common rtl/common/isl_fifo.v rtl/common/isl_rr_arb.v rtl/common/isl_prio_enc.v rtl/common/isl_slice_hash.v rtl/top/isl_xbar_req.v dv/formal/unit/isl_unit_start.sv dv/formal/unit/isl_xbar_hold_unit.sv --top isl_xbar_req
prep -top isl_xbar_req
flatten
memory_map
opt -fast
async2sync
chformal -lower

[files]
rtl rtl
dv/formal/unit dv/formal/unit
