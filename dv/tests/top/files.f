+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/top
+incdir+dv/tests/cases
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_ack_decide_chk.sv
dv/tests/top/omr_tb_probe_pkg.sv
dv/assertions/omr_ack_handler_chk.sv
dv/assertions/omr_ack_jobs_chk.sv
dv/assertions/omr_arb_drr_chk.sv
dv/assertions/omr_arb_rr_chk.sv
dv/assertions/omr_axi4_manager_chk.sv
dv/assertions/omr_axil_sub_chk.sv
dv/assertions/omr_axis_chk.sv
dv/assertions/omr_clock_gate_chk.sv
dv/assertions/omr_completion_aeq_chk.sv
dv/assertions/omr_completion_chk.sv
dv/assertions/omr_completion_qperr_chk.sv
dv/assertions/omr_counters_chk.sv
dv/assertions/omr_crc32_chk.sv
dv/assertions/omr_csum_tree_chk.sv
dv/assertions/omr_ctx_bmt_chk.sv
dv/assertions/omr_ctx_cache_chk.sv
dv/assertions/omr_ctx_drain_chk.sv
dv/assertions/omr_ctx_exec_chk.sv
dv/assertions/omr_ctx_fill_chk.sv
dv/assertions/omr_ctx_lookup_chk.sv
dv/assertions/omr_ctx_req_arb_chk.sv
dv/assertions/omr_ctx_rsp_chk.sv
dv/assertions/omr_ctx_wb_chk.sv
dv/assertions/omr_desc_cache_chk.sv
dv/assertions/omr_dma_burst_split_chk.sv
dv/assertions/omr_dma_engine_chk.sv
dv/assertions/omr_dma_id_pool_chk.sv
dv/assertions/omr_dma_rd_path_chk.sv
dv/assertions/omr_dma_rd_rob_chk.sv
dv/assertions/omr_dma_wr_path_chk.sv
dv/assertions/omr_doorbell_sched_chk.sv
dv/assertions/omr_fifo_async_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_multi_queue_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_qp_notice_chk.sv
dv/assertions/omr_fifo_end_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_ram_sp_chk.sv
dv/assertions/omr_rdrsp_chk.sv
dv/assertions/omr_rdq_chk.sv
dv/assertions/omr_regfile_chk.sv
dv/assertions/omr_resp_fwd_chk.sv
dv/assertions/omr_resp_place_chk.sv
dv/assertions/omr_place_align_chk.sv
dv/assertions/omr_resp_psn_chk.sv
dv/assertions/omr_resp_timer_chk.sv
dv/assertions/omr_responder_chk.sv
dv/assertions/omr_retx_timer_chk.sv
dv/assertions/omr_rx_buf_write_chk.sv
dv/assertions/omr_rx_check_chk.sv
dv/assertions/omr_rx_parser_chk.sv
dv/assertions/omr_rx_queue_chk.sv
dv/assertions/omr_rx_verdict_chk.sv
dv/assertions/omr_seg_engine_chk.sv
dv/assertions/omr_seg_out_chk.sv
dv/assertions/omr_segmenter_chk.sv
dv/assertions/omr_skid_buffer_chk.sv
dv/assertions/omr_sync_bit_chk.sv
dv/assertions/omr_sync_reset_chk.sv
dv/assertions/omr_toeplitz_chk.sv
dv/assertions/omr_trace_chk.sv
dv/assertions/omr_tx_builder_chk.sv
dv/assertions/omr_txb_ack_path_chk.sv
dv/assertions/omr_txb_emitter_chk.sv
dv/assertions/omr_txb_frame_queues_chk.sv
dv/assertions/omr_txb_gather_chk.sv
dv/assertions/omr_txb_pkt_buf_chk.sv
dv/assertions/omr_txb_writer_chk.sv
dv/assertions/omr_top_binds.sv
-f rtl/omr.f
dv/tests/top/omr_top_tb_pkg.sv
dv/tests/top/omr_tb_probes.sv
dv/tests/top/tb_top.sv
sw/omr_driver.c
dv/tests/top/omr_drv_bridge.cc
-LDFLAGS -pthread
