+incdir+rtl/include
rtl/common/isl_rr_arb.v
rtl/common/isl_slice_hash.v
rtl/top/isl_pf.v
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_pf_sva.sv
dv/unit/tb_isl_pf.sv
