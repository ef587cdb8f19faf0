// tb_rdrsp_if: the ports of omr_rdrsp for its unit test: the rdreq push stream, the Read
// ordering counts, the QP notice, the table room, the read-response commands and slices, and
// the counter events. QPNs are 16 bits here; the top module connects the low QPN_W bits.
// Testbench classes sample and drive at the falling edge: values the design registered at a
// rising edge are settled there, and values driven there are stable at the next rising edge.
interface tb_rdrsp_if (
    input logic clk,
    input logic rst
);
    // Read requests from the responder (push stream)
    logic        rdreq_valid;
    logic        rdreq_ready;
    logic        rdreq_dup;
    logic [15:0] rdreq_qpn;
    logic [23:0] rdreq_psn;
    logic [23:0] rdreq_cnt;
    logic [47:0] rdreq_addr;
    logic [31:0] rdreq_len;
    logic [23:0] rdreq_msn;
    logic [ 2:0] rdreq_mtu;
    logic [47:0] rdreq_dmac;
    logic [31:0] rdreq_dip;
    logic        rdreq_vlan_en;
    logic [15:0] rdreq_vlan_tci;
    logic [23:0] rdreq_rqpn;
    logic [15:0] rdreq_sport;
    logic [ 5:0] rdreq_dscp;
    // Read ordering counts
    logic [39:0] act_in_cnt;
    logic [39:0] act_done_cnt;
    logic [15:0] scatter_req_cnt;
    logic [15:0] scatter_done_seq;
    // QP notice: a QP command write of context word 0, with the written state
    logic        qpcfg_valid;
    logic [15:0] qpcfg_qpn;
    logic [ 2:0] qpcfg_state;
    // Table room
    logic        rdreq_room;
    // Read-response commands
    logic        rsp_valid;
    logic        rsp_ready;
    logic [15:0] rsp_qpn;
    logic [ 7:0] rsp_opcode;
    logic [23:0] rsp_psn;
    logic        rsp_ack_req;
    logic        rsp_solicited;
    logic [23:0] rsp_msn;
    logic [63:0] rsp_raddr;
    logic [31:0] rsp_rkey;
    logic [31:0] rsp_msg_len;
    logic [31:0] rsp_imm;
    logic [12:0] rsp_payload_len;
    logic [ 4:0] rsp_nslices;
    logic [47:0] rsp_dmac;
    logic [31:0] rsp_dip;
    logic        rsp_vlan_en;
    logic [15:0] rsp_vlan_tci;
    logic [23:0] rsp_rqpn;
    logic [15:0] rsp_sport;
    logic [ 5:0] rsp_dscp;
    // Read-response gather slices
    logic        slc_valid;
    logic        slc_ready;
    logic [47:0] slc_addr;
    logic [12:0] slc_len;
    logic        slc_last;
    // Counter events
    logic [ 3:0] evt;
endinterface
