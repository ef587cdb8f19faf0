// tb_doorbell_sched_pkg: the classes of the doorbell scheduler unit test, one per file, on top
// of omr_dv_pkg.
package tb_doorbell_sched_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    `include "sched_qp.sv"
    `include "sched_model.sv"
    `include "sched_drv.sv"
    `include "sched_seg.sv"
    `include "sched_test.sv"
    `include "sched_cache_test.sv"
endpackage
