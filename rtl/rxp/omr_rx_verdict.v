// omr_rx_verdict: joins the per-frame check results of the RX parser and releases or drops the
// frame.
// Inputs, one per frame in frame order, each a single-cycle pulse without backpressure, held in
// small FIFOs: the frame record without its header (omr_rx_parse; the header record is written
// once into its queue's header RAM under its header slot) joined one cycle later by the buffer
// decision (omr_rx_buf_write, when the frame's last beat is written), the IPv4 checksum result,
// the UDP sum and the CRC-32 result (absent when the frame never reaches the CRC region).
// Stage V1 (registered): when every result of the oldest frame is present, pops them and
// computes the UDP checksum (sum + pseudo-header term, folded) and the length checks.
// Stage V2 (combinational from V1): the drop reason is the first failing check in the order of
// Transport, Checks on receive (DISABLED for a frame received while disabled; then MAC_ERR,
// frame-level TOO_LONG, LENGTH for a frame shorter than its headers, the header checks, payload
// TOO_LONG after LENGTH, and BUF_FULL last). A passing frame's header slot goes to its queue's
// header-slot FIFO and, with payload, its data descriptor to the data-descriptor FIFO; a dropped
// frame that was written gets a discard descriptor (its entries are freed in order) and returns
// its header credit and slot. Every frame pulses evt[0]; a drop pulses evt[reason] (evt_ext[0]
// for DISABLED) and updates the drop record. Drops of released frames reported by the responder
// and the requester ACK handling (s_qps_*: QP_STATE, or REFUSED from the responder) pulse
// evt[QP_STATE] or evt_ext[1] and update the same record (two QP_STATE reports in one cycle: the
// second pulse follows a cycle later). evt, evt_ext and sts_* are registered.
`default_nettype none
`include "omr_defs.vh"
`include "omr_rx_hdr.vh"

module omr_rx_verdict #(
    parameter integer QPN_W      = 14,
    parameter integer MAX_MTU    = 4096,
    parameter integer PART_DEPTH = 512,
    parameter integer RES_W      = 7,
    parameter integer HDR_DEPTH  = 512
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Frame record
    input  wire                          s_info_valid,
    input  wire [                  15:0] s_info_frame_len,
    input  wire [                  15:0] s_info_frame_claim,
    input  wire                          s_info_vlan,
    input  wire                          s_info_enabled,
    input  wire                          s_info_mac_err,
    input  wire                          s_info_no_crc,
    input  wire                          s_info_eth_ok,
    input  wire                          s_info_ip_ok,
    input  wire                          s_info_udp_ip_ok,
    input  wire                          s_info_plen_ok,
    input  wire                          s_info_udp_port_ok,
    input  wire                          s_info_udp_csum_zero,
    input  wire                          s_info_opcode_ok,
    input  wire                          s_info_qpn_ok,
    input  wire [                  23:0] s_info_qpn_field,
    // IPv4 header checksum
    input  wire                          s_ipc_valid,
    input  wire                          s_ipc_ok,
    input  wire [                  15:0] s_ipc_pseudo,
    // UDP checksum sum
    input  wire                          s_csum_valid,
    input  wire [                  15:0] s_csum_sum,
    // CRC-32
    input  wire                          s_crc_valid,
    input  wire                          s_crc_ok,
    // Buffer decision
    input  wire                          s_wrec_valid,
    input  wire                          s_wrec_hcredit,
    input  wire                          s_wrec_written,
    input  wire                          s_wrec_nospace,
    input  wire                          s_wrec_rsp,
    input  wire [$clog2(PART_DEPTH)-1:0] s_wrec_start,
    input  wire [             RES_W-1:0] s_wrec_reserve,
    input  wire [             RES_W-1:0] s_wrec_nout,
    input  wire                          s_wrec_vlan,
    input  wire [ $clog2(HDR_DEPTH)-1:0] s_wrec_slot,
    // Header slot push to the queue's header-slot FIFO (credit held: never refused)
    output wire                          m_hdr_valid,
    output wire                          m_hdr_rsp,
    output wire [ $clog2(HDR_DEPTH)-1:0] m_hdr_slot,
    // Data descriptor push (credit held: never refused)
    output wire                          m_dd_valid,
    output wire                          m_dd_rsp,
    output wire                          m_dd_discard,
    output wire [$clog2(PART_DEPTH)-1:0] m_dd_start,
    output wire [             RES_W-1:0] m_dd_reserve,
    output wire [             RES_W-1:0] m_dd_nout,
    output wire                          m_dd_vlan,
    // Header credit and slot return of a dropped frame, per queue
    output wire [                   1:0] m_hrel,
    output wire [ $clog2(HDR_DEPTH)-1:0] m_hrel_slot,
    // QP-state drops of released frames: bit 0 responder, bit 1 requester ACK handling
    input  wire [                   1:0] s_qps_drop_valid,
    input  wire [           2*QPN_W-1:0] s_qps_drop_qpn,
    input  wire [  2*`OMR_RX_DROP_W-1:0] s_qps_drop_reason,
    // Counter events and drop record
    output wire [                  15:0] evt,
    output wire [    `OMR_EVT_EXT_W-1:0] evt_ext,
    output wire [                   3:0] sts_last_drop_reason,
    output wire [                  23:0] sts_last_drop_qpn,
    output wire [                  31:0] sts_drop_count
);

    localparam integer HS_W = $clog2(HDR_DEPTH);
    localparam integer PA = $clog2(PART_DEPTH);
    localparam integer VLAN_B = `OMR_VLAN_TAG_BYTES;
    localparam integer MAX_FRAME_I = `OMR_HDR_BYTES_VLAN + MAX_MTU + `OMR_CRC_BYTES;
    localparam [15:0] MAX_FRAME = MAX_FRAME_I[15:0];
    // A frame ends after its headers at byte 74 (78 tagged); a shorter one fails LENGTH
    localparam integer HDR_END0_I = `OMR_RXF_PAYLOAD;
    localparam integer HDR_END1_I = HDR_END0_I + VLAN_B;
    localparam [15:0] HDR_END0 = HDR_END0_I[15:0];
    localparam [15:0] HDR_END1 = HDR_END1_I[15:0];
    // FIFO depths: results of a frame arrive within about 12 cycles of its last beat, and frames
    // are at least one beat (no more than one per cycle), so 16 entries never fill. The frame and
    // allocation record FIFO has 64 entries so that its 64 x 101 bits (105 at 512) are on RAM
    // macros (the RAM wrapper builds arrays of up to 4,096 bits from flops).
    localparam integer RES_DEPTH = 16;
    localparam integer INFO_DEPTH = 64;
    // Event bits: bit 0 frame received, bit r drop with reason r, 14 request, 15 response
    localparam integer EVT_FRAME = 0;
    localparam integer EVT_REQ = 14;
    localparam integer EVT_RSP = 15;

    // ---------------------------------------------------------------------------------------------
    // Result FIFOs
    // ---------------------------------------------------------------------------------------------
    localparam integer INFO_W = 16 + 16 + 24 + 12;
    localparam integer WREC_W = 4 + PA + 2 * RES_W + 1 + HS_W;

    wire [INFO_W-1:0] info_in = {
        s_info_frame_len,
        s_info_frame_claim,
        s_info_qpn_field,
        s_info_vlan,
        s_info_enabled,
        s_info_mac_err,
        s_info_no_crc,
        s_info_eth_ok,
        s_info_ip_ok,
        s_info_udp_ip_ok,
        s_info_plen_ok,
        s_info_udp_port_ok,
        s_info_udp_csum_zero,
        s_info_opcode_ok,
        s_info_qpn_ok
    };
    wire [WREC_W-1:0] wrec_in = {
        s_wrec_hcredit,
        s_wrec_written,
        s_wrec_nospace,
        s_wrec_rsp,
        s_wrec_start,
        s_wrec_reserve,
        s_wrec_nout,
        s_wrec_vlan,
        s_wrec_slot
    };

    wire info_ready;
    wire info_valid;
    wire [INFO_W-1:0] info;
    wire ipc_ready;
    wire ipc_valid;
    wire [16:0] ipc;
    wire csum_ready;
    wire csum_valid;
    wire [15:0] csum;
    wire crc_ready;
    wire crc_valid;
    wire crc;
    wire [WREC_W-1:0] wrec;
    wire v1_pop;
    wire [6:0] unused_info_level;
    wire [4:0] unused_ipc_level;
    wire [4:0] unused_csum_level;
    wire [4:0] unused_crc_level;
    wire info_no_crc = info[8];

    // The frame record and the allocation record of a frame come from fixed pipelines behind its
    // last R1 beat (2 and 3 cycles): the record is held one cycle and pushed with the allocation
    // record as one entry (a next frame's record arrives no earlier than the push cycle)
    reg [INFO_W-1:0] info_hold_reg;

    always @(posedge clk) begin
        if (s_info_valid) begin
            info_hold_reg <= info_in;
        end
    end

    omr_fifo_sync #(
        .WIDTH(INFO_W + WREC_W),
        .DEPTH(INFO_DEPTH)
    ) u_info_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_wrec_valid),
        .s_ready(info_ready),
        .s_data ({info_hold_reg, wrec_in}),
        .m_valid(info_valid),
        .m_ready(v1_pop),
        .m_data ({info, wrec}),
        .level  (unused_info_level)
    );

    omr_fifo_sync #(
        .WIDTH(17),
        .DEPTH(RES_DEPTH)
    ) u_ipc_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_ipc_valid),
        .s_ready(ipc_ready),
        .s_data ({s_ipc_ok, s_ipc_pseudo}),
        .m_valid(ipc_valid),
        .m_ready(v1_pop),
        .m_data (ipc),
        .level  (unused_ipc_level)
    );

    omr_fifo_sync #(
        .WIDTH(16),
        .DEPTH(RES_DEPTH)
    ) u_csum_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_csum_valid),
        .s_ready(csum_ready),
        .s_data (s_csum_sum),
        .m_valid(csum_valid),
        .m_ready(v1_pop),
        .m_data (csum),
        .level  (unused_csum_level)
    );

    omr_fifo_sync #(
        .WIDTH(1),
        .DEPTH(RES_DEPTH)
    ) u_crc_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_crc_valid),
        .s_ready(crc_ready),
        .s_data (s_crc_ok),
        .m_valid(crc_valid),
        .m_ready(v1_pop && !info_no_crc),
        .m_data (crc),
        .level  (unused_crc_level)
    );

    // These FIFOs never fill (see RES_DEPTH); their ready is checked by the bound assertions only
    wire        unused_fifo_ready = &{1'b0, info_ready, ipc_ready, csum_ready, crc_ready};

    // ---------------------------------------------------------------------------------------------
    // Stage V1
    // ---------------------------------------------------------------------------------------------
    wire [15:0] i_frame_len = info[12+24+16+:16];
    wire [15:0] i_frame_claim = info[12+24+:16];
    wire [23:0] i_qpn_field = info[12+:24];
    wire        i_vlan = info[11];
    wire        i_enabled = info[10];
    wire        i_mac_err = info[9];
    wire        i_eth_ok = info[7];
    wire        i_ip_ok = info[6];
    wire        i_udp_ip_ok = info[5];
    wire        i_plen_ok = info[4];
    wire        i_udp_port_ok = info[3];
    wire        i_udp_csum_zero = info[2];
    wire        i_opcode_ok = info[1];
    wire        i_qpn_ok = info[0];

    assign v1_pop = info_valid && ipc_valid && csum_valid && (info_no_crc || crc_valid);

    // UDP checksum: tree sum plus the pseudo-header term, folded; 0xFFFF when right
    wire [      16:0] udp_sum = {1'b0, csum} + ipc[15:0];
    wire [      15:0] udp_fold = udp_sum[15:0] + udp_sum[16];

    reg               v1_valid_reg;
    reg               v1_enabled_reg;
    reg               v1_mac_err_reg;
    reg               v1_frame_long_reg;
    reg               v1_runt_reg;
    reg               v1_eth_ok_reg;
    reg               v1_ip_ok_reg;
    reg               v1_ipc_ok_reg;
    reg               v1_len_ok_reg;
    reg               v1_plen_ok_reg;
    reg               v1_udp_port_ok_reg;
    reg               v1_udp_ok_reg;
    reg               v1_crc_ok_reg;
    reg               v1_opcode_ok_reg;
    reg               v1_qpn_ok_reg;
    reg               v1_qpn_known_reg;
    reg  [      23:0] v1_qpn_field_reg;
    reg  [WREC_W-1:0] v1_wrec_reg;

    always @(posedge clk) begin
        if (rst) begin
            v1_valid_reg <= 1'b0;
        end else begin
            v1_valid_reg <= v1_pop;
        end
    end

    always @(posedge clk) begin
        if (v1_pop) begin
            v1_enabled_reg <= i_enabled;
            v1_mac_err_reg <= i_mac_err;
            v1_frame_long_reg <= (i_frame_len > MAX_FRAME);
            v1_runt_reg <= (i_frame_len < (i_vlan ? HDR_END1 : HDR_END0));
            v1_eth_ok_reg <= i_eth_ok;
            v1_ip_ok_reg <= i_ip_ok;
            v1_ipc_ok_reg <= ipc[16];
            v1_len_ok_reg <= i_udp_ip_ok && (i_frame_len == i_frame_claim);
            v1_plen_ok_reg <= i_plen_ok;
            v1_udp_port_ok_reg <= i_udp_port_ok;
            v1_udp_ok_reg <= i_udp_csum_zero || (udp_fold == 16'hFFFF);
            v1_crc_ok_reg <= !info_no_crc && crc;
            v1_opcode_ok_reg <= i_opcode_ok;
            v1_qpn_ok_reg <= i_qpn_ok;
            v1_qpn_known_reg   <= i_eth_ok && i_ip_ok && !i_mac_err &&
                                  (i_frame_len <= MAX_FRAME) &&
                                  (i_frame_len >= (i_vlan ? HDR_END1 : HDR_END0));
            v1_qpn_field_reg <= i_qpn_field;
            v1_wrec_reg <= wrec;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage V2: reason and actions
    // ---------------------------------------------------------------------------------------------
    wire             w_hcredit = v1_wrec_reg[WREC_W-1];
    wire             w_written = v1_wrec_reg[WREC_W-2];
    wire             w_nospace = v1_wrec_reg[WREC_W-3];
    wire             w_rsp = v1_wrec_reg[WREC_W-4];
    wire [   PA-1:0] w_start = v1_wrec_reg[2*RES_W+1+HS_W+:PA];
    wire [RES_W-1:0] w_reserve = v1_wrec_reg[RES_W+1+HS_W+:RES_W];
    wire [RES_W-1:0] w_nout = v1_wrec_reg[1+HS_W+:RES_W];
    wire             w_vlan = v1_wrec_reg[HS_W];
    wire [ HS_W-1:0] w_slot = v1_wrec_reg[HS_W-1:0];
    wire             unused_nospace = w_nospace;

    reg  [      3:0] reason;

    always @* begin
        if (!v1_enabled_reg) begin
            reason = `OMR_DROP_DISABLED;
        end else if (v1_mac_err_reg) begin
            reason = `OMR_DROP_MAC_ERR;
        end else if (v1_frame_long_reg) begin
            reason = `OMR_DROP_TOO_LONG;
        end else if (v1_runt_reg) begin
            reason = `OMR_DROP_LENGTH;
        end else if (!v1_eth_ok_reg) begin
            reason = `OMR_DROP_ETHERTYPE;
        end else if (!v1_ip_ok_reg) begin
            reason = `OMR_DROP_IP_HDR;
        end else if (!v1_ipc_ok_reg) begin
            reason = `OMR_DROP_IP_CSUM;
        end else if (!v1_len_ok_reg) begin
            reason = `OMR_DROP_LENGTH;
        end else if (!v1_plen_ok_reg) begin
            reason = `OMR_DROP_TOO_LONG;
        end else if (!v1_udp_port_ok_reg) begin
            reason = `OMR_DROP_UDP_PORT;
        end else if (!v1_udp_ok_reg) begin
            reason = `OMR_DROP_UDP_CSUM;
        end else if (!v1_crc_ok_reg) begin
            reason = `OMR_DROP_CRC;
        end else if (!v1_opcode_ok_reg) begin
            reason = `OMR_DROP_OPCODE;
        end else if (!v1_qpn_ok_reg) begin
            reason = `OMR_DROP_QPN;
        end else if (!w_hcredit) begin
            reason = `OMR_DROP_BUF_FULL;
        end else begin
            reason = `OMR_DROP_NONE;
        end
    end

    wire v2_active = v1_valid_reg;
    wire v2_pass = v2_active && (reason == `OMR_DROP_NONE);
    wire v2_drop = v2_active && (reason != `OMR_DROP_NONE);
    wire v2_disabled = v2_active && !v1_enabled_reg;

    assign m_hdr_valid  = v2_pass;
    assign m_hdr_rsp    = w_rsp;
    assign m_hdr_slot   = w_slot;
    // Disabled frames are never written (no credit), so only enabled frames free entries here
    assign m_dd_valid   = v1_valid_reg && w_written;
    assign m_dd_rsp     = w_rsp;
    assign m_dd_discard = !v2_pass;
    assign m_dd_start   = w_start;
    assign m_dd_reserve = w_reserve;
    assign m_dd_nout    = w_nout;
    assign m_dd_vlan    = w_vlan;
    assign m_hrel[0]    = v1_valid_reg && w_hcredit && !v2_pass && !w_rsp;
    assign m_hrel[1]    = v1_valid_reg && w_hcredit && !v2_pass && w_rsp;
    assign m_hrel_slot  = w_slot;

    // ---------------------------------------------------------------------------------------------
    // Events and drop record
    // ---------------------------------------------------------------------------------------------
    reg [15:0] evt_reg;
    reg [15:0] evt_next;
    reg [ 3:0] last_reason_reg;
    reg [23:0] last_qpn_reg;
    reg [31:0] drop_count_reg;
    // QP-state drop pulses still to give (two sources, one event bit). Both sources pulse in one
    // cycle only in bursts of drops, bounded by the responder's slots and the ACK handling's jobs;
    // the count saturates at 15 (an undercount of the event only, never of the total)
    localparam [3:0] QPS_PEND_MAX = 4'd15;
    reg [3:0] qps_pend_reg;
    reg [3:0] qps_pend_next;

    // Reported drops: QP_STATE from either source, REFUSED from the responder (source 0) only,
    // at most one per cycle, so its event needs no count
    localparam integer DW = `OMR_RX_DROP_W;
    wire [DW-1:0] rep_reason0 = s_qps_drop_reason[0+:DW];
    wire [DW-1:0] rep_reason1 = s_qps_drop_reason[DW+:DW];
    wire rep_refused = s_qps_drop_valid[0] && (rep_reason0 == `OMR_DROP_REFUSED);
    wire [1:0] qps_state = {
        s_qps_drop_valid[1] && (rep_reason1 == `OMR_DROP_QP_STATE),
        s_qps_drop_valid[0] && (rep_reason0 == `OMR_DROP_QP_STATE)
    };
    wire [1:0] rep_count = {1'b0, s_qps_drop_valid[0]} + {1'b0, s_qps_drop_valid[1]};
    wire [1:0] qps_count = {1'b0, qps_state[0]} + {1'b0, qps_state[1]};
    wire [4:0] qps_total = {1'b0, qps_pend_reg} + {3'd0, qps_count};
    wire qps_pulse = (qps_total != 5'd0);
    wire [QPN_W-1:0] qps_qpn = s_qps_drop_valid[0] ? s_qps_drop_qpn[0+:QPN_W] :
                                                     s_qps_drop_qpn[QPN_W+:QPN_W];
    wire [DW-1:0] rep_reason = s_qps_drop_valid[0] ? rep_reason0 : rep_reason1;
    reg [`OMR_EVT_EXT_W-1:0] evt_ext_reg;

    always @* begin
        qps_pend_next = qps_pend_reg;
        if (qps_pulse) begin
            qps_pend_next = (qps_total > {1'b0, QPS_PEND_MAX}) ? QPS_PEND_MAX :
                                                                  qps_total[3:0] - 4'd1;
        end
    end

    always @* begin
        evt_next                     = 16'h0000;
        evt_next[EVT_FRAME]          = v2_active;
        evt_next[EVT_REQ]            = v2_pass && !w_rsp;
        evt_next[EVT_RSP]            = v2_pass && w_rsp;
        evt_next[`OMR_DROP_QP_STATE] = qps_pulse;
        // DISABLED (14) has its bit in evt_ext: bit 14 of evt is the request release
        if (v2_drop && !v2_disabled) begin
            evt_next[reason] = 1'b1;
        end
    end

    // Drop record: a frame drop of the verdict wins over a QP-state drop in the same cycle; the
    // total counts every drop
    always @(posedge clk) begin
        if (rst) begin
            evt_reg         <= 16'h0000;
            evt_ext_reg     <= {`OMR_EVT_EXT_W{1'b0}};
            last_reason_reg <= `OMR_DROP_NONE;
            last_qpn_reg    <= 24'd0;
            drop_count_reg  <= 32'd0;
            qps_pend_reg    <= 4'd0;
        end else begin
            evt_reg      <= evt_next;
            evt_ext_reg  <= {{(`OMR_EVT_EXT_W - 2) {1'b0}}, rep_refused, v2_disabled};
            qps_pend_reg <= qps_pend_next;
            if (v2_drop) begin
                last_reason_reg <= reason;
                last_qpn_reg    <= v1_qpn_known_reg ? v1_qpn_field_reg : 24'd0;
            end else if (|s_qps_drop_valid) begin
                last_reason_reg <= rep_reason;
                last_qpn_reg    <= {{(24 - QPN_W) {1'b0}}, qps_qpn};
            end
            drop_count_reg <= drop_count_reg + {31'd0, v2_drop} + {30'd0, rep_count};
        end
    end

    assign evt                  = evt_reg;
    assign evt_ext              = evt_ext_reg;
    assign sts_last_drop_reason = last_reason_reg;
    assign sts_last_drop_qpn    = last_qpn_reg;
    assign sts_drop_count       = drop_count_reg;

endmodule

`default_nettype wire
