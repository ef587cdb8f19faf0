+incdir+rtl/include
+incdir+rtl/key
+incdir+dv/env
+incdir+dv/tests/unit/key_unit
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_prio_enc_chk.sv
dv/assertions/omr_key_unit_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/key/omr_key_cache.v
rtl/key/omr_key_walk.v
rtl/key/omr_key_slots.v
rtl/key/omr_key_pipe.v
rtl/key/omr_key_unit.v
dv/tests/unit/key_unit/tb_key_if.sv
dv/tests/unit/key_unit/tb_key_pkg.sv
dv/tests/unit/key_unit/tb_key.sv
