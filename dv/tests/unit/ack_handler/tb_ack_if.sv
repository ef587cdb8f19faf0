// tb_ack_if: the ports of omr_ack_handler for its unit test: the received response header and
// payload streams, the timer fires, the flush requests, the context cache client, the DMA read
// client (WQE re-reads), the QP notices, the send CQE requests, the wake stream, the timer commands, the QP
// errors, the QP-state drop report and the counter events. QPNs are 16 bits and the read data
// 512 bits here; the top module connects the low QPN_W and DATA_W bits. Testbench classes
// sample at the rising edge and drive with nonblocking assignments after it.
interface tb_ack_if (
    input logic clk,
    input logic rst
);
    // Received response header and payload (RX parser)
    logic          hdr_valid;
    logic          hdr_ready;
    logic [  15:0] hdr_qpn;
    logic [   7:0] hdr_opcode;
    logic [  23:0] hdr_psn;
    logic [   7:0] hdr_synd;
    logic [  23:0] hdr_msn;
    logic          data_valid;
    logic          data_ready;
    logic          data_last;
    // Timer fires
    logic          fire_valid;
    logic          fire_ready;
    logic [  15:0] fire_qpn;
    logic          fire_kind;
    // Flush requests
    logic          flush_valid;
    logic          flush_ready;
    logic [  15:0] flush_qpn;
    logic [   7:0] flush_status;
    // QP notices (observed by the unit, no ready): one cycle per notice taken; the bench holds
    // them idle unless a test drives them
    logic          qpcfg_valid;
    logic [  15:0] qpcfg_qpn;
    logic [   2:0] qpcfg_state;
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
    // DMA read client
    logic          rd_req_valid;
    logic          rd_req_ready;
    logic [  47:0] rd_req_addr;
    logic [  12:0] rd_req_len;
    logic [   7:0] rd_req_tag;
    logic          rd_data_valid;
    logic          rd_data_ready;
    logic [ 511:0] rd_data_data;
    logic          rd_data_last;
    logic [   7:0] rd_data_tag;
    logic          rd_data_err;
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
    logic          wake_kick;
    // Timer commands
    logic          tmr_valid;
    logic          tmr_ready;
    logic [  15:0] tmr_qpn;
    logic [   1:0] tmr_op;
    logic [   4:0] tmr_code;
    logic [  31:0] tmr_now;  // the timer wheel's tick position (driven by the bench)
    // QP errors
    logic          qperr_valid;
    logic          qperr_ready;
    logic [  15:0] qperr_qpn;
    logic [   7:0] qperr_status;
    // QP-state drop report, events
    logic          drop_valid;
    logic [  15:0] drop_qpn;
    logic [   7:0] evt;
endinterface
