// tb_ack_if: the ports of omr_ack_handler for its unit test: the sent-WQE stream, the received
// response header and payload streams, the context cache client, the send CQE requests, the
// wake stream, the QP-state drop report, init_done and the counter events. QPNs are 16 bits
// here; the top module connects the low QPN_W bits. Testbench classes sample at the rising
// edge and drive with nonblocking assignments after it.
interface tb_ack_if (
    input logic clk,
    input logic rst
);
    // Sent WQE (segmenter)
    logic          sent_valid;
    logic          sent_ready;
    logic [  15:0] sent_qpn;
    logic [  23:0] sent_last_psn;
    logic [  15:0] sent_wqe_idx;
    logic [   2:0] sent_nseg;
    logic [  63:0] sent_wr_id;
    logic [   7:0] sent_opcode;
    logic          sent_signaled;
    logic [  31:0] sent_byte_len;
    // Received response header and payload (RX parser)
    logic          hdr_valid;
    logic          hdr_ready;
    logic [  15:0] hdr_qpn;
    logic [   7:0] hdr_opcode;
    logic [  23:0] hdr_psn;
    logic [   7:0] hdr_synd;
    logic          data_valid;
    logic          data_ready;
    logic          data_last;
    // Context cache client
    logic          ctx_req_valid;
    logic          ctx_req_ready;
    logic [  15:0] ctx_req_qpn;
    logic          ctx_req_write;
    logic [  15:0] ctx_req_wmask;
    logic [1023:0] ctx_req_wdata;
    logic [   7:0] ctx_req_tag;
    logic          ctx_rsp_valid;
    logic          ctx_rsp_ready;
    logic [   7:0] ctx_rsp_tag;
    logic [1023:0] ctx_rsp_data;
    // Send CQE requests
    logic          cqe_valid;
    logic          cqe_ready;
    logic [  15:0] cqe_cqn;
    logic [  15:0] cqe_qpn;
    logic [  63:0] cqe_wr_id;
    logic [  31:0] cqe_byte_len;
    logic [  31:0] cqe_imm;
    logic [   7:0] cqe_op;
    logic [   7:0] cqe_status;
    logic [   7:0] cqe_flags;
    logic [  15:0] cqe_wqe_idx;
    logic [  15:0] cqe_wait_seq;
    // Wake stream
    logic          wake_valid;
    logic          wake_ready;
    logic [  15:0] wake_qpn;
    // QP-state drop report, initialization, events
    logic          drop_valid;
    logic [  15:0] drop_qpn;
    logic          init_done;
    logic [   7:0] evt;
endinterface
