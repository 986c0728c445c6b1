rtl/mct_pkg.sv
rtl/mct_desc_ctx_pkg.sv
rtl/mct_iter_pkg.sv
rtl/mct_rr_pkg.sv
rtl/mct_enc_low_pkg.sv
rtl/mct_enc_pkg.sv
rtl/mct_axi_dma.sv
rtl/mct_bmu.sv
rtl/mct_bnd_store.sv
rtl/mct_cb_buffer.sv
rtl/mct_dec_write.sv
rtl/mct_decoder.sv
rtl/mct_desc_ctx.sv
rtl/mct_desc_ctx_check.sv
rtl/mct_desc_ctx_enc.sv
rtl/mct_desc_ctx_fetch.sv
rtl/mct_desc_ctx_jobs.sv
rtl/mct_desc_ctx_retire.sv
rtl/mct_desc_ctx_setup.sv
rtl/mct_dma_rd_buffer.sv
rtl/mct_dma_read.sv
rtl/mct_dma_rr_arb.sv
rtl/mct_dma_slice.sv
rtl/mct_dma_splitter.sv
rtl/mct_dma_write.sv
rtl/mct_enc_input.sv
rtl/mct_enc_matrix.sv
rtl/mct_enc_output.sv
rtl/mct_enc_select.sv
rtl/mct_enc_setup.sv
rtl/mct_enc_staging.sv
rtl/mct_enc_trellis.sv
rtl/mct_encoder.sv
rtl/mct_ext_mem.sv
rtl/mct_fifo.sv
rtl/mct_iter_block.sv
rtl/mct_iter_crc.sv
rtl/mct_iter_ctrl.sv
rtl/mct_iter_hd_plane.sv
rtl/mct_iter_hd_store.sv
rtl/mct_iter_post.sv
rtl/mct_iter_reader.sv
rtl/mct_iter_seq.sv
rtl/mct_lane_net.sv
rtl/mct_llr_ext.sv
rtl/mct_perm_net.sv
rtl/mct_qpp_agu.sv
rtl/mct_ram_1p.sv
rtl/mct_ram_1r1w.sv
rtl/mct_rate_recovery.sv
rtl/mct_regs_apb.sv
rtl/mct_regs_cpl.sv
rtl/mct_regs_flush.sv
rtl/mct_regs_irq.sv
rtl/mct_regs_perf.sv
rtl/mct_regs_queues.sv
rtl/mct_regs_ring.sv
rtl/mct_regs_stats.sv
rtl/mct_regs_tables.sv
rtl/mct_regs_wrr.sv
rtl/mct_reset_sync.sv
rtl/mct_rr_buffer.sv
rtl/mct_rr_db_fill.sv
rtl/mct_rr_db_rows.sv
rtl/mct_rr_deint.sv
rtl/mct_rr_deint_stream.sv
rtl/mct_rr_fetch.sv
rtl/mct_rr_hout_write.sv
rtl/mct_rr_job_seq.sv
rtl/mct_rr_llr_align.sv
rtl/mct_rr_req_gen.sv
rtl/mct_rr_walk.sv
rtl/mct_rr_walk_array.sv
rtl/mct_rr_walk_banks.sv
rtl/mct_siso.sv
rtl/mct_siso_array.sv
rtl/mct_smu.sv
rtl/mct_tail_beta.sv
rtl/mct_top.sv
