+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_fifo.v
rtl/common/isl_prio_enc.v
rtl/common/isl_rr_arb.v
rtl/slice/isl_wat.v
rtl/slice/isl_mem_master.v
rtl/slice/isl_wb.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_wb_sva.sv
dv/unit/tb_isl_wb.sv
