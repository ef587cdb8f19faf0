+incdir+rtl/include
+define+OMR_ASAP7_MACROS
rtl/common/asap7/ICGx1_ASAP7_75t_R.v
rtl/common/asap7/fakeram7_128x64.v
rtl/common/asap7/fakeram7_2048x39.v
rtl/common/asap7/fakeram7_256x256.v
rtl/common/asap7/fakeram7_256x32.v
rtl/common/asap7/fakeram7_256x34.v
rtl/common/asap7/fakeram7_64x21.v
rtl/common/asap7/fakeram7_64x25.v
rtl/common/asap7/fakeram7_64x256.v
rtl/common/asap7/fakeram7_64x28.v
rtl/common/asap7/fakeram_256x128.v
rtl/common/asap7/fakeram_256x64.v
rtl/common/asap7/fakeram_32x46.v
rtl/common/asap7/fakeram_512x8.v
rtl/common/asap7/fakeram_64x20.v
rtl/common/asap7/fakeram_64x22.v
rtl/common/asap7/fakeregfile_128x64.v
rtl/common/asap7/fakeregfile_32x46.v
rtl/common/asap7/fakeregfile_64x64.v
rtl/common/omr_ram_sp.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
dv/assertions/omr_ram_sp_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/tests/unit/ram/tb_ram_sp.sv
dv/tests/unit/ram/tb_ram_1r1w.sv
dv/tests/unit/ram/tb_ram_sweep.sv
