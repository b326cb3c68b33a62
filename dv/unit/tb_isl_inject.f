+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_ram_sp.v
rtl/common/isl_ram_2p.v
dv/tb/isl_tb_inject.sv
dv/unit/tb_isl_inject.sv
