rtl/sva/mct_axi_dma_checker.sv
rtl/sva/mct_bnd_store_checker.sv
rtl/sva/mct_cb_buffer_checker.sv
rtl/sva/mct_cb_order_checker.sv
rtl/sva/mct_decoder_checker.sv
rtl/sva/mct_desc_ctx_checker.sv
rtl/sva/mct_desc_ctx_jobs_checker.sv
rtl/sva/mct_encoder_checker.sv
rtl/sva/mct_iter_ctrl_checker.sv
rtl/sva/mct_perm_net_checker.sv
rtl/sva/mct_qpp_agu_checker.sv
rtl/sva/mct_rate_recovery_checker.sv
rtl/sva/mct_regs_queues_checker.sv
rtl/sva/mct_regs_stats_checker.sv
rtl/sva/mct_siso_checker.sv
