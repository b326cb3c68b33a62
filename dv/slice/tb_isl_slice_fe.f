+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_ram_2p.v
rtl/common/isl_fifo.v
rtl/common/isl_prio_enc.v
rtl/slice/isl_fe_bank_chk.v
rtl/slice/isl_wait_buf.v
rtl/slice/isl_fe_queue.v
rtl/slice/isl_fe_arb.v
rtl/slice/isl_fe_ms_gate.v
rtl/slice/isl_slice_fe.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_wait_buf_sva.sv
dv/sva/isl_slice_fe_sva.sv
dv/slice/tb_isl_slice_fe.sv
