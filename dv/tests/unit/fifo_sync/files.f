+incdir+rtl/include
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/tests/unit/fifo_sync/tb_fifo_sync.sv
