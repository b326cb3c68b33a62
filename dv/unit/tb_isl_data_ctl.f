+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_secded_enc.v
rtl/common/isl_secded_dec.v
rtl/common/isl_ram_sp.v
rtl/slice/isl_data_ctl.v
rtl/slice/isl_rsp.v
dv/sva/isl_ram_sp_sva.sv
dv/sva/isl_data_ctl_sva.sv
dv/sva/isl_rsp_sva.sv
dv/unit/tb_isl_data_ctl.sv
