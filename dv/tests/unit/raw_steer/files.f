+incdir+rtl/include
+incdir+rtl/raw
+incdir+dv/env
+incdir+dv/tests/unit/raw_steer
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_raw_steer_chk.sv
rtl/common/omr_toeplitz.v
rtl/raw/omr_raw_parse.v
rtl/raw/omr_raw_table.v
rtl/raw/omr_raw_steer.v
dv/tests/unit/raw_steer/tb_raw_if.sv
dv/tests/unit/raw_steer/tb_raw_steer_pkg.sv
dv/tests/unit/raw_steer/tb_raw_steer.sv
