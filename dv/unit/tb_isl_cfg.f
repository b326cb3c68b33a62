+incdir+rtl/include
rtl/top/isl_cfg_count.v
rtl/top/isl_cfg_log.v
rtl/top/isl_cfg_mon.v
rtl/top/isl_cfg.v
dv/sva/isl_cfg_sva.sv
dv/unit/tb_isl_cfg.sv
