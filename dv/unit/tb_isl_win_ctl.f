+incdir+rtl/include
rtl/common/isl_prio_enc.v
rtl/slice/isl_win_ctl.v
dv/sva/isl_win_ctl_sva.sv
dv/unit/tb_isl_win_ctl.sv
