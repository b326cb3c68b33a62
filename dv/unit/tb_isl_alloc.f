+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/slice
rtl/common/isl_prio_enc.v
rtl/slice/isl_alloc.v
dv/sva/isl_alloc_sva.sv
dv/unit/tb_isl_alloc.sv
