+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_fifo.v
rtl/common/isl_rr_arb.v
rtl/common/isl_prio_enc.v
rtl/common/isl_slice_hash.v
rtl/top/isl_stash_agen.v
rtl/top/isl_stash_txn.v
rtl/top/isl_stash.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_stash_sva.sv
dv/sva/isl_stash_txn_sva.sv
dv/stash/tb_isl_stash.sv
