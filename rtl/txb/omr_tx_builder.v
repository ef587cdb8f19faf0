// omr_tx_builder: TX frame builder. Request packet commands (pkt + slice) and read-response
// commands (rdrsp + rdrsp_slice) are admitted into a TXBUF_BYTES packet buffer split into a
// request ring and a read-response ring (omr_txb_gather, omr_txb_pkt_buf); their payload is
// gathered through one DMA read client per class (rd, rsp_rd), several packets in flight, and
// written with the transport header as the frame's message, read responses first at message
// boundaries, while one CRC-32 and checksum engine computes the trailer and the UDP checksum
// (omr_txb_writer). ACK requests (ackq) take their own path without buffer space
// (omr_txb_ack_path). Complete frames wait per class (omr_txb_frame_queues); at each frame
// boundary the emitter takes ACK first, then read response, then request (omr_txb_emitter),
// prepends Ethernet (optional 802.1Q), IPv4 (header checksum) and UDP headers and the CRC
// trailer, and sends the frame through the mac_clk FIFO (omr_txb_mac_fifo): store and forward,
// a frame starts only when complete, so it never underflows. A command is
// accepted only with a word of its class's frame ring free (omr_txb_frame_ring): a failed
// frame's QP error report (and, for a read response, NAK) is never lost. A QP notice (qpcfg,
// observed) with the reset or init state ends the QP's request and read-response frames
// that the emitter has not taken: no further gather read, no frame, no report, no NAK.
// Latency (no waiting): command to rd_req 3 cycles; last gather beat to frame start about 15
// cycles; ackq to the ACK's first beat in the MAC FIFO about 16 cycles. Throughput: one beat per
// cycle on the gather and emit sides; small frames every 3 cycles in the writer (DATA_W 512).
// Handshakes: valid/ready on every stream; tready honoured. Events: TX frame builder document.
`default_nettype none
`include "omr_defs.vh"

