// tb_ack_handler_pkg: the classes of the requester ACK handling unit test, one per file, on top
// of omr_dv_pkg.
package tb_ack_handler_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    `include "ack_rec.sv"
    `include "ack_rsp.sv"
    `include "ack_qp.sv"
    `include "ack_model.sv"
    `include "ack_ctx.sv"
    `include "ack_ports.sv"
    `include "ack_test.sv"
endpackage
