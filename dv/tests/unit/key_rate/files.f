+incdir+rtl/include
+incdir+rtl/key
rtl/common/omr_prio_enc.v
rtl/common/omr_ram_2c.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_fifo_sync.v
rtl/key/omr_key_cache.v
rtl/key/omr_key_walk.v
rtl/key/omr_key_slots.v
rtl/key/omr_key_pipe.v
rtl/key/omr_key_unit.v
dv/assertions/omr_key_unit_chk.sv
dv/tests/unit/key_rate/tb_key_rate.sv
