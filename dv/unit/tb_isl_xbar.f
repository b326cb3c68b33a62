+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_fifo.v
rtl/common/isl_rr_arb.v
rtl/common/isl_prio_enc.v
rtl/common/isl_ram_2p.v
rtl/common/isl_slice_hash.v
rtl/top/isl_xbar_req.v
rtl/top/isl_xbar_snp.v
rtl/top/isl_xbar_wdat.v
rtl/top/isl_xbar_rdat.v
rtl/top/isl_xbar.v
dv/sva/isl_fifo_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_xbar_sva.sv
dv/unit/tb_isl_xbar.sv
