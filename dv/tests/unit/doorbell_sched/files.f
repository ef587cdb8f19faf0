+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tests/unit/doorbell_sched
dv/env/if/omr_clk_if.sv
dv/env/if/omr_axi_if.sv
dv/env/if/omr_axil_if.sv
dv/env/if/omr_axis_if.sv
dv/env/omr_dv_pkg.sv
dv/assertions/omr_doorbell_sched_chk.sv
dv/assertions/omr_fifo_sync_chk.sv
dv/assertions/omr_ram_1r1w_chk.sv
dv/assertions/omr_arb_rr_chk.sv
dv/assertions/omr_arb_drr_chk.sv
dv/assertions/omr_prio_enc_chk.sv
rtl/common/omr_prio_enc.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_2c.v
rtl/common/omr_fifo_sync.v
rtl/common/omr_arb_rr.v
rtl/common/omr_arb_drr.v
rtl/sched/omr_sched_class_lists.v
rtl/sched/omr_sched_class_arb.v
rtl/sched/omr_sched_turn_table.v
rtl/sched/omr_sched_cls_lookup.v
rtl/sched/omr_sched_cls_cache.v
rtl/sched/omr_doorbell_sched.v
dv/tests/unit/doorbell_sched/tb_sched_if.sv
dv/tests/unit/doorbell_sched/tb_doorbell_sched_pkg.sv
dv/tests/unit/doorbell_sched/tb_doorbell_sched.sv
