// tb_resp_if: the ports of omr_responder for its unit test: the received request header and
// payload streams, the context cache client, the DMA scatter write client, the ACK request
// and receive CQE request outputs, the QP error report, the configuration and the counter
// events. QPNs are 16 bits here; the top module connects the low QPN_W bits. Testbench
// classes sample at the rising edge and drive with nonblocking assignments after it.
interface tb_resp_if #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst
);
    // Configuration
    logic [       7:0] cfg_count;
    logic [      15:0] cfg_timer;
    // Received request header
    logic              hdr_valid;
    logic              hdr_ready;
    logic [      15:0] hdr_qpn;
    logic [       7:0] hdr_opcode;
    logic [      23:0] hdr_psn;
    logic              hdr_ack_req;
    logic              hdr_solicited;
    logic [      23:0] hdr_msn;
    logic [      63:0] hdr_raddr;
    logic [      31:0] hdr_key;
    logic [      31:0] hdr_msg_len;
    logic [      31:0] hdr_imm;
    logic [      12:0] hdr_payload_len;
    logic [      47:0] hdr_smac;
    logic [      31:0] hdr_sip;
    logic [      15:0] hdr_sport;
    logic              hdr_vlan_en;
    logic [      15:0] hdr_vlan_tci;
    // Received request payload
    logic              data_valid;
    logic              data_ready;
    logic [DATA_W-1:0] data_data;
    logic              data_last;
    // Context cache client
    logic              ctx_req_valid;
    logic              ctx_req_ready;
    logic [      15:0] ctx_req_qpn;
    logic              ctx_req_write;
    logic [      15:0] ctx_req_wmask;
    logic [    1023:0] ctx_req_wdata;
    logic [       7:0] ctx_req_tag;
    logic              ctx_rsp_valid;
    logic              ctx_rsp_ready;
    logic [       7:0] ctx_rsp_tag;
    logic [    1023:0] ctx_rsp_data;
    // DMA scatter write client
    logic              wr_req_valid;
    logic              wr_req_ready;
    logic [      47:0] wr_req_addr;
    logic [      12:0] wr_req_len;
    logic [       7:0] wr_req_tag;
    logic              wr_data_valid;
    logic              wr_data_ready;
    logic [DATA_W-1:0] wr_data_data;
    logic              wr_data_last;
    logic              wr_rsp_valid;
    logic              wr_rsp_ready;
    logic [       7:0] wr_rsp_tag;
    logic              wr_rsp_err;
    // ACK request
    logic              ack_valid;
    logic              ack_ready;
    logic [      15:0] ack_qpn;
    logic [      23:0] ack_psn;
    logic [      23:0] ack_msn;
    logic [       7:0] ack_synd;
    logic [      47:0] ack_dmac;
    logic [      31:0] ack_dip;
    logic              ack_vlan_en;
    logic [      15:0] ack_vlan_tci;
    logic [      23:0] ack_rqpn;
    logic [      15:0] ack_sport;
    logic [       5:0] ack_dscp;
    // Receive CQE request
    logic              cqe_valid;
    logic              cqe_ready;
    logic [      15:0] cqe_cqn;
    logic [      15:0] cqe_qpn;
    logic [      63:0] cqe_wr_id;
    logic [      31:0] cqe_byte_len;
    logic [      31:0] cqe_imm;
    logic [       7:0] cqe_op;
    logic [       7:0] cqe_status;
    logic [       7:0] cqe_flags;
    logic [      15:0] cqe_wqe_idx;
    logic [      15:0] cqe_wait_seq;
    // QP error report
    logic              qperr_valid;
    logic              qperr_ready;
    logic [      15:0] qperr_qpn;
    logic [       7:0] qperr_status;
    // Events
    logic [       7:0] evt;
endinterface
