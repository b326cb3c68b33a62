+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_ram_2p.v
rtl/common/isl_rr_arb.v
rtl/slice/isl_fill_lane.v
rtl/slice/isl_install_buf.v
rtl/slice/isl_mshr.v
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_mshr_sva.sv
dv/unit/tb_isl_mshr.sv
