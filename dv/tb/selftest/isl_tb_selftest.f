+incdir+rtl/include
+define+ISL_TB_SELFTEST
dv/tb/isl_tb_pkg.sv
dv/sva/isl_llc_ports_sva.sv
dv/tb/selftest/isl_tb_selftest_home.sv
dv/tb/isl_tb_l2.sv
dv/tb/isl_tb_mem.sv
dv/tb/isl_tb_stash.sv
dv/tb/isl_llc_tests.sv
dv/tb/isl_llc_tb.sv
