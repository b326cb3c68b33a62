+incdir+rtl/include
-f rtl/isl_llc.f
dv/sva/isl_alloc_sva.sv
dv/sva/isl_cfg_sva.sv
dv/sva/isl_data_ctl_sva.sv
dv/sva/isl_fifo_sva.sv
dv/sva/isl_mshr_sva.sv
dv/sva/isl_ram_2p_sva.sv
dv/sva/isl_ram_sp_sva.sv
dv/sva/isl_rr_arb_sva.sv
dv/sva/isl_rsp_sva.sv
dv/sva/isl_rst_sync_sva.sv
dv/sva/isl_slice_err_sva.sv
dv/sva/isl_slice_fe_sva.sv
dv/sva/isl_snoop_sva.sv
dv/sva/isl_offer_sva.sv
dv/sva/isl_win_ctl_sva.sv
dv/sva/isl_bw_reg_sva.sv
dv/sva/isl_stash_sva.sv
dv/sva/isl_stash_txn_sva.sv
dv/sva/isl_tag_pipe_sva.sv
dv/sva/isl_tag_pipe_top_sva.sv
dv/sva/isl_wait_buf_sva.sv
dv/sva/isl_wb_sva.sv
dv/sva/isl_xbar_sva.sv
dv/sva/isl_pf_sva.sv
dv/sva/isl_maint_sva.sv
dv/sva/isl_alloc_gen_sva.sv
dv/formal/unit/isl_mshr_alloc_contract.sv
dv/formal/unit/isl_cfg_gen_contract.sv
dv/formal/unit/isl_install_contract.sv
dv/formal/unit/isl_range_snoop_contract.sv
dv/formal/unit/isl_unit_contracts_bind.sv
dv/tb/isl_tb_pkg.sv
dv/sva/isl_llc_ports_sva.sv
dv/sva/isl_llc_formal_sva.sv
dv/sva/isl_llc_ports_bind.sv
dv/tb/isl_tb_l2.sv
dv/tb/isl_tb_mem.sv
dv/tb/isl_tb_stash.sv
dv/tb/isl_tb_inject.sv
dv/tb/isl_llc_tests.sv
dv/tb/isl_llc_tb.sv
