+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/retx_timer
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_retx_timer_chk.sv
dv/assertions/omr_qp_notice_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_qp_notice.v
rtl/retx/omr_retx_fire_fifo.v
rtl/retx/omr_retx_timer.v
dv/tests/unit/retx_timer/tb_tmr_if.sv
dv/tests/unit/retx_timer/tb_retx_timer_pkg.sv
dv/tests/unit/retx_timer/tb_retx_timer.sv
