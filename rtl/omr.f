+incdir+rtl/include
+incdir+rtl/rxp
+incdir+rtl/resp
+incdir+rtl/key
+incdir+rtl/raw
rtl/common/omr_arb_drr.v
rtl/common/omr_arb_rr.v
rtl/common/omr_clock_gate.v
rtl/common/omr_crc32.v
rtl/common/omr_csum_tree.v
rtl/common/omr_fifo_async.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_fifo_end.v
rtl/common/omr_multi_queue.v
rtl/common/omr_place_align.v
rtl/common/omr_prio_enc.v
rtl/common/omr_qp_notice.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_ram_sp.v
rtl/common/omr_skid_buffer.v
rtl/common/omr_sync_bit.v
rtl/common/omr_sync_reset.v
rtl/common/omr_toeplitz.v
rtl/regs/omr_counters.v
rtl/regs/omr_regfile.v
rtl/regs/omr_regfile_aeq.v
rtl/regs/omr_regfile_axil.v
rtl/regs/omr_regfile_bank.v
rtl/regs/omr_regfile_cq_cmd.v
rtl/regs/omr_regfile_db.v
rtl/regs/omr_regfile_qp_cmd.v
rtl/sched/omr_sched_class_lists.v
rtl/sched/omr_sched_class_arb.v
rtl/sched/omr_sched_turn_table.v
rtl/sched/omr_sched_cls_lookup.v
rtl/sched/omr_sched_cls_cache.v
rtl/sched/omr_doorbell_sched.v
rtl/seg/omr_seg_core.v
rtl/seg/omr_seg_ctx_port.v
rtl/seg/omr_seg_end_fifo.v
rtl/seg/omr_seg_engine.v
rtl/seg/omr_seg_out.v
rtl/seg/omr_seg_pos.v
rtl/seg/omr_seg_rate_refill.v
rtl/seg/omr_seg_wqe_loader.v
rtl/seg/omr_seg_wqe_req.v
rtl/seg/omr_segmenter.v
rtl/desc/omr_desc_ways.v
rtl/desc/omr_desc_refill.v
rtl/desc/omr_desc_rsp.v
rtl/desc/omr_desc_cache.v
rtl/ctx/omr_ctx_bmt.v
rtl/ctx/omr_ctx_cache.v
rtl/ctx/omr_ctx_drain.v
rtl/ctx/omr_ctx_exec.v
rtl/ctx/omr_ctx_fill.v
rtl/ctx/omr_ctx_lookup.v
rtl/ctx/omr_ctx_req_arb.v
rtl/ctx/omr_ctx_rsp.v
rtl/ctx/omr_ctx_wb.v
rtl/dma/omr_dma_burst_split.v
rtl/dma/omr_dma_byte_rotate.v
rtl/dma/omr_dma_engine.v
rtl/dma/omr_dma_id_pool.v
rtl/dma/omr_dma_rd_path.v
rtl/dma/omr_dma_rd_realign.v
rtl/dma/omr_dma_rd_rob.v
rtl/dma/omr_dma_wr_path.v
rtl/dma/omr_dma_wr_realign.v
rtl/txb/omr_tx_builder.v
rtl/txb/omr_txb_ack_path.v
rtl/txb/omr_txb_bth_pack.v
rtl/txb/omr_txb_csum_final.v
rtl/txb/omr_txb_emitter.v
rtl/txb/omr_txb_eth_hdr_pack.v
rtl/txb/omr_txb_frame_queues.v
rtl/txb/omr_txb_frame_ring.v
rtl/txb/omr_txb_gather.v
rtl/txb/omr_txb_hdr_calc.v
rtl/txb/omr_txb_mac_fifo.v
rtl/txb/omr_txb_pkt_buf.v
rtl/txb/omr_txb_writer.v
rtl/rxp/omr_rx_buf_write.v
rtl/rxp/omr_rx_check.v
rtl/rxp/omr_rx_parse.v
rtl/rxp/omr_rx_parser.v
rtl/rxp/omr_rx_queue.v
rtl/rxp/omr_rx_verdict.v
rtl/resp/omr_resp_fwd.v
rtl/resp/omr_resp_place.v
rtl/resp/omr_resp_own.v
rtl/resp/omr_resp_rwqe.v
rtl/resp/omr_resp_cmpl.v
rtl/resp/omr_resp_psn.v
rtl/resp/omr_resp_timer.v
rtl/resp/omr_responder.v
rtl/retx/omr_retx_fire_fifo.v
rtl/retx/omr_retx_timer.v
rtl/ack/omr_ack_sel.v
rtl/ack/omr_ack_outq.v
rtl/ack/omr_ack_wqe_parse.v
rtl/ack/omr_ack_rd_req.v
rtl/ack/omr_ack_jobs.v
rtl/ack/omr_ack_decide.v
rtl/rdrsp/omr_rdrsp_seg.v
rtl/rdrsp/omr_rdrsp.v
rtl/ack/omr_ack_handler.v
rtl/ack/omr_ack_rsp.v
rtl/rdq/omr_rdq_rd_share.v
rtl/rdq/omr_rdq_sge.v
rtl/rdq/omr_rdq_place.v
rtl/rdq/omr_rdq.v
rtl/cmpl/omr_completion.v
rtl/cmpl/omr_completion_aeq.v
rtl/cmpl/omr_completion_cq.v
rtl/cmpl/omr_completion_irq.v
rtl/cmpl/omr_completion_out.v
rtl/cmpl/omr_completion_qperr.v
rtl/cmpl/omr_completion_wr.v
rtl/key/omr_key_cache.v
rtl/key/omr_key_walk.v
rtl/key/omr_key_slots.v
rtl/key/omr_key_pipe.v
rtl/key/omr_key_unit.v
rtl/raw/omr_raw_parse.v
rtl/raw/omr_raw_table.v
rtl/raw/omr_raw_steer.v
rtl/trace/omr_trace_src.v
rtl/trace/omr_trace.v
rtl/omr_top.v
