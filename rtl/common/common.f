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
