dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_ram_sp_sva.sv
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_rst_sync_sva.sv
