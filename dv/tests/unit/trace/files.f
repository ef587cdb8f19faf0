+incdir+rtl/include
rtl/common/omr_ram_2c.v
rtl/common/omr_ram_1r1w.v
rtl/trace/omr_trace_src.v
rtl/trace/omr_trace.v
dv/assertions/omr_trace_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/tests/unit/trace/trc_model.sv
dv/tests/unit/trace/tb_trace.sv
