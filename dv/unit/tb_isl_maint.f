+incdir+rtl/include
rtl/common/isl_fifo.v
rtl/common/isl_prio_enc.v
rtl/top/isl_maint_walk.v
rtl/top/isl_maint.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_maint_sva.sv
dv/unit/tb_isl_maint.sv
