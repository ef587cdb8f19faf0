+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/dma_engine
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_axi4_manager_chk.sv
dv/assertions/omr_dma_engine_chk.sv
dv/assertions/omr_dma_burst_split_chk.sv
dv/assertions/omr_dma_id_pool_chk.sv
dv/assertions/omr_dma_rd_path_chk.sv
dv/assertions/omr_dma_rd_rob_chk.sv
dv/assertions/omr_dma_wr_path_chk.sv
dv/assertions/omr_arb_drr_chk.sv
dv/assertions/omr_arb_rr_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_skid_buffer_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_arb_drr.v
rtl/common/omr_arb_rr.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_skid_buffer.v
rtl/dma/omr_dma_burst_split.v
rtl/dma/omr_dma_byte_rotate.v
rtl/dma/omr_dma_id_pool.v
rtl/dma/omr_dma_rd_realign.v
rtl/dma/omr_dma_rd_rob.v
rtl/dma/omr_dma_rd_path.v
rtl/dma/omr_dma_wr_realign.v
rtl/dma/omr_dma_wr_path.v
rtl/dma/omr_dma_engine.v
dv/tests/unit/dma_engine/tb_dma_if.sv
dv/tests/unit/dma_engine/tb_dma_engine_pkg.sv
dv/tests/unit/dma_engine/tb_dma_engine.sv
