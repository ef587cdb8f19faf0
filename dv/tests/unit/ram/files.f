+incdir+rtl/include
rtl/common/omr_ram_sp.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
dv/assertions/omr_ram_sp_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/tests/unit/ram/tb_ram_sp.sv
dv/tests/unit/ram/tb_ram_1r1w.sv
dv/tests/unit/ram/tb_ram_sweep.sv
