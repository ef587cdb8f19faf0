// omr_rx_parser: RX parser and steering. AXI4-Stream RX from the MAC (mac_clk, no tready)
// through an asynchronous FIFO (entries on a two-clock RAM) that the core side drains at one beat
// per core_clk cycle (it never fills: RX parser and steering, Clock crossing); header parse and
// the checks on receive; a store-and-forward buffer of RXBUF_BYTES in two partitions (request and
// response queues) that releases a frame only after all checks pass; tail drop with a reason.
// Outputs: rxreq (Write, Send, Read request) and rxrsp (Read response, ACK/NAK), each a header
// stream and a packed payload stream (payload byte 0 at byte 0 of the first beat, no beats for
// an empty payload), valid/ready. The queues are independent: ACKs never wait behind requests.
// Header records are written once into their queue's header RAM under a header slot (handle)
// taken with the frame's header credit; only the slot travels through the verdict.
// Latency: a header is valid 17 to 18 core_clk cycles after the frame's last s_axis_rx beat
// (crossing about 5, R1 and CRC realignment 2, CRC-32 6 or 7, verdict, slot FIFO, RAM read 4);
// its payload follows it by 1 cycle when the queue is idle. evt[0] frame received, evt[r] drop
// with reason r (OMR_DROP_* 1 to 13), evt[14]/evt[15] request/response frame released, evt[11]
// also for the QP-state drops reported on s_qps_drop_*; evt_ext[0] DISABLED drop, evt_ext[1]
// REFUSED (s_qps_drop_*). sts_*: last drop record and total drop count, over all drops.
// A mac_clk gate keeps the FIFO handshake during a reset flush: a frame cut by the flush loses
// its remaining beats and is reported by a one-byte error marker frame (dropped as MAC_ERR); after
// every mac_rst a reset marker word closes a frame left open on the core side (MAC_ERR). The
// FIFO's own reset synchronizers are the only crossing of mac_rst. Raw queues: not built.
`default_nettype none
`include "omr_defs.vh"
`include "omr_rx_hdr.vh"

module omr_rx_parser #(
    parameter integer DATA_W      = 512,
    parameter integer NUM_QP      = 16384,
    parameter integer QPN_W       = 14,
    parameter integer RXBUF_BYTES = 65536,
    parameter integer MAX_MTU     = 4096
) (
    // Clocks and synchronous active-high resets
    input  wire                clk,
    input  wire                rst,
    input  wire                mac_clk,
    input  wire                mac_rst,
    // AXI4-Stream RX from the MAC client (mac_clk); no tready
    input  wire [  DATA_W-1:0] s_axis_rx_tdata,
    input  wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire                s_axis_rx_tlast,
    input  wire                s_axis_rx_tuser,
    input  wire                s_axis_rx_tvalid,
    // Configuration
    input  wire                cfg_enable,
    input  wire [        31:0] cfg_src_ip,
    input  wire [        15:0] cfg_udp_port,
    // Received request header (to the responder)
    output wire                m_rxreq_hdr_valid,
    input  wire                m_rxreq_hdr_ready,
    output wire [   QPN_W-1:0] m_rxreq_hdr_qpn,
    output wire [         7:0] m_rxreq_hdr_opcode,
    output wire [        23:0] m_rxreq_hdr_psn,
    output wire                m_rxreq_hdr_ack_req,
    output wire                m_rxreq_hdr_solicited,
    output wire [        23:0] m_rxreq_hdr_msn,
    output wire [        63:0] m_rxreq_hdr_raddr,
    output wire [        31:0] m_rxreq_hdr_key,
    output wire [        31:0] m_rxreq_hdr_msg_len,
    output wire [        31:0] m_rxreq_hdr_imm,
    output wire [        12:0] m_rxreq_hdr_payload_len,
    output wire [        47:0] m_rxreq_hdr_smac,
    output wire [        31:0] m_rxreq_hdr_sip,
    output wire [        15:0] m_rxreq_hdr_sport,
    output wire                m_rxreq_hdr_vlan_en,
    output wire [        15:0] m_rxreq_hdr_vlan_tci,
    // Received request payload
    output wire                m_rxreq_data_valid,
    input  wire                m_rxreq_data_ready,
    output wire [  DATA_W-1:0] m_rxreq_data_data,
    output wire                m_rxreq_data_last,
    // Received response header (to the requester ACK handling)
    output wire                m_rxrsp_hdr_valid,
    input  wire                m_rxrsp_hdr_ready,
    output wire [   QPN_W-1:0] m_rxrsp_hdr_qpn,
    output wire [         7:0] m_rxrsp_hdr_opcode,
    output wire [        23:0] m_rxrsp_hdr_psn,
    output wire                m_rxrsp_hdr_ack_req,
    output wire                m_rxrsp_hdr_solicited,
    output wire [         7:0] m_rxrsp_hdr_synd,
    output wire [        23:0] m_rxrsp_hdr_msn,
    output wire [        63:0] m_rxrsp_hdr_raddr,
    output wire [        31:0] m_rxrsp_hdr_key,
    output wire [        31:0] m_rxrsp_hdr_msg_len,
    output wire [        31:0] m_rxrsp_hdr_imm,
    output wire [        12:0] m_rxrsp_hdr_payload_len,
    output wire [        47:0] m_rxrsp_hdr_smac,
    output wire [        31:0] m_rxrsp_hdr_sip,
    output wire [        15:0] m_rxrsp_hdr_sport,
    output wire                m_rxrsp_hdr_vlan_en,
    output wire [        15:0] m_rxrsp_hdr_vlan_tci,
    // Received response payload (Read responses)
    output wire                m_rxrsp_data_valid,
    input  wire                m_rxrsp_data_ready,
    output wire [  DATA_W-1:0] m_rxrsp_data_data,
    output wire                m_rxrsp_data_last,
    // Drops of released frames (bit and field 0 responder: QP_STATE or REFUSED, 1 requester ACK
    // handling: QP_STATE)
    input  wire [         1:0] s_qps_drop_valid,
    input  wire [ 2*QPN_W-1:0] s_qps_drop_qpn,
    input  wire [         7:0] s_qps_drop_reason,
    // Counter events
    output wire [        15:0] evt,
    output wire [         3:0] evt_ext,
    // Status: last drop record and drop count
    output wire [         3:0] sts_last_drop_reason,
    output wire [        23:0] sts_last_drop_qpn,
    output wire [        31:0] sts_drop_count
);

    localparam integer BYTES = DATA_W / 8;
    localparam integer IDX_W = 16 - $clog2(BYTES);
    localparam integer HDR_W = `OMR_RXH_FIXED_W + QPN_W;
    localparam integer MAX_FRAME = `OMR_HDR_BYTES_VLAN + MAX_MTU + `OMR_CRC_BYTES;
    // Each partition is half the buffer
    localparam integer PART_DEPTH = RXBUF_BYTES / 2 / BYTES;
    localparam integer PA = $clog2(PART_DEPTH);
    // Entries of the largest frame, plus one
    localparam integer RES_W = $clog2(MAX_FRAME / BYTES + 2);
    // Header credits per queue: a partition's bytes over the smallest frame (78 bytes: headers
    // and CRC, no payload), rounded up to a power of two, so that headers never run out before
    // buffer space (frames without payload, ACKs among them, take a header and no entries);
    // data-descriptor credits: one per entry, as a frame with payload takes at least one
    localparam integer MIN_FRAME = `OMR_RXF_PAYLOAD + `OMR_CRC_BYTES;
    localparam integer PART_FRAMES = (RXBUF_BYTES / 2 + MIN_FRAME - 1) / MIN_FRAME;
    localparam integer HDR_DEPTH = 1 << $clog2(PART_FRAMES);
    localparam integer DD_DEPTH = PART_DEPTH;
    // RX asynchronous FIFO: 16 entries (the bound: RX parser and steering, Clock crossing)
    localparam integer AFIFO_LOG_DEPTH = 4;
    // Word: reset marker, tuser, tlast, tkeep, tdata
    localparam integer AFIFO_W = DATA_W + BYTES + 3;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((RXBUF_BYTES & (RXBUF_BYTES - 1)) != 0) begin : g_bad_rxbuf_pow2
            omr_param_error_rx_parser_rxbuf_bytes u_error ();
        end
        if (PART_DEPTH < 2 * (MAX_FRAME / BYTES + 1)) begin : g_bad_rxbuf_size
            omr_param_error_rx_parser_rxbuf_too_small u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // MAC-side gate (mac_clk). The FIFO refuses beats only while it flushes after a reset of
    // either side (and in the cycle after). A beat that meets the flush, or a flush during a
    // frame, loses the rest of that frame: its later beats are not pushed (no headless tail), and
    // once the MAC is between frames and the FIFO is ready again a one-byte marker frame with the
    // error flag is pushed, which the parser drops as MAC_ERR, so the loss is counted.
    // ---------------------------------------------------------------------------------------------
    wire afifo_s_ready;
    wire afifo_valid;
    wire [AFIFO_W-1:0] afifo_data;
    reg mac_in_frame_reg;  // a frame has started on the MAC side, no tlast yet
    reg mac_in_frame_next;
    reg mac_skip_reg;  // rest of the current frame is discarded
    reg mac_skip_next;
    reg mac_lost_reg;  // a marker frame is owed
    reg mac_lost_next;
    reg mac_rmark_reg;  // a reset marker is owed (set by mac_rst)
    reg mac_rcut_reg;  // the owed reset marker reports a frame cut by mac_rst

    wire mac_beat = s_axis_rx_tvalid;
    wire mac_end = mac_beat && s_axis_rx_tlast;
    // The reset marker goes first, in the first cycle the FIFO takes a word after a reset; a MAC
    // beat in that cycle cannot be pushed, so its frame is cut like one that meets the flush
    wire mac_rmark = mac_rmark_reg && afifo_s_ready;
    wire mac_blocked = !afifo_s_ready || mac_rmark;
    wire mac_cut = ((mac_beat || mac_in_frame_reg) && !afifo_s_ready || mac_beat && mac_rmark) &&
                   !mac_skip_reg;
    wire mac_pass = mac_beat && !mac_blocked && !mac_skip_reg;
    wire mac_marker = mac_lost_reg && !mac_beat && !mac_in_frame_reg && !mac_blocked;
    wire [AFIFO_W-1:0] mac_beat_word = {
        1'b0, s_axis_rx_tuser, s_axis_rx_tlast, s_axis_rx_tkeep, s_axis_rx_tdata
    };
    wire [AFIFO_W-1:0] mac_marker_word = {
        1'b0, 1'b1, 1'b1, {{(BYTES - 1) {1'b0}}, 1'b1}, {DATA_W{1'b0}}
    };
    // A reset marker's tkeep bit 0 reports a frame cut by the reset (see mac_rcut_reg)
    wire [AFIFO_W-1:0] mac_rmark_word = {
        1'b1, 1'b1, 1'b1, {{(BYTES - 1) {1'b0}}, mac_rcut_reg}, {DATA_W{1'b0}}
    };

    always @* begin
        mac_in_frame_next = mac_in_frame_reg;
        if (mac_beat) begin
            mac_in_frame_next = !s_axis_rx_tlast;
        end
    end

    always @* begin
        mac_skip_next = mac_skip_reg;
        if (mac_end) begin
            mac_skip_next = 1'b0;
        end else if (mac_cut) begin
            mac_skip_next = 1'b1;
        end
    end

    always @* begin
        mac_lost_next = mac_lost_reg;
        if (mac_cut) begin
            mac_lost_next = 1'b1;
        end else if (mac_marker) begin
            mac_lost_next = 1'b0;
        end
    end

    always @(posedge mac_clk) begin
        if (mac_rst) begin
            mac_in_frame_reg <= 1'b0;
            mac_skip_reg     <= 1'b0;
            mac_lost_reg     <= 1'b0;
            mac_rmark_reg    <= 1'b1;
        end else begin
            mac_in_frame_reg <= mac_in_frame_next;
            mac_skip_reg     <= mac_skip_next;
            mac_lost_reg     <= mac_lost_next;
            if (mac_rmark) begin
                mac_rmark_reg <= 1'b0;
            end
        end
    end

    // A frame cut by mac_rst: its beats pushed in the last cycles before the reset may be flushed
    // on the core side before their write pointer crosses (the FIFO's reset synchronizer is
    // shorter than its pointer synchronizer), so the core side may never see the frame. The
    // reset marker therefore says whether the reset cut a frame: one started and not ended (or
    // offered in the reset's first cycle), or one already cut whose marker frame was still owed.
    // Gathered over the reset (in its first cycle no marker is owed yet; the state registers
    // are cleared after it) and cleared when the marker is pushed. Its value after power-up is
    // not used: the core side discards the first marker after its own reset.
    always @(posedge mac_clk) begin
        if (mac_rst) begin
            mac_rcut_reg <= mac_rcut_reg || mac_lost_reg ||
                (!mac_rmark_reg && (mac_in_frame_reg || mac_beat));
        end else if (mac_rmark) begin
            mac_rcut_reg <= 1'b0;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Clock crossing
    // ---------------------------------------------------------------------------------------------
    omr_fifo_async #(
        .WIDTH      (AFIFO_W),
        .LOG_DEPTH  (AFIFO_LOG_DEPTH),
        .RAM_STORAGE(1)
    ) u_rx_afifo (
        .s_clk  (mac_clk),
        .s_rst  (mac_rst),
        .s_valid(mac_pass || mac_marker || mac_rmark),
        .s_ready(afifo_s_ready),
        .s_data (mac_rmark ? mac_rmark_word : (mac_marker ? mac_marker_word : mac_beat_word)),
        .m_clk  (clk),
        .m_rst  (rst),
        .m_valid(afifo_valid),
        .m_ready(1'b1),
        .m_data (afifo_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Parse
    // ---------------------------------------------------------------------------------------------
    wire              beat_valid;
    wire [DATA_W-1:0] beat_data;
    wire [ BYTES-1:0] beat_keep;
    wire              beat_last;
    wire              beat_sof;
    wire [ IDX_W-1:0] beat_idx;
    wire              dec_valid;
    wire              dec_early_ok;
    wire              dec_rsp;
    wire [ RES_W-1:0] dec_reserve;
    wire [ RES_W-1:0] dec_nout;
    wire              dec_vlan;
    wire              ipc_valid;
    wire              ipc_ok;
    wire [      15:0] ipc_pseudo;
    wire              hrec_valid;
    wire [ HDR_W-1:0] hrec_data;
    wire              info_valid;
    wire [      15:0] info_frame_len;
    wire [      15:0] info_frame_claim;
    wire              info_vlan;
    wire              info_enabled;
    wire              info_mac_err;
    wire              info_no_crc;
    wire              info_eth_ok;
    wire              info_ip_ok;
    wire              info_udp_ip_ok;
    wire              info_plen_ok;
    wire              info_udp_port_ok;
    wire              info_udp_csum_zero;
    wire              info_opcode_ok;
    wire              info_qpn_ok;
    wire [      23:0] info_qpn_field;

    omr_rx_parse #(
        .DATA_W (DATA_W),
        .NUM_QP (NUM_QP),
        .QPN_W  (QPN_W),
        .MAX_MTU(MAX_MTU),
        .RES_W  (RES_W)
    ) u_parse (
        .clk                 (clk),
        .rst                 (rst),
        .s_valid             (afifo_valid),
        .s_data              (afifo_data[DATA_W-1:0]),
        .s_keep              (afifo_data[DATA_W+:BYTES]),
        .s_last              (afifo_data[DATA_W+BYTES]),
        .s_user              (afifo_data[DATA_W+BYTES+1]),
        .s_mark              (afifo_data[DATA_W+BYTES+2]),
        .cfg_enable          (cfg_enable),
        .cfg_src_ip          (cfg_src_ip),
        .cfg_udp_port        (cfg_udp_port),
        .m_beat_valid        (beat_valid),
        .m_beat_data         (beat_data),
        .m_beat_keep         (beat_keep),
        .m_beat_last         (beat_last),
        .m_beat_sof          (beat_sof),
        .m_beat_idx          (beat_idx),
        .m_dec_valid         (dec_valid),
        .m_dec_early_ok      (dec_early_ok),
        .m_dec_rsp           (dec_rsp),
        .m_dec_reserve       (dec_reserve),
        .m_dec_nout          (dec_nout),
        .m_dec_vlan          (dec_vlan),
        .m_ipc_valid         (ipc_valid),
        .m_ipc_ok            (ipc_ok),
        .m_ipc_pseudo        (ipc_pseudo),
        .m_hrec_valid        (hrec_valid),
        .m_hrec_data         (hrec_data),
        .m_info_valid        (info_valid),
        .m_info_frame_len    (info_frame_len),
        .m_info_frame_claim  (info_frame_claim),
        .m_info_vlan         (info_vlan),
        .m_info_enabled      (info_enabled),
        .m_info_mac_err      (info_mac_err),
        .m_info_no_crc       (info_no_crc),
        .m_info_eth_ok       (info_eth_ok),
        .m_info_ip_ok        (info_ip_ok),
        .m_info_udp_ip_ok    (info_udp_ip_ok),
        .m_info_plen_ok      (info_plen_ok),
        .m_info_udp_port_ok  (info_udp_port_ok),
        .m_info_udp_csum_zero(info_udp_csum_zero),
        .m_info_opcode_ok    (info_opcode_ok),
        .m_info_qpn_ok       (info_qpn_ok),
        .m_info_qpn_field    (info_qpn_field)
    );

    // ---------------------------------------------------------------------------------------------
    // UDP checksum and CRC-32 streams
    // ---------------------------------------------------------------------------------------------
    wire        csum_valid;
    wire [15:0] csum_sum;
    wire        crc_valid;
    wire        crc_ok;

    omr_rx_check #(
        .DATA_W(DATA_W)
    ) u_check (
        .clk         (clk),
        .rst         (rst),
        .s_beat_valid(beat_valid),
        .s_beat_data (beat_data),
        .s_beat_keep (beat_keep),
        .s_beat_last (beat_last),
        .s_beat_sof  (beat_sof),
        .s_beat_idx  (beat_idx),
        .m_csum_valid(csum_valid),
        .m_csum_sum  (csum_sum),
        .m_crc_valid (crc_valid),
        .m_crc_ok    (crc_ok)
    );

    // ---------------------------------------------------------------------------------------------
    // Buffer allocation and writer
    // ---------------------------------------------------------------------------------------------
    localparam integer HS_W = $clog2(HDR_DEPTH);
    wire [       1:0] hpop;
    wire [2*HS_W-1:0] hpop_slot;
    wire [       1:0] hrel;
    wire [  HS_W-1:0] hrel_slot;
    wire [       1:0] drel;
    wire [ RES_W-1:0] drel_entries0;
    wire [ RES_W-1:0] drel_entries1;
    wire [       1:0] wr_en;
    wire [    PA-1:0] wr_addr;
    wire [DATA_W-1:0] wr_data;
    wire              wrec_valid;
    wire              wrec_hcredit;
    wire              wrec_written;
    wire              wrec_nospace;
    wire              wrec_rsp;
    wire [    PA-1:0] wrec_start;
    wire [ RES_W-1:0] wrec_reserve;
    wire [ RES_W-1:0] wrec_nout;
    wire              wrec_vlan;
    wire [  HS_W-1:0] wrec_slot;

    omr_rx_buf_write #(
        .DATA_W    (DATA_W),
        .PART_DEPTH(PART_DEPTH),
        .RES_W     (RES_W),
        .HDR_DEPTH (HDR_DEPTH),
        .DD_DEPTH  (DD_DEPTH)
    ) u_buf_write (
        .clk            (clk),
        .rst            (rst),
        .s_beat_valid   (beat_valid),
        .s_beat_data    (beat_data),
        .s_beat_last    (beat_last),
        .s_beat_idx     (beat_idx),
        .s_dec_valid    (dec_valid),
        .s_dec_early_ok (dec_early_ok),
        .s_dec_rsp      (dec_rsp),
        .s_dec_reserve  (dec_reserve),
        .s_dec_nout     (dec_nout),
        .s_dec_vlan     (dec_vlan),
        .s_hpop         (hpop),
        .s_hpop_slot    (hpop_slot),
        .s_hrel         (hrel),
        .s_hrel_slot    (hrel_slot),
        .s_drel         (drel),
        .s_drel_entries0(drel_entries0),
        .s_drel_entries1(drel_entries1),
        .m_wr_en        (wr_en),
        .m_wr_addr      (wr_addr),
        .m_wr_data      (wr_data),
        .m_wrec_valid   (wrec_valid),
        .m_wrec_hcredit (wrec_hcredit),
        .m_wrec_written (wrec_written),
        .m_wrec_nospace (wrec_nospace),
        .m_wrec_rsp     (wrec_rsp),
        .m_wrec_start   (wrec_start),
        .m_wrec_reserve (wrec_reserve),
        .m_wrec_nout    (wrec_nout),
        .m_wrec_vlan    (wrec_vlan),
        .m_wrec_slot    (wrec_slot)
    );

    // ---------------------------------------------------------------------------------------------
    // Verdict
    // ---------------------------------------------------------------------------------------------
    wire             vh_valid;
    wire             vh_rsp;
    wire [ HS_W-1:0] vh_slot;
    wire             vd_valid;
    wire             vd_rsp;
    wire             vd_discard;
    wire [   PA-1:0] vd_start;
    wire [RES_W-1:0] vd_reserve;
    wire [RES_W-1:0] vd_nout;
    wire             vd_vlan;

    omr_rx_verdict #(
        .QPN_W     (QPN_W),
        .MAX_MTU   (MAX_MTU),
        .PART_DEPTH(PART_DEPTH),
        .RES_W     (RES_W),
        .HDR_DEPTH (HDR_DEPTH)
    ) u_verdict (
        .clk                 (clk),
        .rst                 (rst),
        .s_info_valid        (info_valid),
        .s_info_frame_len    (info_frame_len),
        .s_info_frame_claim  (info_frame_claim),
        .s_info_vlan         (info_vlan),
        .s_info_enabled      (info_enabled),
        .s_info_mac_err      (info_mac_err),
        .s_info_no_crc       (info_no_crc),
        .s_info_eth_ok       (info_eth_ok),
        .s_info_ip_ok        (info_ip_ok),
        .s_info_udp_ip_ok    (info_udp_ip_ok),
        .s_info_plen_ok      (info_plen_ok),
        .s_info_udp_port_ok  (info_udp_port_ok),
        .s_info_udp_csum_zero(info_udp_csum_zero),
        .s_info_opcode_ok    (info_opcode_ok),
        .s_info_qpn_ok       (info_qpn_ok),
        .s_info_qpn_field    (info_qpn_field),
        .s_ipc_valid         (ipc_valid),
        .s_ipc_ok            (ipc_ok),
        .s_ipc_pseudo        (ipc_pseudo),
        .s_csum_valid        (csum_valid),
        .s_csum_sum          (csum_sum),
        .s_crc_valid         (crc_valid),
        .s_crc_ok            (crc_ok),
        .s_wrec_valid        (wrec_valid),
        .s_wrec_hcredit      (wrec_hcredit),
        .s_wrec_written      (wrec_written),
        .s_wrec_nospace      (wrec_nospace),
        .s_wrec_rsp          (wrec_rsp),
        .s_wrec_start        (wrec_start),
        .s_wrec_reserve      (wrec_reserve),
        .s_wrec_nout         (wrec_nout),
        .s_wrec_vlan         (wrec_vlan),
        .s_wrec_slot         (wrec_slot),
        .m_hdr_valid         (vh_valid),
        .m_hdr_rsp           (vh_rsp),
        .m_hdr_slot          (vh_slot),
        .m_dd_valid          (vd_valid),
        .m_dd_rsp            (vd_rsp),
        .m_dd_discard        (vd_discard),
        .m_dd_start          (vd_start),
        .m_dd_reserve        (vd_reserve),
        .m_dd_nout           (vd_nout),
        .m_dd_vlan           (vd_vlan),
        .m_hrel              (hrel),
        .m_hrel_slot         (hrel_slot),
        .s_qps_drop_valid    (s_qps_drop_valid),
        .s_qps_drop_qpn      (s_qps_drop_qpn),
        .s_qps_drop_reason   (s_qps_drop_reason),
        .evt                 (evt),
        .evt_ext             (evt_ext),
        .sts_last_drop_reason(sts_last_drop_reason),
        .sts_last_drop_qpn   (sts_last_drop_qpn),
        .sts_drop_count      (sts_drop_count)
    );

    // ---------------------------------------------------------------------------------------------
    // Request and response queues
    // ---------------------------------------------------------------------------------------------
    wire [HDR_W-1:0] req_hdr;
    wire [HDR_W-1:0] rsp_hdr;

    // Header record writes: once per frame with a header credit, under its slot, in its queue
    // (the frame's buffer decision precedes its record, and both hold until the next frame's)
    wire [1:0] hwr_en = {
        hrec_valid && wrec_hcredit && wrec_rsp, hrec_valid && wrec_hcredit && !wrec_rsp
    };

    omr_rx_queue #(
        .DATA_W    (DATA_W),
        .QPN_W     (QPN_W),
        .PART_DEPTH(PART_DEPTH),
        .RES_W     (RES_W),
        .HDR_DEPTH (HDR_DEPTH),
        .DD_DEPTH  (DD_DEPTH)
    ) u_req_queue (
        .clk          (clk),
        .rst          (rst),
        .s_wr_en      (wr_en[0]),
        .s_wr_addr    (wr_addr),
        .s_wr_data    (wr_data),
        .s_hwr_en     (hwr_en[0]),
        .s_hwr_slot   (wrec_slot),
        .s_hwr_data   (hrec_data),
        .s_hdr_valid  (vh_valid && !vh_rsp),
        .s_hdr_slot   (vh_slot),
        .s_dd_valid   (vd_valid && !vd_rsp),
        .s_dd_discard (vd_discard),
        .s_dd_start   (vd_start),
        .s_dd_reserve (vd_reserve),
        .s_dd_nout    (vd_nout),
        .s_dd_vlan    (vd_vlan),
        .m_hdr_valid  (m_rxreq_hdr_valid),
        .m_hdr_ready  (m_rxreq_hdr_ready),
        .m_hdr_data   (req_hdr),
        .m_hpop       (hpop[0]),
        .m_hpop_slot  (hpop_slot[0+:HS_W]),
        .m_data_valid (m_rxreq_data_valid),
        .m_data_ready (m_rxreq_data_ready),
        .m_data_data  (m_rxreq_data_data),
        .m_data_last  (m_rxreq_data_last),
        .m_rel_valid  (drel[0]),
        .m_rel_entries(drel_entries0)
    );

    omr_rx_queue #(
        .DATA_W    (DATA_W),
        .QPN_W     (QPN_W),
        .PART_DEPTH(PART_DEPTH),
        .RES_W     (RES_W),
        .HDR_DEPTH (HDR_DEPTH),
        .DD_DEPTH  (DD_DEPTH)
    ) u_rsp_queue (
        .clk          (clk),
        .rst          (rst),
        .s_wr_en      (wr_en[1]),
        .s_wr_addr    (wr_addr),
        .s_wr_data    (wr_data),
        .s_hwr_en     (hwr_en[1]),
        .s_hwr_slot   (wrec_slot),
        .s_hwr_data   (hrec_data),
        .s_hdr_valid  (vh_valid && vh_rsp),
        .s_hdr_slot   (vh_slot),
        .s_dd_valid   (vd_valid && vd_rsp),
        .s_dd_discard (vd_discard),
        .s_dd_start   (vd_start),
        .s_dd_reserve (vd_reserve),
        .s_dd_nout    (vd_nout),
        .s_dd_vlan    (vd_vlan),
        .m_hdr_valid  (m_rxrsp_hdr_valid),
        .m_hdr_ready  (m_rxrsp_hdr_ready),
        .m_hdr_data   (rsp_hdr),
        .m_hpop       (hpop[1]),
        .m_hpop_slot  (hpop_slot[HS_W+:HS_W]),
        .m_data_valid (m_rxrsp_data_valid),
        .m_data_ready (m_rxrsp_data_ready),
        .m_data_data  (m_rxrsp_data_data),
        .m_data_last  (m_rxrsp_data_last),
        .m_rel_valid  (drel[1]),
        .m_rel_entries(drel_entries1)
    );


    // ---------------------------------------------------------------------------------------------
    // Header fields to ports
    // ---------------------------------------------------------------------------------------------
    assign m_rxreq_hdr_qpn         = req_hdr[`OMR_RXH_QPN_LSB+:QPN_W];
    assign m_rxreq_hdr_opcode      = req_hdr[`OMR_RXH_OPCODE_LSB+:8];
    assign m_rxreq_hdr_psn         = req_hdr[`OMR_RXH_PSN_LSB+:24];
    assign m_rxreq_hdr_ack_req     = req_hdr[`OMR_RXH_ACKREQ_LSB];
    assign m_rxreq_hdr_solicited   = req_hdr[`OMR_RXH_SOLICITED_LSB];
    assign m_rxreq_hdr_msn         = req_hdr[`OMR_RXH_MSN_LSB+:24];
    assign m_rxreq_hdr_raddr       = req_hdr[`OMR_RXH_RADDR_LSB+:64];
    assign m_rxreq_hdr_key         = req_hdr[`OMR_RXH_KEY_LSB+:32];
    assign m_rxreq_hdr_msg_len     = req_hdr[`OMR_RXH_MSG_LEN_LSB+:32];
    assign m_rxreq_hdr_imm         = req_hdr[`OMR_RXH_IMM_LSB+:32];
    assign m_rxreq_hdr_payload_len = req_hdr[`OMR_RXH_PLEN_LSB+:13];
    assign m_rxreq_hdr_smac        = req_hdr[`OMR_RXH_SMAC_LSB+:48];
    assign m_rxreq_hdr_sip         = req_hdr[`OMR_RXH_SIP_LSB+:32];
    assign m_rxreq_hdr_sport       = req_hdr[`OMR_RXH_SPORT_LSB+:16];
    assign m_rxreq_hdr_vlan_en     = req_hdr[`OMR_RXH_VLAN_EN_LSB];
    assign m_rxreq_hdr_vlan_tci    = req_hdr[`OMR_RXH_VLAN_TCI_LSB+:16];

    // Request frames carry a zero syndrome (not checked)
    wire [7:0] unused_req_synd = req_hdr[`OMR_RXH_SYND_LSB+:8];

    assign m_rxrsp_hdr_qpn         = rsp_hdr[`OMR_RXH_QPN_LSB+:QPN_W];
    assign m_rxrsp_hdr_opcode      = rsp_hdr[`OMR_RXH_OPCODE_LSB+:8];
    assign m_rxrsp_hdr_psn         = rsp_hdr[`OMR_RXH_PSN_LSB+:24];
    assign m_rxrsp_hdr_ack_req     = rsp_hdr[`OMR_RXH_ACKREQ_LSB];
    assign m_rxrsp_hdr_solicited   = rsp_hdr[`OMR_RXH_SOLICITED_LSB];
    assign m_rxrsp_hdr_synd        = rsp_hdr[`OMR_RXH_SYND_LSB+:8];
    assign m_rxrsp_hdr_msn         = rsp_hdr[`OMR_RXH_MSN_LSB+:24];
    assign m_rxrsp_hdr_raddr       = rsp_hdr[`OMR_RXH_RADDR_LSB+:64];
    assign m_rxrsp_hdr_key         = rsp_hdr[`OMR_RXH_KEY_LSB+:32];
    assign m_rxrsp_hdr_msg_len     = rsp_hdr[`OMR_RXH_MSG_LEN_LSB+:32];
    assign m_rxrsp_hdr_imm         = rsp_hdr[`OMR_RXH_IMM_LSB+:32];
    assign m_rxrsp_hdr_payload_len = rsp_hdr[`OMR_RXH_PLEN_LSB+:13];
    assign m_rxrsp_hdr_smac        = rsp_hdr[`OMR_RXH_SMAC_LSB+:48];
    assign m_rxrsp_hdr_sip         = rsp_hdr[`OMR_RXH_SIP_LSB+:32];
    assign m_rxrsp_hdr_sport       = rsp_hdr[`OMR_RXH_SPORT_LSB+:16];
    assign m_rxrsp_hdr_vlan_en     = rsp_hdr[`OMR_RXH_VLAN_EN_LSB];
    assign m_rxrsp_hdr_vlan_tci    = rsp_hdr[`OMR_RXH_VLAN_TCI_LSB+:16];

endmodule

`default_nettype wire
