+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/ctx_cache
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/tests/unit/ctx_cache/ctx_client_if.sv
dv/tests/unit/ctx_cache/ctx_dma_if.sv
dv/tests/unit/ctx_cache/ctx_status_if.sv
dv/tests/unit/ctx_cache/ctx_tb_pkg.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_arb_rr.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_multi_queue.v
rtl/ctx/omr_ctx_req_arb.v
rtl/ctx/omr_ctx_lookup.v
rtl/ctx/omr_ctx_bmt.v
rtl/ctx/omr_ctx_drain.v
rtl/ctx/omr_ctx_exec.v
rtl/ctx/omr_ctx_rsp.v
rtl/ctx/omr_ctx_fill.v
rtl/ctx/omr_ctx_wb.v
rtl/ctx/omr_ctx_cache.v
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_arb_rr_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_multi_queue_chk.sv
dv/assertions/omr_ctx_req_arb_chk.sv
dv/assertions/omr_ctx_lookup_chk.sv
dv/assertions/omr_ctx_bmt_chk.sv
dv/assertions/omr_ctx_drain_chk.sv
dv/assertions/omr_ctx_exec_chk.sv
dv/assertions/omr_ctx_rsp_chk.sv
dv/assertions/omr_ctx_fill_chk.sv
dv/assertions/omr_ctx_wb_chk.sv
dv/assertions/omr_ctx_cache_chk.sv
dv/tests/unit/ctx_cache/tb_ctx_cache.sv
