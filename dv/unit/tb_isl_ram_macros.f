+define+ISL_MACROS
+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_ram_sp.v
rtl/common/isl_ram_2p.v
rtl/common/isl_fifo.v
rtl/common/isl_rr_arb.v
rtl/common/isl_prio_enc.v
rtl/common/isl_secded_enc.v
rtl/common/isl_secded_dec.v
rtl/common/isl_rst_sync.v
rtl/common/isl_slice_hash.v
rtl/common/isl_ram_macro.v
rtl/common/isl_ram_rf.v
rtl/common/macro_models/fakeram7_256x256.v
rtl/common/macro_models/fakeram7_64x256.v
rtl/common/macro_models/fakeram7_2048x39.v
rtl/common/macro_models/fakeram7_256x32.v
rtl/common/macro_models/fakeram7_128x64.v
rtl/common/macro_models/fakeregfile_128x64.v
rtl/common/macro_models/fakeregfile_64x64.v
rtl/common/macro_models/fakeregfile_32x46.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_ram_sp_sva.sv
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_rst_sync_sva.sv
dv/unit/isl_ram_sp_check.sv
dv/unit/isl_ram_2p_check.sv
dv/unit/tb_isl_ram.sv
