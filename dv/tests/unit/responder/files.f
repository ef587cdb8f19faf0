+incdir+rtl/include
+incdir+rtl/resp
+incdir+dv/env
+incdir+dv/tests/unit/responder
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_responder_chk.sv
dv/assertions/omr_resp_psn_chk.sv
dv/assertions/omr_resp_fwd_chk.sv
dv/assertions/omr_resp_timer_chk.sv
dv/assertions/omr_resp_place_chk.sv
dv/assertions/omr_place_align_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_skid_buffer_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_qp_notice_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_qp_notice.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_skid_buffer.v
rtl/common/omr_place_align.v
rtl/resp/omr_resp_fwd.v
rtl/resp/omr_resp_timer.v
rtl/resp/omr_resp_place.v
rtl/resp/omr_resp_rwqe.v
rtl/resp/omr_resp_own.v
rtl/resp/omr_resp_cmpl.v
rtl/resp/omr_resp_psn.v
rtl/resp/omr_responder.v
dv/tests/unit/responder/tb_resp_if.sv
dv/tests/unit/responder/tb_responder_pkg.sv
dv/tests/unit/responder/tb_responder.sv
