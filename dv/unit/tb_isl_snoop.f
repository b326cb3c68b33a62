+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_ram_2p.v
rtl/common/isl_fifo.v
rtl/common/isl_prio_enc.v
rtl/slice/isl_snoop.v
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_fifo_sva.sv
dv/sva/isl_snoop_sva.sv
dv/unit/tb_isl_snoop.sv
