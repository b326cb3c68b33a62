+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/slice
rtl/common/isl_prio_enc.v
rtl/common/isl_ram_sp.v
rtl/slice/isl_tag_arrays.v
rtl/slice/isl_alloc.v
rtl/slice/isl_grant_tab.v
rtl/slice/isl_tag_decide.v
rtl/slice/isl_tag_resolve.v
rtl/slice/isl_tag_choose.v
rtl/slice/isl_tag_issue.v
rtl/slice/isl_tag_pipe.v
dv/sva/isl_ram_sp_sva.sv
dv/sva/isl_alloc_sva.sv
dv/sva/isl_tag_pipe_sva.sv
dv/unit/tb_isl_tag_pipe.sv
