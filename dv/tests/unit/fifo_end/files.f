+incdir+rtl/include
rtl/common/omr_fifo_end.v
dv/assertions/omr_fifo_end_chk.sv
dv/tests/unit/fifo_end/tb_fifo_end.sv
