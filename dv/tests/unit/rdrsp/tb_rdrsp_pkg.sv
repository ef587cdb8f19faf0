// tb_rdrsp_pkg: the classes of the RDMA Read responder unit test, one per file, on top of
// omr_dv_pkg.
package tb_rdrsp_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    typedef class rdrsp_model;
    `include "rdrsp_read.sv"
    `include "rdrsp_pkt.sv"
    `include "rdrsp_job.sv"
    `include "rdrsp_order.sv"
    `include "rdrsp_model.sv"
    `include "rdrsp_drv.sv"
    `include "rdrsp_sink.sv"
    `include "rdrsp_env.sv"
    `include "rdrsp_test.sv"
endpackage
