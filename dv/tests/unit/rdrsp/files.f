+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/rdrsp
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_rdrsp_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_qp_notice_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_qp_notice.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/rdrsp/omr_rdrsp_seg.v
rtl/rdrsp/omr_rdrsp.v
dv/tests/unit/rdrsp/tb_rdrsp_if.sv
dv/tests/unit/rdrsp/tb_rdrsp_pkg.sv
dv/tests/unit/rdrsp/tb_rdrsp.sv
