CAPI=2:
# Generated from rtl/omr.f by `python3 dv/scripts/gen_cores.py`; do not edit.
name: omaha-rnic:omr:omr_boot_25g:1.0
description: "Omaha-RNIC RDMA NIC datapath, configuration boot-25g (CONFIG 1)"

filesets:
  rtl:
    file_type: verilogSource
    files:
      - include/omr_defs.vh: {is_include_file: true}
      - key/omr_key_defs.vh: {is_include_file: true}
      - raw/omr_raw_defs.vh: {is_include_file: true}
      - resp/omr_resp_defs.vh: {is_include_file: true}
      - rxp/omr_rx_hdr.vh: {is_include_file: true}
      - common/omr_arb_drr.v
      - common/omr_arb_rr.v
      - common/omr_clock_gate.v
      - common/omr_crc32.v
      - common/omr_csum_tree.v
      - common/omr_fifo_async.v
      - common/omr_fifo_sync.v
      - common/omr_fifo_end.v
      - common/omr_multi_queue.v
      - common/omr_place_align.v
      - common/omr_prio_enc.v
      - common/omr_qp_notice.v
      - common/omr_ram_1r1w.v
      - common/omr_ram_2c.v
      - common/omr_ram_sp.v
      - common/omr_skid_buffer.v
      - common/omr_sync_bit.v
      - common/omr_sync_reset.v
      - common/omr_toeplitz.v
      - regs/omr_counters.v
      - regs/omr_regfile.v
      - regs/omr_regfile_aeq.v
      - regs/omr_regfile_axil.v
      - regs/omr_regfile_bank.v
      - regs/omr_regfile_cq_cmd.v
      - regs/omr_regfile_db.v
      - regs/omr_regfile_qp_cmd.v
      - sched/omr_sched_class_lists.v
      - sched/omr_sched_class_arb.v
      - sched/omr_sched_turn_table.v
      - sched/omr_sched_cls_lookup.v
      - sched/omr_sched_cls_cache.v
      - sched/omr_doorbell_sched.v
      - seg/omr_seg_core.v
      - seg/omr_seg_ctx_port.v
      - seg/omr_seg_end_fifo.v
      - seg/omr_seg_engine.v
      - seg/omr_seg_out.v
      - seg/omr_seg_pos.v
      - seg/omr_seg_rate_refill.v
      - seg/omr_seg_wqe_loader.v
      - seg/omr_seg_wqe_req.v
      - seg/omr_segmenter.v
      - desc/omr_desc_ways.v
      - desc/omr_desc_refill.v
      - desc/omr_desc_rsp.v
      - desc/omr_desc_cache.v
      - ctx/omr_ctx_bmt.v
      - ctx/omr_ctx_cache.v
      - ctx/omr_ctx_drain.v
      - ctx/omr_ctx_exec.v
      - ctx/omr_ctx_fill.v
      - ctx/omr_ctx_lookup.v
      - ctx/omr_ctx_req_arb.v
      - ctx/omr_ctx_rsp.v
      - ctx/omr_ctx_wb.v
      - dma/omr_dma_burst_split.v
      - dma/omr_dma_byte_rotate.v
      - dma/omr_dma_engine.v
      - dma/omr_dma_id_pool.v
      - dma/omr_dma_rd_path.v
      - dma/omr_dma_rd_realign.v
      - dma/omr_dma_rd_rob.v
      - dma/omr_dma_wr_path.v
      - dma/omr_dma_wr_realign.v
      - txb/omr_tx_builder.v
      - txb/omr_txb_ack_path.v
      - txb/omr_txb_bth_pack.v
      - txb/omr_txb_csum_final.v
      - txb/omr_txb_emitter.v
      - txb/omr_txb_eth_hdr_pack.v
      - txb/omr_txb_frame_queues.v
      - txb/omr_txb_frame_ring.v
      - txb/omr_txb_gather.v
      - txb/omr_txb_hdr_calc.v
      - txb/omr_txb_mac_fifo.v
      - txb/omr_txb_pkt_buf.v
      - txb/omr_txb_writer.v
      - rxp/omr_rx_buf_write.v
      - rxp/omr_rx_check.v
      - rxp/omr_rx_parse.v
      - rxp/omr_rx_parser.v
      - rxp/omr_rx_queue.v
      - rxp/omr_rx_verdict.v
      - resp/omr_resp_fwd.v
      - resp/omr_resp_place.v
      - resp/omr_resp_own.v
      - resp/omr_resp_rwqe.v
      - resp/omr_resp_cmpl.v
      - resp/omr_resp_psn.v
      - resp/omr_resp_timer.v
      - resp/omr_responder.v
      - retx/omr_retx_fire_fifo.v
      - retx/omr_retx_timer.v
      - ack/omr_ack_sel.v
      - ack/omr_ack_outq.v
      - ack/omr_ack_wqe_parse.v
      - ack/omr_ack_rd_req.v
      - ack/omr_ack_jobs.v
      - ack/omr_ack_decide.v
      - rdrsp/omr_rdrsp_seg.v
      - rdrsp/omr_rdrsp.v
      - ack/omr_ack_handler.v
      - ack/omr_ack_rsp.v
      - rdq/omr_rdq_rd_share.v
      - rdq/omr_rdq_sge.v
      - rdq/omr_rdq_place.v
      - rdq/omr_rdq.v
      - cmpl/omr_completion.v
      - cmpl/omr_completion_aeq.v
      - cmpl/omr_completion_cq.v
      - cmpl/omr_completion_irq.v
      - cmpl/omr_completion_out.v
      - cmpl/omr_completion_qperr.v
      - cmpl/omr_completion_wr.v
      - key/omr_key_cache.v
      - key/omr_key_walk.v
      - key/omr_key_slots.v
      - key/omr_key_pipe.v
      - key/omr_key_unit.v
      - raw/omr_raw_parse.v
      - raw/omr_raw_table.v
      - raw/omr_raw_steer.v
      - trace/omr_trace_src.v
      - trace/omr_trace.v
      - omr_top.v

parameters:
  CONFIG:
    datatype: int
    default: 1
    description: "Configuration (1: boot-25g)"
    paramtype: vlogparam

targets:
  default: &default
    filesets: [rtl]
    toplevel: omr_top
    parameters: [CONFIG]
  lint:
    <<: *default
    default_tool: verilator
    tools:
      verilator:
        mode: lint-only
        verilator_options: [-Wall]
