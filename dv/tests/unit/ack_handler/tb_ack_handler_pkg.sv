// tb_ack_handler_pkg: the classes of the requester ACK handling unit test, one per file, on top
// of omr_dv_pkg.
package tb_ack_handler_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    typedef class ack_model;
    `include "ack_evt.sv"
    `include "ack_wqe.sv"
    `include "ack_qp.sv"
    `include "ack_out.sv"
    `include "ack_model.sv"
    `include "ack_ctx.sv"
    `include "ack_mem.sv"
    `include "ack_ports.sv"
    `include "ack_test.sv"
endpackage
