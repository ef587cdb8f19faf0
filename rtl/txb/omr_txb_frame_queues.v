// omr_txb_frame_queues: the frames waiting for the MAC, one queue per class, and the arbiter
// that picks the next frame at a frame boundary: ACK first, read response second, request last.
// Per class a record FIFO (header fields, buffer position; pushed when the header arithmetic is
// done) and a result FIFO (UDP checksum, CRC, gather error; pushed when the message has been
// written): a frame is ready when both heads are present. Request and read-response queues are
// omr_fifo_sync of REQ_FRAMES / RSP_FRAMES entries (RAM from 32 entries), ACK queues flops.
// No queue can overflow: the gather stage and the ACK path admit a frame only with a credit,
// returned by the m_pop_* pulses. A request or read-response frame whose frame-ring word is
// ended (s_req_ended, s_rsp_ended: the queue head's) goes to the emitter as dropped, like a failed
// one; none is offered in a cycle in which a QP notice is served (s_hold), so the head's flag
// already counts that notice when the frame is taken.
// Handshakes: pushes without ready (credits); m_frame valid/ready, fields combinational from the
// FIFO heads (registers) through the priority select.
`default_nettype none
`include "omr_defs.vh"

module omr_txb_frame_queues #(
    parameter integer LINE_W     = 9,
    parameter integer NMSG_W     = 7,
    parameter integer NB_W       = 7,
    parameter integer REQ_FRAMES = 64,
    parameter integer RSP_FRAMES = 16,
    parameter integer ACK_DEPTH  = 8
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Request / read-response frame records
    input  wire                        s_meta_valid,
    input  wire                        s_meta_rsp,
    input  wire [      `OMR_MAC_W-1:0] s_meta_dmac,
    input  wire [       `OMR_IP_W-1:0] s_meta_dip,
    input  wire                        s_meta_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_meta_vlan_tci,
    input  wire [                 5:0] s_meta_dscp,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_meta_sport,
    input  wire [                15:0] s_meta_ip_len,
    input  wire [                15:0] s_meta_udp_len,
    input  wire [                15:0] s_meta_ip_csum,
    input  wire [                12:0] s_meta_frame_len,
    input  wire [            NB_W-1:0] s_meta_nbeats,
    input  wire [                12:0] s_meta_crc_off,
    input  wire [          LINE_W-1:0] s_meta_line,
    input  wire [          NMSG_W-1:0] s_meta_nmsg,
    // Request / read-response frame results
    input  wire                        s_res_valid,
    input  wire                        s_res_rsp,
    input  wire [                15:0] s_res_udp_csum,
    input  wire [                31:0] s_res_crc,
    input  wire                        s_res_err,
    // ACK frame records
    input  wire                        s_ackm_valid,
    input  wire [      `OMR_MAC_W-1:0] s_ackm_dmac,
    input  wire [       `OMR_IP_W-1:0] s_ackm_dip,
    input  wire                        s_ackm_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_ackm_vlan_tci,
    input  wire [                 5:0] s_ackm_dscp,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_ackm_sport,
    input  wire [                15:0] s_ackm_ip_len,
    input  wire [                15:0] s_ackm_udp_len,
    input  wire [                15:0] s_ackm_ip_csum,
    input  wire [                12:0] s_ackm_frame_len,
    input  wire [            NB_W-1:0] s_ackm_nbeats,
    input  wire [                12:0] s_ackm_crc_off,
    input  wire [      `OMR_PSN_W-1:0] s_ackm_psn,
    input  wire [      `OMR_MSN_W-1:0] s_ackm_msn,
    input  wire [     `OMR_SYND_W-1:0] s_ackm_synd,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_ackm_rqpn,
    // ACK frame results
    input  wire                        s_ackr_valid,
    input  wire [                15:0] s_ackr_udp_csum,
    input  wire [                31:0] s_ackr_crc,
    // Queue heads ended by a QP notice; a notice is served in this cycle
    input  wire                        s_req_ended,
    input  wire                        s_rsp_ended,
    input  wire                        s_hold,
    // Credits returned
    output wire                        m_pop_req,
    output wire                        m_pop_rsp,
    output wire                        m_pop_ack,
    // Next frame (ACK > read response > request)
    output wire                        m_frame_valid,
    input  wire                        m_frame_ready,
    output wire                        m_frame_ack,
    output wire                        m_frame_rsp,
    output wire [      `OMR_MAC_W-1:0] m_frame_dmac,
    output wire [       `OMR_IP_W-1:0] m_frame_dip,
    output wire                        m_frame_vlan_en,
    output wire [ `OMR_VLAN_TCI_W-1:0] m_frame_vlan_tci,
    output wire [                 5:0] m_frame_dscp,
    output wire [ `OMR_UDP_PORT_W-1:0] m_frame_sport,
    output wire [                15:0] m_frame_ip_len,
    output wire [                15:0] m_frame_udp_len,
    output wire [                15:0] m_frame_ip_csum,
    output wire [                12:0] m_frame_frame_len,
    output wire [            NB_W-1:0] m_frame_nbeats,
    output wire [                12:0] m_frame_crc_off,
    output wire [          LINE_W-1:0] m_frame_line,
    output wire [          NMSG_W-1:0] m_frame_nmsg,
    output wire [                15:0] m_frame_udp_csum,
    output wire [                31:0] m_frame_crc,
    output wire                        m_frame_err,
    output wire [      `OMR_PSN_W-1:0] m_frame_psn,
    output wire [      `OMR_MSN_W-1:0] m_frame_msn,
    output wire [     `OMR_SYND_W-1:0] m_frame_synd,
    output wire [`OMR_QPN_FIELD_W-1:0] m_frame_rqpn
);

    // Common record: Ethernet/IPv4/UDP fields and frame geometry
    localparam integer COM_W = 48 + 32 + 1 + 16 + 6 + 16 + 16 + 16 + 16 + 13 + NB_W + 13;
    localparam integer META_W = COM_W + LINE_W + NMSG_W;
    localparam integer ACKM_W = COM_W + 24 + 24 + 8 + 24;
    localparam integer RES_W = 16 + 32 + 1;
    localparam integer ACKR_W = 16 + 32;

    wire [COM_W-1:0] com_in = {
        s_meta_dmac,
        s_meta_dip,
        s_meta_vlan_en,
        s_meta_vlan_tci,
        s_meta_dscp,
        s_meta_sport,
        s_meta_ip_len,
        s_meta_udp_len,
        s_meta_ip_csum,
        s_meta_frame_len,
        s_meta_nbeats,
        s_meta_crc_off
    };
    wire [COM_W-1:0] ack_com_in = {
        s_ackm_dmac,
        s_ackm_dip,
        s_ackm_vlan_en,
        s_ackm_vlan_tci,
        s_ackm_dscp,
        s_ackm_sport,
        s_ackm_ip_len,
        s_ackm_udp_len,
        s_ackm_ip_csum,
        s_ackm_frame_len,
        s_ackm_nbeats,
        s_ackm_crc_off
    };

    // ---------------------------------------------------------------------------------------------
    // Queues
    // ---------------------------------------------------------------------------------------------
    wire req_m_valid;
    wire [META_W-1:0] req_m_data;
    wire req_r_valid;
    wire [RES_W-1:0] req_r_data;
    wire rsp_m_valid;
    wire [META_W-1:0] rsp_m_data;
    wire rsp_r_valid;
    wire [RES_W-1:0] rsp_r_data;
    wire ack_m_valid;
    wire [ACKM_W-1:0] ack_m_data;
    wire ack_r_valid;
    wire [ACKR_W-1:0] ack_r_data;
    wire [5:0] ready_unused;
    wire [$clog2(REQ_FRAMES+1)-1:0] req_m_level_unused;
    wire [$clog2(REQ_FRAMES+1)-1:0] req_r_level_unused;
    wire [$clog2(RSP_FRAMES+1)-1:0] rsp_m_level_unused;
    wire [$clog2(RSP_FRAMES+1)-1:0] rsp_r_level_unused;
    wire [$clog2(ACK_DEPTH+1)-1:0] ack_m_level_unused;
    wire [$clog2(ACK_DEPTH+1)-1:0] ack_r_level_unused;

    omr_fifo_sync #(
        .WIDTH(META_W),
        .DEPTH(REQ_FRAMES)
    ) u_req_meta (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_meta_valid && !s_meta_rsp),
        .s_ready(ready_unused[0]),
        .s_data ({com_in, s_meta_line, s_meta_nmsg}),
        .m_valid(req_m_valid),
        .m_ready(m_pop_req),
        .m_data (req_m_data),
        .level  (req_m_level_unused)
    );

    omr_fifo_sync #(
        .WIDTH(RES_W),
        .DEPTH(REQ_FRAMES)
    ) u_req_res (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_res_valid && !s_res_rsp),
        .s_ready(ready_unused[1]),
        .s_data ({s_res_udp_csum, s_res_crc, s_res_err}),
        .m_valid(req_r_valid),
        .m_ready(m_pop_req),
        .m_data (req_r_data),
        .level  (req_r_level_unused)
    );

    omr_fifo_sync #(
        .WIDTH(META_W),
        .DEPTH(RSP_FRAMES)
    ) u_rsp_meta (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_meta_valid && s_meta_rsp),
        .s_ready(ready_unused[2]),
        .s_data ({com_in, s_meta_line, s_meta_nmsg}),
        .m_valid(rsp_m_valid),
        .m_ready(m_pop_rsp),
        .m_data (rsp_m_data),
        .level  (rsp_m_level_unused)
    );

    omr_fifo_sync #(
        .WIDTH(RES_W),
        .DEPTH(RSP_FRAMES)
    ) u_rsp_res (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_res_valid && s_res_rsp),
        .s_ready(ready_unused[3]),
        .s_data ({s_res_udp_csum, s_res_crc, s_res_err}),
        .m_valid(rsp_r_valid),
        .m_ready(m_pop_rsp),
        .m_data (rsp_r_data),
        .level  (rsp_r_level_unused)
    );

    omr_fifo_sync #(
        .WIDTH(ACKM_W),
        .DEPTH(ACK_DEPTH)
    ) u_ack_meta (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_ackm_valid),
        .s_ready(ready_unused[4]),
        .s_data ({ack_com_in, s_ackm_psn, s_ackm_msn, s_ackm_synd, s_ackm_rqpn}),
        .m_valid(ack_m_valid),
        .m_ready(m_pop_ack),
        .m_data (ack_m_data),
        .level  (ack_m_level_unused)
    );

    omr_fifo_sync #(
        .WIDTH(ACKR_W),
        .DEPTH(ACK_DEPTH)
    ) u_ack_res (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_ackr_valid),
        .s_ready(ready_unused[5]),
        .s_data ({s_ackr_udp_csum, s_ackr_crc}),
        .m_valid(ack_r_valid),
        .m_ready(m_pop_ack),
        .m_data (ack_r_data),
        .level  (ack_r_level_unused)
    );

    // ---------------------------------------------------------------------------------------------
    // Frame arbitration at the frame boundary: fixed priority ACK > read response > request
    // ---------------------------------------------------------------------------------------------
    wire ack_ready = ack_m_valid && ack_r_valid;
    wire rsp_ready = rsp_m_valid && rsp_r_valid && !s_hold;
    wire req_ready = req_m_valid && req_r_valid && !s_hold;
    wire sel_ack = ack_ready;
    wire sel_rsp = !ack_ready && rsp_ready;
    wire sel_req = !ack_ready && !rsp_ready && req_ready;
    wire take = m_frame_valid && m_frame_ready;

    assign m_frame_valid = ack_ready || rsp_ready || req_ready;
    assign m_frame_ack   = sel_ack;
    assign m_frame_rsp   = sel_rsp;
    assign m_pop_ack     = take && sel_ack;
    assign m_pop_rsp     = take && sel_rsp;
    assign m_pop_req     = take && sel_req;

    wire [META_W-1:0] buf_meta = sel_rsp ? rsp_m_data : req_m_data;
    wire [ RES_W-1:0] buf_res = sel_rsp ? rsp_r_data : req_r_data;
    wire [ COM_W-1:0] com = sel_ack ? ack_m_data[ACKM_W-1-:COM_W] : buf_meta[META_W-1-:COM_W];

    assign m_frame_dmac      = com[COM_W-1-:48];
    assign m_frame_dip       = com[COM_W-49-:32];
    assign m_frame_vlan_en   = com[COM_W-81];
    assign m_frame_vlan_tci  = com[COM_W-82-:16];
    assign m_frame_dscp      = com[COM_W-98-:6];
    assign m_frame_sport     = com[COM_W-104-:16];
    assign m_frame_ip_len    = com[COM_W-120-:16];
    assign m_frame_udp_len   = com[COM_W-136-:16];
    assign m_frame_ip_csum   = com[COM_W-152-:16];
    assign m_frame_frame_len = com[NB_W+13+:13];
    assign m_frame_nbeats    = com[13+:NB_W];
    assign m_frame_crc_off   = com[0+:13];
    assign m_frame_line      = buf_meta[NMSG_W+:LINE_W];
    assign m_frame_nmsg      = buf_meta[0+:NMSG_W];
    assign m_frame_udp_csum  = sel_ack ? ack_r_data[ACKR_W-1-:16] : buf_res[RES_W-1-:16];
    assign m_frame_crc       = sel_ack ? ack_r_data[0+:32] : buf_res[1+:32];
    assign m_frame_err       = !sel_ack && (buf_res[0] || (sel_rsp ? s_rsp_ended : s_req_ended));
    assign m_frame_psn       = ack_m_data[56+:24];
    assign m_frame_msn       = ack_m_data[32+:24];
    assign m_frame_synd      = ack_m_data[24+:8];
    assign m_frame_rqpn      = ack_m_data[0+:24];

endmodule

`default_nettype wire
