+incdir+rtl/include
+incdir+rtl/common
rtl/common/isl_prio_enc.v
rtl/common/isl_rr_arb.v
rtl/slice/isl_offer.v
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_offer_sva.sv
dv/unit/tb_isl_offer.sv
