+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/ack_handler
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_ack_handler_chk.sv
dv/assertions/omr_ack_jobs_chk.sv
dv/assertions/omr_ack_outq_chk.sv
dv/assertions/omr_ack_decide_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_skid_buffer_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_qp_notice_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_skid_buffer.v
rtl/common/omr_qp_notice.v
rtl/ack/omr_ack_sel.v
rtl/ack/omr_ack_outq.v
rtl/ack/omr_ack_wqe_parse.v
rtl/ack/omr_ack_rd_req.v
rtl/ack/omr_ack_rsp.v
rtl/ack/omr_ack_jobs.v
rtl/ack/omr_ack_decide.v
rtl/ack/omr_ack_handler.v
dv/tests/unit/ack_handler/tb_ack_if.sv
dv/tests/unit/ack_handler/tb_ack_handler_pkg.sv
dv/tests/unit/ack_handler/tb_ack_handler.sv
