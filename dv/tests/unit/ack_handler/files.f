+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/ack_handler
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_ack_handler_chk.sv
dv/assertions/omr_multi_queue_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_skid_buffer_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_skid_buffer.v
rtl/common/omr_multi_queue.v
rtl/ack/omr_ack_handler.v
dv/tests/unit/ack_handler/tb_ack_if.sv
dv/tests/unit/ack_handler/tb_ack_handler_pkg.sv
dv/tests/unit/ack_handler/tb_ack_handler.sv
