+incdir+rtl/include
rtl/common/omr_prio_enc.v
dv/assertions/omr_prio_enc_chk.sv
dv/tests/unit/prio_enc/tb_prio_enc.sv
dv/tests/unit/prio_enc/tb_prio_enc_sweep.sv
