-f rtl/isl_slice.f
-f dv/sva/common_sva.f
dv/sva/isl_wait_buf_sva.sv
dv/sva/isl_tag_pipe_sva.sv
dv/sva/isl_alloc_sva.sv
dv/sva/isl_mshr_sva.sv
dv/sva/isl_snoop_sva.sv
dv/sva/isl_offer_sva.sv
dv/sva/isl_wb_sva.sv
dv/sva/isl_data_ctl_sva.sv
dv/sva/isl_rsp_sva.sv
dv/sva/isl_slice_fe_sva.sv
dv/sva/isl_slice_err_sva.sv
dv/sva/isl_win_ctl_sva.sv
dv/sva/isl_bw_reg_sva.sv
dv/slice/isl_mem_model.sv
dv/slice/tb_isl_slice.sv
