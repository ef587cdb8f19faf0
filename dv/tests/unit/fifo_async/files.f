+incdir+rtl/include
rtl/common/omr_sync_bit.v
rtl/common/omr_sync_reset.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_async.v
dv/assertions/omr_sync_bit_chk.sv
dv/assertions/omr_sync_reset_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_fifo_async_chk.sv
dv/tests/unit/fifo_async/tb_fifo_async.sv