module omr_tx_builder #(
    parameter integer DATA_W      = 512,
    parameter integer QPN_W       = 14,
    parameter integer TXBUF_BYTES = 32768,
    parameter integer MAX_MTU     = 4096
) (
    // Clocks and resets
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        mac_clk,
    input  wire                        mac_rst,
    // Configuration
    input  wire [      `OMR_MAC_W-1:0] cfg_src_mac,
    input  wire [       `OMR_IP_W-1:0] cfg_src_ip,
    input  wire [ `OMR_UDP_PORT_W-1:0] cfg_udp_port,
    // QP notices (observed: one per notice taken on qpcfg); the reset or init state
    // ends the QP's request and read-response frames that have not started to leave
    input  wire                        s_qpcfg_valid,
    input  wire [           QPN_W-1:0] s_qpcfg_qpn,
    input  wire [      `OMR_QPS_W-1:0] s_qpcfg_state,
    // Request packet commands from the segmenter
    input  wire                        s_pkt_valid,
    output wire                        s_pkt_ready,
    input  wire [           QPN_W-1:0] s_pkt_qpn,
    input  wire [   `OMR_OPCODE_W-1:0] s_pkt_opcode,
    input  wire [      `OMR_PSN_W-1:0] s_pkt_psn,
    input  wire                        s_pkt_ack_req,
    input  wire                        s_pkt_solicited,
    input  wire [      `OMR_MSN_W-1:0] s_pkt_msn,
    input  wire [                63:0] s_pkt_raddr,
    input  wire [      `OMR_KEY_W-1:0] s_pkt_rkey,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_pkt_msg_len,
    input  wire [      `OMR_IMM_W-1:0] s_pkt_imm,
    input  wire [  `OMR_PKT_LEN_W-1:0] s_pkt_payload_len,
    input  wire [                 4:0] s_pkt_nslices,
    input  wire [      `OMR_MAC_W-1:0] s_pkt_dmac,
    input  wire [       `OMR_IP_W-1:0] s_pkt_dip,
    input  wire                        s_pkt_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_pkt_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_pkt_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_pkt_sport,
    input  wire [                 5:0] s_pkt_dscp,
    // Request gather slices from the segmenter
    input  wire                        s_slice_valid,
    output wire                        s_slice_ready,
    input  wire [     `OMR_ADDR_W-1:0] s_slice_addr,
    input  wire [  `OMR_DMA_LEN_W-1:0] s_slice_len,
    input  wire                        s_slice_last,
    // Read-response packet commands from the responder (same fields as pkt; tie valid low if
    // unused)
    input  wire                        s_rdrsp_valid,
    output wire                        s_rdrsp_ready,
    input  wire [           QPN_W-1:0] s_rdrsp_qpn,
    input  wire [   `OMR_OPCODE_W-1:0] s_rdrsp_opcode,
    input  wire [      `OMR_PSN_W-1:0] s_rdrsp_psn,
    input  wire                        s_rdrsp_ack_req,
    input  wire                        s_rdrsp_solicited,
    input  wire [      `OMR_MSN_W-1:0] s_rdrsp_msn,
    input  wire [                63:0] s_rdrsp_raddr,
    input  wire [      `OMR_KEY_W-1:0] s_rdrsp_rkey,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_rdrsp_msg_len,
    input  wire [      `OMR_IMM_W-1:0] s_rdrsp_imm,
    input  wire [  `OMR_PKT_LEN_W-1:0] s_rdrsp_payload_len,
    input  wire [                 4:0] s_rdrsp_nslices,
    input  wire [      `OMR_MAC_W-1:0] s_rdrsp_dmac,
    input  wire [       `OMR_IP_W-1:0] s_rdrsp_dip,
    input  wire                        s_rdrsp_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_rdrsp_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_rdrsp_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_rdrsp_sport,
    input  wire [                 5:0] s_rdrsp_dscp,
    // Read-response gather slices
    input  wire                        s_rdrsp_slice_valid,
    output wire                        s_rdrsp_slice_ready,
    input  wire [     `OMR_ADDR_W-1:0] s_rdrsp_slice_addr,
    input  wire [  `OMR_DMA_LEN_W-1:0] s_rdrsp_slice_len,
    input  wire                        s_rdrsp_slice_last,
    // ACK requests from the responder
    input  wire                        s_ackq_valid,
    output wire                        s_ackq_ready,
    input  wire [           QPN_W-1:0] s_ackq_qpn,
    input  wire [      `OMR_PSN_W-1:0] s_ackq_psn,
    input  wire [      `OMR_MSN_W-1:0] s_ackq_msn,
    input  wire [     `OMR_SYND_W-1:0] s_ackq_synd,
    input  wire [      `OMR_MAC_W-1:0] s_ackq_dmac,
    input  wire [       `OMR_IP_W-1:0] s_ackq_dip,
    input  wire                        s_ackq_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_ackq_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_ackq_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_ackq_sport,
    input  wire [                 5:0] s_ackq_dscp,
    // DMA read client (gather): requests
    output wire                        m_rd_req_valid,
    input  wire                        m_rd_req_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [  `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client (gather): packed data in request order
    input  wire                        s_rd_data_valid,
    output wire                        s_rd_data_ready,
    input  wire [          DATA_W-1:0] s_rd_data_data,
    input  wire                        s_rd_data_last,
    input  wire [  `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                        s_rd_data_err,
    // DMA read client (read-response gather): requests
    output wire                        m_rsp_rd_req_valid,
    input  wire                        m_rsp_rd_req_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rsp_rd_req_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rsp_rd_req_len,
    output wire [  `OMR_DMA_TAG_W-1:0] m_rsp_rd_req_tag,
    // DMA read client (read-response gather): packed data in request order
    input  wire                        s_rsp_rd_data_valid,
    output wire                        s_rsp_rd_data_ready,
    input  wire [          DATA_W-1:0] s_rsp_rd_data_data,
    input  wire                        s_rsp_rd_data_last,
    input  wire [  `OMR_DMA_TAG_W-1:0] s_rsp_rd_data_tag,
    input  wire                        s_rsp_rd_data_err,
    // AXI4-Stream TX to the MAC client (mac_clk)
    output wire [          DATA_W-1:0] m_axis_tx_tdata,
    output wire [        DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire                        m_axis_tx_tlast,
    output wire                        m_axis_tx_tuser,
    output wire                        m_axis_tx_tvalid,
    input  wire                        m_axis_tx_tready,
    // QP error report: a request or read-response frame's gather got SLVERR or DECERR
    output wire                        m_qperr_valid,
    input  wire                        m_qperr_ready,
    output wire [           QPN_W-1:0] m_qperr_qpn,
    output wire [      `OMR_CQS_W-1:0] m_qperr_status,
    // Counter events
    output wire [                 7:0] evt
);

    localparam integer BB = DATA_W / 8;
    localparam integer TOTAL_LINES = TXBUF_BYTES / BB;
    localparam integer LINE_W = $clog2(TOTAL_LINES);
    localparam integer MAX_MSG_LINES = (`OMR_BTH_BYTES + MAX_MTU + BB - 1) / BB;
    localparam integer RSP_LINES = (TOTAL_LINES / 4 > MAX_MSG_LINES) ? TOTAL_LINES / 4 :
        MAX_MSG_LINES;
    localparam integer REQ_LINES = TOTAL_LINES - RSP_LINES;
    localparam integer NMSG_W = $clog2((4096 + `OMR_BTH_BYTES) / BB + 2);
    localparam integer NB_W = $clog2(4182 / BB + 2);
    localparam integer REQ_FRAMES = (TXBUF_BYTES / 512 > 64) ? 64 : TXBUF_BYTES / 512;
    localparam integer RSP_FRAMES = (REQ_FRAMES / 4 < 4) ? 4 : REQ_FRAMES / 4;
    localparam integer JOB_DEPTH = (REQ_FRAMES / 2 < 8) ? 8 : REQ_FRAMES / 2;
    // Writer jobs per class, JOB_DEPTH in all: two read-response jobs (with the gather latency
    // of one MTU each they carry more than the read-response gather share), the rest requests
    localparam integer RSP_JOBS = 2;
    localparam integer REQ_JOBS = JOB_DEPTH - RSP_JOBS;
    localparam integer ACK_DEPTH = 8;
    localparam integer BTH_W = 8 * `OMR_BTH_BYTES;
    localparam integer JOB_W = LINE_W + 1 + BTH_W + 16 + 1;
    localparam integer JOB_RAM_MIN = 4096 / JOB_W + 1;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W & (DATA_W - 1)) != 0 || DATA_W < 128 || DATA_W > 1024) begin : g_bad_data_w
            omr_param_error_tx_builder_data_w u_error ();
        end
        if ((TXBUF_BYTES & (TXBUF_BYTES - 1)) != 0 || REQ_LINES < 2 * MAX_MSG_LINES)
        begin : g_bad_txbuf_bytes
            omr_param_error_tx_builder_txbuf_bytes u_error ();
        end
        if (MAX_MTU < 256 || MAX_MTU > 4096) begin : g_bad_max_mtu
            omr_param_error_tx_builder_max_mtu u_error ();
        end
        if (QPN_W < 1 || QPN_W > 14) begin : g_bad_qpn_w
            omr_param_error_tx_builder_qpn_w u_error ();
        end
        if (NB_W > 13 - $clog2(BB)) begin : g_bad_nb_w
            omr_param_error_tx_builder_nb_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Gather stage and packet buffer
    // ---------------------------------------------------------------------------------------------
    wire [  LINE_W:0] free_lines_req;
    wire [  LINE_W:0] free_lines_rsp;
    wire [LINE_W-1:0] alloc_line_req;
    wire [LINE_W-1:0] alloc_line_rsp;
    wire              alloc_valid;
    wire              alloc_rsp;
    wire [NMSG_W-1:0] alloc_lines;
    wire              free_valid;
    wire              free_rsp;
    wire [NMSG_W-1:0] free_lines;
    wire              pop_req;
    wire              pop_rsp;
    wire              pop_ack;
    wire              job_pop;
    wire              rjob_pop;

    wire              meta_valid;
    wire              meta_rsp;
    wire [      47:0] meta_dmac;
    wire [      31:0] meta_dip;
    wire              meta_vlan_en;
    wire [      15:0] meta_vlan_tci;
    wire [       5:0] meta_dscp;
    wire [      15:0] meta_sport;
    wire [      15:0] meta_ip_len;
    wire [      15:0] meta_udp_len;
    wire [      15:0] meta_ip_csum;
    wire [      12:0] meta_frame_len;
    wire [  NB_W-1:0] meta_nbeats;
    wire [      12:0] meta_crc_off;
    wire [LINE_W-1:0] meta_line;
    wire [NMSG_W-1:0] meta_nmsg;
    wire              job_valid;
    wire              job_rsp;
    wire [LINE_W-1:0] job_line;
    wire              job_has_data;
    wire [ BTH_W-1:0] job_bth;
    wire [      15:0] job_hdr_sum;
    wire              job_p0;
    wire              evt_rd_req;
    wire              evt_space_stall;

    // QP notice register: a notice that ends frames (reset or init state), served in the cycle
    // after it is taken
    wire              end_valid;
    wire [ QPN_W-1:0] end_qpn;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(end_valid),
        .end_qpn  (end_qpn)
    );

    // Command admission: a word of the class's frame ring is free for every accepted command
    localparam integer REQ_RING = REQ_FRAMES + 4;
    localparam integer RSP_RING = (RSP_FRAMES + 4 <= 8) ? 8 :
        ((RSP_FRAMES + 4 <= 16) ? 16 : ((RSP_FRAMES + 4 <= 32) ? 32 : 64));
    localparam integer CUT_K_W = 5;
    wire gather_pkt_ready;
    wire req_room;
    wire gather_rdrsp_ready;
    wire rsp_room;

    assign s_pkt_ready   = gather_pkt_ready && req_room;
    assign s_rdrsp_ready = gather_rdrsp_ready && rsp_room;

    // Frame-ring flags: the head command's frame ended, the gather cut of the packet admitted
    // last, the writer's head and current jobs' cuts, the frame-queue heads ended
    wire [          1:0] adm_ended;
    wire [          1:0] cut_valid;
    wire [2*CUT_K_W-1:0] cut_k;
    wire                 req_job_cut0;
    wire                 rsp_job_cut0;
    wire                 req_cur_cut;
    wire [  CUT_K_W-1:0] req_cur_k;
    wire                 rsp_cur_cut;
    wire [  CUT_K_W-1:0] rsp_cur_k;
    wire                 req_head_ended;
    wire                 rsp_head_ended;
    wire [    QPN_W-1:0] req_head_qpn;
    wire [    QPN_W-1:0] rsp_head_qpn;

    omr_txb_gather #(
        .DATA_W    (DATA_W),
        .QPN_W     (QPN_W),
        .LINE_W    (LINE_W),
        .NMSG_W    (NMSG_W),
        .NB_W      (NB_W),
        .REQ_FRAMES(REQ_FRAMES),
        .RSP_FRAMES(RSP_FRAMES),
        .JOB_DEPTH (REQ_JOBS),
        .RSP_JOBS  (RSP_JOBS),
        .CUT_K_W   (CUT_K_W)
    ) u_gather (
        .clk                (clk),
        .rst                (rst),
        .s_end_valid        (end_valid),
        .s_end_qpn          (end_qpn),
        .adm_ended          (adm_ended),
        .m_cut_valid        (cut_valid),
        .m_cut_k            (cut_k),
        .cfg_src_ip         (cfg_src_ip),
        .cfg_udp_port       (cfg_udp_port),
        .s_pkt_valid        (s_pkt_valid && req_room),
        .s_pkt_ready        (gather_pkt_ready),
        .s_pkt_qpn          (s_pkt_qpn),
        .s_pkt_opcode       (s_pkt_opcode),
        .s_pkt_psn          (s_pkt_psn),
        .s_pkt_ack_req      (s_pkt_ack_req),
        .s_pkt_solicited    (s_pkt_solicited),
        .s_pkt_msn          (s_pkt_msn),
        .s_pkt_raddr        (s_pkt_raddr),
        .s_pkt_rkey         (s_pkt_rkey),
        .s_pkt_msg_len      (s_pkt_msg_len),
        .s_pkt_imm          (s_pkt_imm),
        .s_pkt_payload_len  (s_pkt_payload_len),
        .s_pkt_nslices      (s_pkt_nslices),
        .s_pkt_dmac         (s_pkt_dmac),
        .s_pkt_dip          (s_pkt_dip),
        .s_pkt_vlan_en      (s_pkt_vlan_en),
        .s_pkt_vlan_tci     (s_pkt_vlan_tci),
        .s_pkt_rqpn         (s_pkt_rqpn),
        .s_pkt_sport        (s_pkt_sport),
        .s_pkt_dscp         (s_pkt_dscp),
        .s_slice_valid      (s_slice_valid),
        .s_slice_ready      (s_slice_ready),
        .s_slice_addr       (s_slice_addr),
        .s_slice_len        (s_slice_len),
        .s_slice_last       (s_slice_last),
        .s_rdrsp_valid      (s_rdrsp_valid && rsp_room),
        .s_rdrsp_ready      (gather_rdrsp_ready),
        .s_rdrsp_qpn        (s_rdrsp_qpn),
        .s_rdrsp_opcode     (s_rdrsp_opcode),
        .s_rdrsp_psn        (s_rdrsp_psn),
        .s_rdrsp_ack_req    (s_rdrsp_ack_req),
        .s_rdrsp_solicited  (s_rdrsp_solicited),
        .s_rdrsp_msn        (s_rdrsp_msn),
        .s_rdrsp_raddr      (s_rdrsp_raddr),
        .s_rdrsp_rkey       (s_rdrsp_rkey),
        .s_rdrsp_msg_len    (s_rdrsp_msg_len),
        .s_rdrsp_imm        (s_rdrsp_imm),
        .s_rdrsp_payload_len(s_rdrsp_payload_len),
        .s_rdrsp_nslices    (s_rdrsp_nslices),
        .s_rdrsp_dmac       (s_rdrsp_dmac),
        .s_rdrsp_dip        (s_rdrsp_dip),
        .s_rdrsp_vlan_en    (s_rdrsp_vlan_en),
        .s_rdrsp_vlan_tci   (s_rdrsp_vlan_tci),
        .s_rdrsp_rqpn       (s_rdrsp_rqpn),
        .s_rdrsp_sport      (s_rdrsp_sport),
        .s_rdrsp_dscp       (s_rdrsp_dscp),
        .s_rdrsp_slice_valid(s_rdrsp_slice_valid),
        .s_rdrsp_slice_ready(s_rdrsp_slice_ready),
        .s_rdrsp_slice_addr (s_rdrsp_slice_addr),
        .s_rdrsp_slice_len  (s_rdrsp_slice_len),
        .s_rdrsp_slice_last (s_rdrsp_slice_last),
        .free_lines_req     (free_lines_req),
        .free_lines_rsp     (free_lines_rsp),
        .alloc_line_req     (alloc_line_req),
        .alloc_line_rsp     (alloc_line_rsp),
        .m_alloc_valid      (alloc_valid),
        .m_alloc_rsp        (alloc_rsp),
        .m_alloc_lines      (alloc_lines),
        .s_meta_pop_req     (pop_req),
        .s_meta_pop_rsp     (pop_rsp),
        .s_job_pop          (job_pop),
        .s_rjob_pop         (rjob_pop),
        .m_rd_req_valid     (m_rd_req_valid),
        .m_rd_req_ready     (m_rd_req_ready),
        .m_rd_req_addr      (m_rd_req_addr),
        .m_rd_req_len       (m_rd_req_len),
        .m_rd_req_tag       (m_rd_req_tag),
        .m_rsp_rd_req_valid (m_rsp_rd_req_valid),
        .m_rsp_rd_req_ready (m_rsp_rd_req_ready),
        .m_rsp_rd_req_addr  (m_rsp_rd_req_addr),
        .m_rsp_rd_req_len   (m_rsp_rd_req_len),
        .m_rsp_rd_req_tag   (m_rsp_rd_req_tag),
        .m_meta_valid       (meta_valid),
        .m_meta_rsp         (meta_rsp),
        .m_meta_dmac        (meta_dmac),
        .m_meta_dip         (meta_dip),
        .m_meta_vlan_en     (meta_vlan_en),
        .m_meta_vlan_tci    (meta_vlan_tci),
        .m_meta_dscp        (meta_dscp),
        .m_meta_sport       (meta_sport),
        .m_meta_ip_len      (meta_ip_len),
        .m_meta_udp_len     (meta_udp_len),
        .m_meta_ip_csum     (meta_ip_csum),
        .m_meta_frame_len   (meta_frame_len),
        .m_meta_nbeats      (meta_nbeats),
        .m_meta_crc_off     (meta_crc_off),
        .m_meta_line        (meta_line),
        .m_meta_nmsg        (meta_nmsg),
        .m_job_valid        (job_valid),
        .m_job_rsp          (job_rsp),
        .m_job_line         (job_line),
        .m_job_has_data     (job_has_data),
        .m_job_bth          (job_bth),
        .m_job_hdr_sum      (job_hdr_sum),
        .m_job_p0           (job_p0),
        .evt_rd_req         (evt_rd_req),
        .evt_space_stall    (evt_space_stall)
    );

    wire              buf_wr_en;
    wire [LINE_W-1:0] buf_wr_addr;
    wire [DATA_W-1:0] buf_wr_data;
    wire              buf_rd_en;
    wire [LINE_W-1:0] buf_rd_addr;
    wire [DATA_W-1:0] buf_rd_data;

    omr_txb_pkt_buf #(
        .DATA_W     (DATA_W),
        .TOTAL_LINES(TOTAL_LINES),
        .REQ_LINES  (REQ_LINES),
        .LINE_W     (LINE_W),
        .NMSG_W     (NMSG_W)
    ) u_pkt_buf (
        .clk           (clk),
        .rst           (rst),
        .free_lines_req(free_lines_req),
        .free_lines_rsp(free_lines_rsp),
        .alloc_line_req(alloc_line_req),
        .alloc_line_rsp(alloc_line_rsp),
        .s_alloc_valid (alloc_valid),
        .s_alloc_rsp   (alloc_rsp),
        .s_alloc_lines (alloc_lines),
        .s_free_valid  (free_valid),
        .s_free_rsp    (free_rsp),
        .s_free_lines  (free_lines),
        .wr_en         (buf_wr_en),
        .wr_addr       (buf_wr_addr),
        .wr_data       (buf_wr_data),
        .rd_en         (buf_rd_en),
        .rd_addr       (buf_rd_addr),
        .rd_data       (buf_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Writer job queues (one per class; in omr_ram_1r1w behind a two-entry output buffer only
    // when the array is above 4,096 bits, where the wrapper places a macro, else in flops)
    // ---------------------------------------------------------------------------------------------
    wire                          jq_valid;
    wire [             JOB_W-1:0] jq_data;
    wire                          jq_ready_unused;
    wire [$clog2(REQ_JOBS+1)-1:0] jq_level_unused;
    wire                          rjq_valid;
    wire [             JOB_W-1:0] rjq_data;
    wire                          rjq_ready_unused;
    wire [$clog2(RSP_JOBS+1)-1:0] rjq_level_unused;
    wire [             JOB_W-1:0] job_word = {job_line, job_has_data, job_bth, job_hdr_sum, job_p0};

    // Request jobs: REQ_JOBS credits at admission
    omr_fifo_sync #(
        .WIDTH        (JOB_W),
        .DEPTH        (REQ_JOBS),
        .RAM_MIN_DEPTH(JOB_RAM_MIN)
    ) u_job_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(job_valid && !job_rsp),
        .s_ready(jq_ready_unused),
        .s_data (job_word),
        .m_valid(jq_valid),
        .m_ready(job_pop),
        .m_data (jq_data),
        .level  (jq_level_unused)
    );

    // Read-response jobs: RSP_JOBS credits at admission
    omr_fifo_sync #(
        .WIDTH        (JOB_W),
        .DEPTH        (RSP_JOBS),
        .RAM_MIN_DEPTH(JOB_RAM_MIN)
    ) u_rjob_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(job_valid && job_rsp),
        .s_ready(rjq_ready_unused),
        .s_data (job_word),
        .m_valid(rjq_valid),
        .m_ready(rjob_pop),
        .m_data (rjq_data),
        .level  (rjq_level_unused)
    );

    wire        res_valid;
    wire        res_rsp;
    wire [15:0] res_udp_csum;
    wire [31:0] res_crc;
    wire        res_err;

    omr_txb_writer #(
        .DATA_W     (DATA_W),
        .LINE_W     (LINE_W),
        .TOTAL_LINES(TOTAL_LINES),
        .REQ_LINES  (REQ_LINES),
        .CUT_K_W    (CUT_K_W)
    ) u_writer (
        .clk                (clk),
        .rst                (rst),
        .s_job_valid        (jq_valid),
        .s_job_ready        (job_pop),
        .s_job_line         (jq_data[JOB_W-1-:LINE_W]),
        .s_job_has_data     (jq_data[BTH_W+17]),
        .s_job_bth          (jq_data[17+:BTH_W]),
        .s_job_hdr_sum      (jq_data[1+:16]),
        .s_job_p0           (jq_data[0]),
        .s_job_cut0         (req_job_cut0),
        .s_rjob_valid       (rjq_valid),
        .s_rjob_ready       (rjob_pop),
        .s_rjob_line        (rjq_data[JOB_W-1-:LINE_W]),
        .s_rjob_has_data    (rjq_data[BTH_W+17]),
        .s_rjob_bth         (rjq_data[17+:BTH_W]),
        .s_rjob_hdr_sum     (rjq_data[1+:16]),
        .s_rjob_p0          (rjq_data[0]),
        .s_rjob_cut0        (rsp_job_cut0),
        .s_cut_req          (req_cur_cut),
        .s_cut_req_k        (req_cur_k),
        .s_cut_rsp          (rsp_cur_cut),
        .s_cut_rsp_k        (rsp_cur_k),
        .s_rd_data_valid    (s_rd_data_valid),
        .s_rd_data_ready    (s_rd_data_ready),
        .s_rd_data_data     (s_rd_data_data),
        .s_rd_data_last     (s_rd_data_last),
        .s_rd_data_tag      (s_rd_data_tag),
        .s_rd_data_err      (s_rd_data_err),
        .s_rsp_rd_data_valid(s_rsp_rd_data_valid),
        .s_rsp_rd_data_ready(s_rsp_rd_data_ready),
        .s_rsp_rd_data_data (s_rsp_rd_data_data),
        .s_rsp_rd_data_last (s_rsp_rd_data_last),
        .s_rsp_rd_data_tag  (s_rsp_rd_data_tag),
        .s_rsp_rd_data_err  (s_rsp_rd_data_err),
        .m_buf_wr_en        (buf_wr_en),
        .m_buf_wr_addr      (buf_wr_addr),
        .m_buf_wr_data      (buf_wr_data),
        .m_res_valid        (res_valid),
        .m_res_rsp          (res_rsp),
        .m_res_udp_csum     (res_udp_csum),
        .m_res_crc          (res_crc),
        .m_res_err          (res_err)
    );

    // Frame rings, one per class: every accepted command's word, in frame order, until its frame
    // has left the frame queue and its QP error report (and NAK) has been taken. A failed frame
    // of a word that is not ended gives the report (and, for a read response, the NAK remote
    // operational error); a command is accepted only with a word free, so no report is lost;
    // words that wait to be taken hold only new commands of their class.
    wire             req_qerr_valid;
    wire             req_qerr_ready;
    wire [QPN_W-1:0] req_qerr_qpn;
    wire             req_nak_valid_unused;
    wire             req_nak_info_unused;

    omr_txb_frame_ring #(
        .QPN_W  (QPN_W),
        .DEPTH  (REQ_RING),
        .NAK    (0),
        .INFO_W (1),
        .CUT_K_W(CUT_K_W)
    ) u_req_ring (
        .clk          (clk),
        .rst          (rst),
        .s_end_valid  (end_valid),
        .s_end_qpn    (end_qpn),
        .s_cmd_valid  (s_pkt_valid),
        .s_cmd_ready  (s_pkt_ready),
        .s_cmd_qpn    (s_pkt_qpn),
        .s_cmd_info   (1'b0),
        .room         (req_room),
        .s_adm_valid  (alloc_valid && !alloc_rsp),
        .adm_ended    (adm_ended[0]),
        .s_cut_valid  (cut_valid[0]),
        .s_cut_k      (cut_k[0+:CUT_K_W]),
        .s_job_start  (job_pop),
        .job_cut0     (req_job_cut0),
        .cur_cut      (req_cur_cut),
        .cur_k        (req_cur_k),
        .s_res_valid  (res_valid && !res_rsp),
        .s_res_err    (res_err),
        .s_pop        (pop_req),
        .head_ended   (req_head_ended),
        .head_qpn     (req_head_qpn),
        .m_qperr_valid(req_qerr_valid),
        .m_qperr_ready(req_qerr_ready),
        .m_qperr_qpn  (req_qerr_qpn),
        .m_nak_valid  (req_nak_valid_unused),
        .m_nak_ready  (1'b1),
        .m_nak_info   (req_nak_info_unused)
    );

    // Read-response words: the fields of the NAK of a failed frame
    localparam integer NAK_INFO_W = `OMR_PSN_W + `OMR_MSN_W + `OMR_MAC_W + `OMR_IP_W + 1 +
        `OMR_VLAN_TCI_W + `OMR_QPN_FIELD_W + `OMR_UDP_PORT_W + 6;
    localparam [`OMR_SYND_W-1:0] SYND_REMOTE_OP = {`OMR_SYND_KIND_NAK, 5'd3};

    wire rsp_qerr_valid;
    wire rsp_qerr_ready;
    wire [QPN_W-1:0] rsp_qerr_qpn;
    wire nak_valid;
    wire nak_ready;
    wire [NAK_INFO_W-1:0] nak_info;
    wire [23:0] nak_psn;
    wire [23:0] nak_msn;
    wire [47:0] nak_dmac;
    wire [31:0] nak_dip;
    wire nak_vlan_en;
    wire [15:0] nak_vlan_tci;
    wire [23:0] nak_rqpn;
    wire [15:0] nak_sport;
    wire [5:0] nak_dscp;

    wire [NAK_INFO_W-1:0] rsp_cmd_info = {
        s_rdrsp_psn,
        s_rdrsp_msn,
        s_rdrsp_dmac,
        s_rdrsp_dip,
        s_rdrsp_vlan_en,
        s_rdrsp_vlan_tci,
        s_rdrsp_rqpn,
        s_rdrsp_sport,
        s_rdrsp_dscp
    };

    omr_txb_frame_ring #(
        .QPN_W  (QPN_W),
        .DEPTH  (RSP_RING),
        .NAK    (1),
        .INFO_W (NAK_INFO_W),
        .CUT_K_W(CUT_K_W)
    ) u_rsp_ring (
        .clk          (clk),
        .rst          (rst),
        .s_end_valid  (end_valid),
        .s_end_qpn    (end_qpn),
        .s_cmd_valid  (s_rdrsp_valid),
        .s_cmd_ready  (s_rdrsp_ready),
        .s_cmd_qpn    (s_rdrsp_qpn),
        .s_cmd_info   (rsp_cmd_info),
        .room         (rsp_room),
        .s_adm_valid  (alloc_valid && alloc_rsp),
        .adm_ended    (adm_ended[1]),
        .s_cut_valid  (cut_valid[1]),
        .s_cut_k      (cut_k[CUT_K_W+:CUT_K_W]),
        .s_job_start  (rjob_pop),
        .job_cut0     (rsp_job_cut0),
        .cur_cut      (rsp_cur_cut),
        .cur_k        (rsp_cur_k),
        .s_res_valid  (res_valid && res_rsp),
        .s_res_err    (res_err),
        .s_pop        (pop_rsp),
        .head_ended   (rsp_head_ended),
        .head_qpn     (rsp_head_qpn),
        .m_qperr_valid(rsp_qerr_valid),
        .m_qperr_ready(rsp_qerr_ready),
        .m_qperr_qpn  (rsp_qerr_qpn),
        .m_nak_valid  (nak_valid),
        .m_nak_ready  (nak_ready),
        .m_nak_info   (nak_info)
    );

    assign {nak_psn, nak_msn, nak_dmac, nak_dip, nak_vlan_en, nak_vlan_tci, nak_rqpn, nak_sport,
            nak_dscp} = nak_info;

    // One report stream: a request report first; a report offered and not taken stays selected
    // (both sources hold theirs until taken), so the stream is stable until ready
    reg  qsel_lock_reg;
    reg  qsel_rsp_reg;
    wire qsel_rsp = qsel_lock_reg ? qsel_rsp_reg : !req_qerr_valid;

    always @(posedge clk) begin
        if (rst) begin
            qsel_lock_reg <= 1'b0;
            qsel_rsp_reg  <= 1'b0;
        end else begin
            qsel_lock_reg <= m_qperr_valid && !m_qperr_ready;
            qsel_rsp_reg  <= qsel_rsp;
        end
    end

    assign m_qperr_valid  = qsel_rsp ? rsp_qerr_valid : req_qerr_valid;
    assign m_qperr_qpn    = qsel_rsp ? rsp_qerr_qpn : req_qerr_qpn;
    assign req_qerr_ready = m_qperr_ready && !qsel_rsp;
    assign rsp_qerr_ready = m_qperr_ready && qsel_rsp;
    assign m_qperr_status = `OMR_CQS_LOC_DMA_ERR;

    // ---------------------------------------------------------------------------------------------
    // ACK path
    // ---------------------------------------------------------------------------------------------
    // ACK path input: a read-response gather error's NAK (registers of the frame ring) before
    // the responder's ackq; ackq's ready does not depend on its valid
    wire ack_in_ready;

    assign s_ackq_ready = ack_in_ready && !nak_valid;
    assign nak_ready    = ack_in_ready;

    wire            ackm_valid;
    wire [    47:0] ackm_dmac;
    wire [    31:0] ackm_dip;
    wire            ackm_vlan_en;
    wire [    15:0] ackm_vlan_tci;
    wire [     5:0] ackm_dscp;
    wire [    15:0] ackm_sport;
    wire [    15:0] ackm_ip_len;
    wire [    15:0] ackm_udp_len;
    wire [    15:0] ackm_ip_csum;
    wire [    12:0] ackm_frame_len;
    wire [NB_W-1:0] ackm_nbeats;
    wire [    12:0] ackm_crc_off;
    wire [    23:0] ackm_psn;
    wire [    23:0] ackm_msn;
    wire [     7:0] ackm_synd;
    wire [    23:0] ackm_rqpn;
    wire            ackr_valid;
    wire [    15:0] ackr_udp_csum;
    wire [    31:0] ackr_crc;

    omr_txb_ack_path #(
        .DATA_W   (DATA_W),
        .QPN_W    (QPN_W),
        .ACK_DEPTH(ACK_DEPTH),
        .NB_W     (NB_W)
    ) u_ack_path (
        .clk             (clk),
        .rst             (rst),
        .cfg_src_ip      (cfg_src_ip),
        .cfg_udp_port    (cfg_udp_port),
        .s_ackq_valid    (s_ackq_valid || nak_valid),
        .s_ackq_ready    (ack_in_ready),
        .s_ackq_qpn      (nak_valid ? rsp_qerr_qpn : s_ackq_qpn),
        .s_ackq_psn      (nak_valid ? nak_psn : s_ackq_psn),
        .s_ackq_msn      (nak_valid ? nak_msn : s_ackq_msn),
        .s_ackq_synd     (nak_valid ? SYND_REMOTE_OP : s_ackq_synd),
        .s_ackq_dmac     (nak_valid ? nak_dmac : s_ackq_dmac),
        .s_ackq_dip      (nak_valid ? nak_dip : s_ackq_dip),
        .s_ackq_vlan_en  (nak_valid ? nak_vlan_en : s_ackq_vlan_en),
        .s_ackq_vlan_tci (nak_valid ? nak_vlan_tci : s_ackq_vlan_tci),
        .s_ackq_rqpn     (nak_valid ? nak_rqpn : s_ackq_rqpn),
        .s_ackq_sport    (nak_valid ? nak_sport : s_ackq_sport),
        .s_ackq_dscp     (nak_valid ? nak_dscp : s_ackq_dscp),
        .s_ack_pop       (pop_ack),
        .m_meta_valid    (ackm_valid),
        .m_meta_dmac     (ackm_dmac),
        .m_meta_dip      (ackm_dip),
        .m_meta_vlan_en  (ackm_vlan_en),
        .m_meta_vlan_tci (ackm_vlan_tci),
        .m_meta_dscp     (ackm_dscp),
        .m_meta_sport    (ackm_sport),
        .m_meta_ip_len   (ackm_ip_len),
        .m_meta_udp_len  (ackm_udp_len),
        .m_meta_ip_csum  (ackm_ip_csum),
        .m_meta_frame_len(ackm_frame_len),
        .m_meta_nbeats   (ackm_nbeats),
        .m_meta_crc_off  (ackm_crc_off),
        .m_meta_psn      (ackm_psn),
        .m_meta_msn      (ackm_msn),
        .m_meta_synd     (ackm_synd),
        .m_meta_rqpn     (ackm_rqpn),
        .m_res_valid     (ackr_valid),
        .m_res_udp_csum  (ackr_udp_csum),
        .m_res_crc       (ackr_crc)
    );

    // ---------------------------------------------------------------------------------------------
    // Frame queues and emitter
    // ---------------------------------------------------------------------------------------------
    wire              fr_valid;
    wire              fr_ready;
    wire              fr_ack;
    wire              fr_rsp;
    wire [      47:0] fr_dmac;
    wire [      31:0] fr_dip;
    wire              fr_vlan_en;
    wire [      15:0] fr_vlan_tci;
    wire [       5:0] fr_dscp;
    wire [      15:0] fr_sport;
    wire [      15:0] fr_ip_len;
    wire [      15:0] fr_udp_len;
    wire [      15:0] fr_ip_csum;
    wire [      12:0] fr_frame_len;
    wire [  NB_W-1:0] fr_nbeats;
    wire [      12:0] fr_crc_off;
    wire [LINE_W-1:0] fr_line;
    wire [NMSG_W-1:0] fr_nmsg;
    wire [      15:0] fr_udp_csum;
    wire [      31:0] fr_crc;
    wire              fr_err;
    wire [      23:0] fr_psn;
    wire [      23:0] fr_msn;
    wire [       7:0] fr_synd;
    wire [      23:0] fr_rqpn;

    omr_txb_frame_queues #(
        .LINE_W    (LINE_W),
        .NMSG_W    (NMSG_W),
        .NB_W      (NB_W),
        .REQ_FRAMES(REQ_FRAMES),
        .RSP_FRAMES(RSP_FRAMES),
        .ACK_DEPTH (ACK_DEPTH)
    ) u_queues (
        .clk              (clk),
        .rst              (rst),
        .s_meta_valid     (meta_valid),
        .s_meta_rsp       (meta_rsp),
        .s_meta_dmac      (meta_dmac),
        .s_meta_dip       (meta_dip),
        .s_meta_vlan_en   (meta_vlan_en),
        .s_meta_vlan_tci  (meta_vlan_tci),
        .s_meta_dscp      (meta_dscp),
        .s_meta_sport     (meta_sport),
        .s_meta_ip_len    (meta_ip_len),
        .s_meta_udp_len   (meta_udp_len),
        .s_meta_ip_csum   (meta_ip_csum),
        .s_meta_frame_len (meta_frame_len),
        .s_meta_nbeats    (meta_nbeats),
        .s_meta_crc_off   (meta_crc_off),
        .s_meta_line      (meta_line),
        .s_meta_nmsg      (meta_nmsg),
        .s_res_valid      (res_valid),
        .s_res_rsp        (res_rsp),
        .s_res_udp_csum   (res_udp_csum),
        .s_res_crc        (res_crc),
        .s_res_err        (res_err),
        .s_ackm_valid     (ackm_valid),
        .s_ackm_dmac      (ackm_dmac),
        .s_ackm_dip       (ackm_dip),
        .s_ackm_vlan_en   (ackm_vlan_en),
        .s_ackm_vlan_tci  (ackm_vlan_tci),
        .s_ackm_dscp      (ackm_dscp),
        .s_ackm_sport     (ackm_sport),
        .s_ackm_ip_len    (ackm_ip_len),
        .s_ackm_udp_len   (ackm_udp_len),
        .s_ackm_ip_csum   (ackm_ip_csum),
        .s_ackm_frame_len (ackm_frame_len),
        .s_ackm_nbeats    (ackm_nbeats),
        .s_ackm_crc_off   (ackm_crc_off),
        .s_ackm_psn       (ackm_psn),
        .s_ackm_msn       (ackm_msn),
        .s_ackm_synd      (ackm_synd),
        .s_ackm_rqpn      (ackm_rqpn),
        .s_ackr_valid     (ackr_valid),
        .s_ackr_udp_csum  (ackr_udp_csum),
        .s_ackr_crc       (ackr_crc),
        .s_req_ended      (req_head_ended),
        .s_rsp_ended      (rsp_head_ended),
        .s_hold           (end_valid),
        .m_pop_req        (pop_req),
        .m_pop_rsp        (pop_rsp),
        .m_pop_ack        (pop_ack),
        .m_frame_valid    (fr_valid),
        .m_frame_ready    (fr_ready),
        .m_frame_ack      (fr_ack),
        .m_frame_rsp      (fr_rsp),
        .m_frame_dmac     (fr_dmac),
        .m_frame_dip      (fr_dip),
        .m_frame_vlan_en  (fr_vlan_en),
        .m_frame_vlan_tci (fr_vlan_tci),
        .m_frame_dscp     (fr_dscp),
        .m_frame_sport    (fr_sport),
        .m_frame_ip_len   (fr_ip_len),
        .m_frame_udp_len  (fr_udp_len),
        .m_frame_ip_csum  (fr_ip_csum),
        .m_frame_frame_len(fr_frame_len),
        .m_frame_nbeats   (fr_nbeats),
        .m_frame_crc_off  (fr_crc_off),
        .m_frame_line     (fr_line),
        .m_frame_nmsg     (fr_nmsg),
        .m_frame_udp_csum (fr_udp_csum),
        .m_frame_crc      (fr_crc),
        .m_frame_err      (fr_err),
        .m_frame_psn      (fr_psn),
        .m_frame_msn      (fr_msn),
        .m_frame_synd     (fr_synd),
        .m_frame_rqpn     (fr_rqpn)
    );

    wire              tx_valid;
    wire              tx_ready;
    wire [DATA_W-1:0] tx_data;
    wire [    BB-1:0] tx_keep;
    wire              tx_last;
    wire              evt_req_frame;
    wire              evt_ack_frame;
    wire              evt_rsp_frame;
    wire              evt_drop;
    wire              evt_beat;
    wire              evt_out_stall;

    // QPN of the frame offered (its frame ring's head), for the emitter's copy
    wire [ QPN_W-1:0] fr_qpn = fr_rsp ? rsp_head_qpn : req_head_qpn;

    omr_txb_emitter #(
        .DATA_W     (DATA_W),
        .QPN_W      (QPN_W),
        .LINE_W     (LINE_W),
        .NMSG_W     (NMSG_W),
        .NB_W       (NB_W),
        .TOTAL_LINES(TOTAL_LINES),
        .REQ_LINES  (REQ_LINES)
    ) u_emitter (
        .clk              (clk),
        .rst              (rst),
        .cfg_src_mac      (cfg_src_mac),
        .cfg_src_ip       (cfg_src_ip),
        .cfg_udp_port     (cfg_udp_port),
        .s_end_valid      (end_valid),
        .s_end_qpn        (end_qpn),
        .s_frame_valid    (fr_valid),
        .s_frame_ready    (fr_ready),
        .s_frame_ack      (fr_ack),
        .s_frame_rsp      (fr_rsp),
        .s_frame_dmac     (fr_dmac),
        .s_frame_dip      (fr_dip),
        .s_frame_vlan_en  (fr_vlan_en),
        .s_frame_vlan_tci (fr_vlan_tci),
        .s_frame_dscp     (fr_dscp),
        .s_frame_sport    (fr_sport),
        .s_frame_ip_len   (fr_ip_len),
        .s_frame_udp_len  (fr_udp_len),
        .s_frame_ip_csum  (fr_ip_csum),
        .s_frame_frame_len(fr_frame_len),
        .s_frame_nbeats   (fr_nbeats),
        .s_frame_crc_off  (fr_crc_off),
        .s_frame_line     (fr_line),
        .s_frame_nmsg     (fr_nmsg),
        .s_frame_udp_csum (fr_udp_csum),
        .s_frame_crc      (fr_crc),
        .s_frame_err      (fr_err),
        .s_frame_psn      (fr_psn),
        .s_frame_msn      (fr_msn),
        .s_frame_synd     (fr_synd),
        .s_frame_rqpn     (fr_rqpn),
        .s_frame_qpn      (fr_qpn),
        .m_buf_rd_en      (buf_rd_en),
        .m_buf_rd_addr    (buf_rd_addr),
        .m_buf_rd_data    (buf_rd_data),
        .m_free_valid     (free_valid),
        .m_free_rsp       (free_rsp),
        .m_free_lines     (free_lines),
        .m_tx_valid       (tx_valid),
        .m_tx_ready       (tx_ready),
        .m_tx_data        (tx_data),
        .m_tx_keep        (tx_keep),
        .m_tx_last        (tx_last),
        .evt_req_frame    (evt_req_frame),
        .evt_ack_frame    (evt_ack_frame),
        .evt_rsp_frame    (evt_rsp_frame),
        .evt_drop         (evt_drop),
        .evt_beat         (evt_beat),
        .evt_out_stall    (evt_out_stall)
    );

    omr_txb_mac_fifo #(
        .DATA_W   (DATA_W),
        .LOG_DEPTH(4)
    ) u_mac_fifo (
        .clk             (clk),
        .rst             (rst),
        .s_valid         (tx_valid),
        .s_ready         (tx_ready),
        .s_data          (tx_data),
        .s_keep          (tx_keep),
        .s_last          (tx_last),
        .mac_clk         (mac_clk),
        .mac_rst         (mac_rst),
        .m_axis_tx_tdata (m_axis_tx_tdata),
        .m_axis_tx_tkeep (m_axis_tx_tkeep),
        .m_axis_tx_tlast (m_axis_tx_tlast),
        .m_axis_tx_tuser (m_axis_tx_tuser),
        .m_axis_tx_tvalid(m_axis_tx_tvalid),
        .m_axis_tx_tready(m_axis_tx_tready)
    );

    // ---------------------------------------------------------------------------------------------
    // Events (registered, single-cycle pulses)
    // ---------------------------------------------------------------------------------------------
    reg [7:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 8'd0;
        end else begin
            evt_reg <= {
                evt_beat,
                evt_out_stall,
                evt_space_stall,
                evt_rd_req,
                evt_drop,
                evt_rsp_frame,
                evt_ack_frame,
                evt_req_frame
            };
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
