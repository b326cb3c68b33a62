+incdir+rtl/include
rtl/slice/isl_win_ctl.v
dv/sva/isl_win_ctl_sva.sv
dv/unit/tb_isl_win_ctl.sv
