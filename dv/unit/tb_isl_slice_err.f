+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_rr_arb.v
rtl/slice/isl_slice_err.v
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_slice_err_sva.sv
dv/unit/tb_isl_slice_err.sv
