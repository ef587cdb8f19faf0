+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/desc_cache
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_desc_cache_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/desc/omr_desc_ways.v
rtl/desc/omr_desc_refill.v
rtl/desc/omr_desc_rsp.v
rtl/desc/omr_desc_cache.v
dv/tests/unit/desc_cache/tb_desc_if.sv
dv/tests/unit/desc_cache/tb_desc_cache_pkg.sv
dv/tests/unit/desc_cache/tb_desc_cache.sv
