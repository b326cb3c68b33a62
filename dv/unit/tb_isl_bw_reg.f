+incdir+rtl/include
rtl/slice/isl_bw_reg.v
dv/sva/isl_bw_reg_sva.sv
dv/unit/tb_isl_bw_reg.sv
