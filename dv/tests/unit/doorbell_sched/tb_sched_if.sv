// tb_sched_if: the ports of omr_doorbell_sched for its unit test: doorbells, QP class writes
// (firmware's write of context word 0) and QP notices, hand-outs to the segmenter, turn done,
// wakes, the configuration inputs, the counter events and init_done; and what the test sees of
// the context cache client port (each class lookup read and each response, with its QPN and the
// class it returned) and sets there (the response latency). QPNs are 16 bits wide here; the top
// module connects the low QPN_W bits. Testbench classes sample at the rising edge and drive with
// nonblocking assignments after it.
interface tb_sched_if (
    input logic clk,
    input logic rst
);
    // Doorbell (register file to scheduler)
    logic        db_valid;
    logic        db_ready;
    logic [15:0] db_qpn;
    logic [15:0] db_sq_pi;
    // QP service class (register file to scheduler)
    logic        qpcfg_valid;
    logic        qpcfg_ready;
    logic [15:0] qpcfg_qpn;
    logic [ 1:0] qpcfg_class;
    // QP notice (register file's QP command to scheduler)
    logic        qp_valid;
    logic        qp_ready;
    logic [15:0] qp_qpn;
    // Scheduled QP (scheduler to segmenter)
    logic        sched_valid;
    logic        sched_ready;
    logic [15:0] sched_qpn;
    logic [15:0] sched_sq_pi;
    logic [ 1:0] sched_class;
    // Turn done (segmenter to scheduler)
    logic        turn_valid;
    logic        turn_ready;
    logic [15:0] turn_qpn;
    logic [15:0] turn_sq_next;
    logic [ 8:0] turn_pkts;
    logic [ 2:0] turn_reason;
    logic        turn_cls_force;  // report turn_cls_val as the turn's class (word 0 read earlier)
    logic [ 1:0] turn_cls_val;
    // Wake (requester ACK handling to scheduler)
    logic        wake_valid;
    logic        wake_ready;
    logic [15:0] wake_qpn;
    // Class lookups at the context cache client port (observed) and their latency (set)
    logic        ctx_req_valid;
    logic [15:0] ctx_req_qpn;
    logic        ctx_rsp_valid;
    logic [15:0] ctx_rsp_qpn;
    logic [ 1:0] ctx_rsp_class;
    logic [15:0] lk_lat_min;
    logic [15:0] lk_lat_max;
    // Configuration
    logic        enable;
    logic [63:0] quantum;
    logic        freeze;
    logic        step;
    // Counter events and status
    logic [ 7:0] evt;
    logic        init_done;
endinterface
