dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_stash_sva.sv
dv/sva/isl_stash_txn_sva.sv
