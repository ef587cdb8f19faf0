// omr_rx_parse: input stage and header parser of the RX parser.
// Input: the core_clk beat stream out of the RX asynchronous FIFO, no backpressure (s_valid may be
// low between beats). Stage R1 registers each beat (m_beat_*, with its index in the frame); the
// first HDR_BEATS beats of a frame are captured into the header register.
// Outputs, all single-cycle pulses without backpressure, in frame order:
// - m_dec_*: 2 cycles after the R1 beat DEC_BEAT (or the frame's last beat, if earlier): the
//   buffer decision inputs (early checks, destination queue, buffer entries to reserve).
// - m_ipc_*: 4 cycles after the header is complete: IPv4 header checksum result and the folded
//   UDP pseudo-header term (protocol + UDP length).
// - m_hrec_*: 2 cycles after the header is complete (stage X + 1): the parsed header record, to be
//   written once under the frame's header slot; m_hrec_valid is low for a frame whose buffer
//   decision came with its header-done beat (it ends there and never takes a header credit).
//   The record stays on m_hrec_data until the next frame's stage X.
// - m_info_*: 2 cycles after the R1 last beat: the frame length and the flags of the checks.
// Reset marker (s_mark, pushed by the MAC side after each mac_rst): closes an open frame as a last
// beat with the error flag; between frames it is ignored unless it reports a frame cut by the
// reset (s_keep bit 0, not the first word after a core reset): it then is a one-byte error frame.
// Beats are masked by tkeep at R1, and the header register's later beats are cleared at a frame's
// first beat, so the header fields use only bytes of the current frame.
`default_nettype none
`include "omr_defs.vh"
`include "omr_rx_hdr.vh"

module omr_rx_parse #(
    parameter integer DATA_W  = 512,
    parameter integer NUM_QP  = 16384,
    parameter integer QPN_W   = 14,
    parameter integer MAX_MTU = 4096,
    parameter integer RES_W   = 7
) (
    // Clock and reset
    input  wire                              clk,
    input  wire                              rst,
    // Beats from the RX asynchronous FIFO
    input  wire                              s_valid,
    input  wire [                DATA_W-1:0] s_data,
    input  wire [              DATA_W/8-1:0] s_keep,
    input  wire                              s_last,
    input  wire                              s_user,
    input  wire                              s_mark,
    // Configuration
    input  wire                              cfg_enable,
    input  wire [                      31:0] cfg_src_ip,
    input  wire [                      15:0] cfg_udp_port,
    // Registered beat (R1)
    output wire                              m_beat_valid,
    output wire [                DATA_W-1:0] m_beat_data,
    output wire [              DATA_W/8-1:0] m_beat_keep,
    output wire                              m_beat_last,
    output wire                              m_beat_sof,
    output wire [   16-$clog2(DATA_W/8)-1:0] m_beat_idx,
    // Buffer decision inputs
    output wire                              m_dec_valid,
    output wire                              m_dec_early_ok,
    output wire                              m_dec_rsp,
    output wire [                 RES_W-1:0] m_dec_reserve,
    output wire [                 RES_W-1:0] m_dec_nout,
    output wire                              m_dec_vlan,
    // IPv4 header checksum
    output wire                              m_ipc_valid,
    output wire                              m_ipc_ok,
    output wire [                      15:0] m_ipc_pseudo,
    // Header record
    output wire                              m_hrec_valid,
    output wire [`OMR_RXH_FIXED_W+QPN_W-1:0] m_hrec_data,
    // Frame record
    output wire                              m_info_valid,
    output wire [                      15:0] m_info_frame_len,
    output wire [                      15:0] m_info_frame_claim,
    output wire                              m_info_vlan,
    output wire                              m_info_enabled,
    output wire                              m_info_mac_err,
    output wire                              m_info_no_crc,
    output wire                              m_info_eth_ok,
    output wire                              m_info_ip_ok,
    output wire                              m_info_udp_ip_ok,
    output wire                              m_info_plen_ok,
    output wire                              m_info_udp_port_ok,
    output wire                              m_info_udp_csum_zero,
    output wire                              m_info_opcode_ok,
    output wire                              m_info_qpn_ok,
    output wire [                      23:0] m_info_qpn_field
);

    localparam integer BYTES = DATA_W / 8;
    localparam integer BW = $clog2(BYTES);
    localparam integer IDX_W = 16 - BW;
    localparam integer HDR_W = `OMR_RXH_FIXED_W + QPN_W;
    localparam integer VLAN_B = `OMR_VLAN_TAG_BYTES;
    // Beats holding the largest header (78 bytes with a tag) and the header register width
    localparam integer HBEATS = (`OMR_HDR_BYTES_VLAN + BYTES - 1) / BYTES;
    localparam integer HCAP_W = HBEATS * DATA_W;
    // Beat holding the last byte the buffer decision needs (the opcode, tagged frame)
    localparam integer DEC_BEAT = (`OMR_RXF_BTH + VLAN_B) / BYTES;
    // CRC region start (transport header): beat and byte offset, untagged and tagged
    localparam integer CRC_B0 = `OMR_RXF_BTH / BYTES;
    localparam integer CRC_S0 = `OMR_RXF_BTH % BYTES;
    localparam integer CRC_S1 = (`OMR_RXF_BTH + VLAN_B) % BYTES;
    // Payload start beat: the first beat written into the buffer
    localparam integer PB = `OMR_RXF_PAYLOAD / BYTES;
    // Transport overhead inside the UDP datagram: UDP header, transport header, CRC trailer
    localparam integer UDP_OVH = `OMR_UDP_HDR_BYTES + `OMR_BTH_BYTES + `OMR_CRC_BYTES;
    localparam integer IP_MIN = `OMR_IPV4_HDR_BYTES + UDP_OVH;
    localparam integer UDP_MAX_I = MAX_MTU + UDP_OVH;
    localparam integer HBEATS_LAST_I = HBEATS - 1;
    localparam [15:0] UDP_MAX = UDP_MAX_I[15:0];
    localparam [15:0] UDP_OVH16 = UDP_OVH[15:0];
    localparam [15:0] IP_MIN16 = IP_MIN[15:0];
    localparam integer ROUND_UP_I = BYTES - 1;
    localparam integer PB_LESS1_I = PB - 1;
    localparam [15:0] ROUND_UP16 = ROUND_UP_I[15:0];
    localparam [15:0] PB_LESS1 = PB_LESS1_I[15:0];
    localparam [IDX_W-1:0] HBEATS_LAST = HBEATS_LAST_I[IDX_W-1:0];
    localparam [IDX_W-1:0] DEC_IDX = DEC_BEAT[IDX_W-1:0];
    localparam [IDX_W-1:0] CRC_B0_IDX = CRC_B0[IDX_W-1:0];
    localparam [IDX_W-1:0] IDX_MAX = {IDX_W{1'b1}};
    localparam [23:0] NUM_QP24 = NUM_QP[23:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rx_parse_data_w u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 24) || (NUM_QP < 2) || (NUM_QP > (1 << QPN_W))) begin : g_bad_qp
            omr_param_error_rx_parse_num_qp u_error ();
        end
        if ((MAX_MTU < 256) || (MAX_MTU > 4096) || ((MAX_MTU & (MAX_MTU - 1)) != 0))
        begin : g_bad_mtu
            omr_param_error_rx_parse_max_mtu u_error ();
        end
        if (((`OMR_RXF_BTH + VLAN_B) / BYTES != CRC_B0) ||
            ((`OMR_RXF_PAYLOAD + VLAN_B) / BYTES != PB)) begin : g_bad_layout
            omr_param_error_rx_parse_layout u_error ();
        end
        if (((`OMR_HDR_BYTES_VLAN + MAX_MTU + `OMR_CRC_BYTES) / BYTES) >= (1 << RES_W))
        begin : g_bad_res_w
            omr_param_error_rx_parse_res_w u_error ();
        end
    endgenerate

    // Big-endian field from wire-order bytes
    function [15:0] be16;
        input [15:0] x;
        begin
            be16 = {x[7:0], x[15:8]};
        end
    endfunction

    function [23:0] be24;
        input [23:0] x;
        begin
            be24 = {x[7:0], x[15:8], x[23:16]};
        end
    endfunction

    function [31:0] be32;
        input [31:0] x;
        begin
            be32 = {be16(x[15:0]), be16(x[31:16])};
        end
    endfunction

    function [47:0] be48;
        input [47:0] x;
        begin
            be48 = {be24(x[23:0]), be24(x[47:24])};
        end
    endfunction

    function [63:0] be64;
        input [63:0] x;
        begin
            be64 = {be32(x[31:0]), be32(x[63:32])};
        end
    endfunction

    // Valid transport opcodes (Transport, Opcodes)
    function opcode_valid;
        input [7:0] op;
        begin
            opcode_valid = (op <= `OMR_OP_WRITE_ONLY_IMM) ||
                ((op >= `OMR_OP_SEND_FIRST) && (op <= `OMR_OP_SEND_ONLY_IMM)) ||
                ((op >= `OMR_OP_READ_REQ) && (op <= `OMR_OP_READ_RESP_ONLY)) ||
                (op == `OMR_OP_ACK);
        end
    endfunction

    // Opcodes dispatched to the response queue: Read responses and ACK/NAK
    function opcode_is_rsp;
        input [7:0] op;
        begin
            opcode_is_rsp = ((op >= `OMR_OP_READ_RESP_FIRST) && (op <= `OMR_OP_READ_RESP_ONLY)) ||
                (op == `OMR_OP_ACK);
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Input: abort injection, frame tracking and beat index
    // ---------------------------------------------------------------------------------------------
    reg                  in_frame_reg;
    reg                  in_frame_next;
    reg     [ IDX_W-1:0] next_idx_reg;
    reg     [ IDX_W-1:0] next_idx_next;

    reg                  fresh_reg;  // no word taken since the core-side reset
    // A reset marker closes an open frame (no data, error flag). Between frames it is dropped,
    // unless it reports a frame cut by the reset (tkeep bit 0) that this side never saw: it is
    // then a one-byte frame with the error flag, dropped as MAC_ERR. The first word after a
    // core-side reset is never such a frame: the loss came before the reset (and after a
    // power-up the MAC side's report is undefined).
    wire                 mark_cut = s_keep[0] && !fresh_reg;
    wire                 in_valid = s_valid && (!s_mark || in_frame_reg || mark_cut);
    wire                 in_last = s_mark || s_last;
    wire                 in_user = s_mark || s_user;
    wire    [ BYTES-1:0] in_keep = (s_mark && in_frame_reg) ? {BYTES{1'b0}} : s_keep;
    reg     [DATA_W-1:0] in_keep_mask;

    integer              kb;

    always @* begin
        for (kb = 0; kb < BYTES; kb = kb + 1) begin
            in_keep_mask[8*kb+:8] = {8{in_keep[kb]}};
        end
    end
    wire             in_sof = !in_frame_reg;
    wire [IDX_W-1:0] in_idx = in_sof ? {IDX_W{1'b0}} : next_idx_reg;

    always @* begin
        in_frame_next = in_frame_reg;
        next_idx_next = next_idx_reg;
        if (in_valid) begin
            in_frame_next = !in_last;
            if (in_last) begin
                next_idx_next = {IDX_W{1'b0}};
            end else if (in_idx != IDX_MAX) begin
                next_idx_next = in_idx + 1'b1;
            end else begin
                next_idx_next = in_idx;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            in_frame_reg <= 1'b0;
            next_idx_reg <= {IDX_W{1'b0}};
            fresh_reg    <= 1'b1;
        end else begin
            in_frame_reg <= in_frame_next;
            next_idx_reg <= next_idx_next;
            if (s_valid) begin
                fresh_reg <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage R1: registered beat
    // ---------------------------------------------------------------------------------------------
    reg              r1_valid_reg;
    reg [DATA_W-1:0] r1_data_reg;
    reg [ BYTES-1:0] r1_keep_reg;
    reg              r1_last_reg;
    reg              r1_user_reg;
    reg              r1_sof_reg;
    reg [ IDX_W-1:0] r1_idx_reg;

    always @(posedge clk) begin
        if (rst) begin
            r1_valid_reg <= 1'b0;
        end else begin
            r1_valid_reg <= in_valid;
        end
    end

    always @(posedge clk) begin
        if (in_valid) begin
            r1_data_reg <= s_data & in_keep_mask;
            r1_keep_reg <= in_keep;
            r1_last_reg <= in_last;
            r1_user_reg <= in_user;
            r1_sof_reg  <= in_sof;
            r1_idx_reg  <= in_idx;
        end
    end

    assign m_beat_valid = r1_valid_reg;
    assign m_beat_data  = r1_data_reg;
    assign m_beat_keep  = r1_keep_reg;
    assign m_beat_last  = r1_last_reg;
    assign m_beat_sof   = r1_sof_reg;
    assign m_beat_idx   = r1_idx_reg;

    // ---------------------------------------------------------------------------------------------
    // Per-frame state accumulated over the R1 beats
    // ---------------------------------------------------------------------------------------------
    reg  frame_vlan_reg;
    reg  frame_user_reg;
    reg  frame_en_reg;

    wire r1_tagged = (be16(r1_data_reg[8*`OMR_RXF_ETHERTYPE+:16]) == `OMR_ETHERTYPE_VLAN);
    wire vlan_cur = r1_sof_reg ? r1_tagged : frame_vlan_reg;
    wire user_cur = r1_user_reg || (!r1_sof_reg && frame_user_reg);
    wire en_cur = r1_sof_reg ? cfg_enable : frame_en_reg;

    always @(posedge clk) begin
        if (r1_valid_reg) begin
            frame_vlan_reg <= vlan_cur;
            frame_user_reg <= user_cur;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            frame_en_reg <= 1'b0;
        end else if (r1_valid_reg) begin
            frame_en_reg <= en_cur;
        end
    end

    // Bytes in the beat: keep is a run of ones from byte 0
    wire [BYTES-1:0] unused_keep_onehot;
    wire             keep_any;
    wire [   BW-1:0] keep_top;

    omr_prio_enc #(
        .N        (BYTES),
        .MSB_FIRST(1)
    ) u_keep_top (
        .in        (r1_keep_reg),
        .out_valid (keep_any),
        .out_idx   (keep_top),
        .out_onehot(unused_keep_onehot)
    );

    wire [BW:0] beat_bytes = keep_any ? ({1'b0, keep_top} + 1'b1) : {(BW + 1) {1'b0}};
    wire [16:0] frame_len_wide = {1'b0, r1_idx_reg, {BW{1'b0}}} + {{(16 - BW) {1'b0}}, beat_bytes};
    wire [15:0] frame_len_cur = frame_len_wide[16] ? 16'hFFFF : frame_len_wide[15:0];

    // The CRC region starts at byte CRC_S of beat CRC_B0; no CRC message exists when the frame
    // ends before the region's first byte
    wire        crc_start_byte = vlan_cur ? r1_keep_reg[CRC_S1] : r1_keep_reg[CRC_S0];
    wire        r1_below_crc;
    wire        r1_below_dec;
    wire        no_crc_cur = r1_below_crc || ((r1_idx_reg == CRC_B0_IDX) && !crc_start_byte);

    // Index below a beat number that may be 0 (then never)
    generate
        if (CRC_B0 == 0) begin : g_crc_b0_zero
            assign r1_below_crc = 1'b0;
        end else begin : g_crc_b0
            assign r1_below_crc = (r1_idx_reg < CRC_B0_IDX);
        end
        if (DEC_BEAT == 0) begin : g_dec_zero
            assign r1_below_dec = 1'b0;
        end else begin : g_dec
            assign r1_below_dec = (r1_idx_reg < DEC_IDX);
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Header register: the first HBEATS beats of the frame
    // ---------------------------------------------------------------------------------------------
    wire [HCAP_W-1:0] hdr;

    genvar gb;
    generate
        for (gb = 0; gb < HBEATS; gb = gb + 1) begin : g_hcap
            reg [DATA_W-1:0] slice_reg;

            // Later beats are cleared at the first beat, so a short frame leaves no bytes of
            // the previous frame in the register
            always @(posedge clk) begin
                if (r1_valid_reg && (r1_idx_reg == gb)) begin
                    slice_reg <= r1_data_reg;
                end else if (r1_valid_reg && r1_sof_reg) begin
                    slice_reg <= {DATA_W{1'b0}};
                end
            end

            assign hdr[gb*DATA_W+:DATA_W] = slice_reg;
        end
    endgenerate

    // Stage events of the R1 beat
    wire r1_hdr_done = r1_valid_reg && ((r1_idx_reg == HBEATS_LAST) ||
                                        (r1_last_reg && (r1_idx_reg < HBEATS_LAST)));
    wire r1_dec = r1_valid_reg && ((r1_idx_reg == DEC_IDX) || (r1_last_reg && r1_below_dec));
    wire r1_eof = r1_valid_reg && r1_last_reg;

    // ---------------------------------------------------------------------------------------------
    // Header fields, read from the header register (shared by stages X and D1)
    // With an 802.1Q tag everything after the tag moves 4 bytes: hn is the header with the tag
    // removed, so every field below byte 12 of hn and from byte 12 on has one offset.
    // ---------------------------------------------------------------------------------------------
    wire f_vlan = (be16(hdr[8*`OMR_RXF_ETHERTYPE+:16]) == `OMR_ETHERTYPE_VLAN);
    wire [HCAP_W-1:0] hn = f_vlan ? (hdr >> (8 * VLAN_B)) : hdr;

    wire f_eth_ok = (be16(hn[8*`OMR_RXF_ETHERTYPE+:16]) == `OMR_ETHERTYPE_IPV4);
    wire f_verihl_ok = (hn[8*`OMR_RXF_IP+:8] == 8'h45);
    // No fragment: MF flag (bit 13) clear and fragment offset (bits 12:0) zero
    wire f_frag_ok = (be16(hn[8*`OMR_RXF_IP_FRAG+:16]) & 16'h3FFF) == 16'h0000;
    wire f_proto_ok = (hn[8*`OMR_RXF_IP_PROTO+:8] == `OMR_IP_PROTO_UDP);
    wire f_dip_ok = (be32(hn[8*`OMR_RXF_IP_DIP+:32]) == cfg_src_ip);
    wire f_ip_ok = f_verihl_ok && f_frag_ok && f_proto_ok && f_dip_ok;
    wire [15:0] f_ip_len = be16(hn[8*`OMR_RXF_IP_LEN+:16]);
    wire [15:0] f_udp_len = be16(hn[8*`OMR_RXF_UDP_LEN+:16]);
    wire f_udp_port_ok = (be16(hn[8*`OMR_RXF_UDP_DPORT+:16]) == cfg_udp_port);
    wire f_udp_csum_zero = (hn[8*`OMR_RXF_UDP_CSUM+:16] == 16'h0000);
    wire [16:0] f_udp_plus_ip = {1'b0, f_udp_len} + `OMR_IPV4_HDR_BYTES;
    wire f_udp_ip_ok = (f_udp_plus_ip == {1'b0, f_ip_len}) && (f_ip_len >= IP_MIN16);
    wire f_plen_ok = (f_udp_len <= UDP_MAX);
    wire [15:0] f_plen_wide = f_udp_len - UDP_OVH16;
    wire [15:0] f_frame_claim = f_ip_len + (f_vlan ? 16'd18 : 16'd14);

    localparam integer BTH = `OMR_RXF_BTH;
    wire [      7:0] f_opcode = hn[8*(BTH+`OMR_BTH_OFF_OPCODE)+:8];
    wire [     23:0] f_psn = be24(hn[8*(BTH+`OMR_BTH_OFF_PSN)+:24]);
    wire [      7:0] f_flags = hn[8*(BTH+`OMR_BTH_OFF_FLAGS)+:8];
    wire [     23:0] f_dqpn = be24(hn[8*(BTH+`OMR_BTH_OFF_DQPN)+:24]);
    wire [      7:0] f_synd = hn[8*(BTH+`OMR_BTH_OFF_SYND)+:8];
    wire [     23:0] f_msn = be24(hn[8*(BTH+`OMR_BTH_OFF_MSN)+:24]);
    wire [     63:0] f_raddr = be64(hn[8*(BTH+`OMR_BTH_OFF_RADDR)+:64]);
    wire [     31:0] f_key = be32(hn[8*(BTH+`OMR_BTH_OFF_KEY)+:32]);
    wire [     31:0] f_msg_len = be32(hn[8*(BTH+`OMR_BTH_OFF_LEN)+:32]);
    wire [     31:0] f_imm = be32(hn[8*(BTH+`OMR_BTH_OFF_IMM)+:32]);
    wire [     47:0] f_smac = be48(hdr[8*`OMR_RXF_SMAC+:48]);
    wire [     31:0] f_sip = be32(hn[8*`OMR_RXF_IP_SIP+:32]);
    wire [     15:0] f_sport = be16(hn[8*`OMR_RXF_UDP_SPORT+:16]);
    wire [     15:0] f_tci = f_vlan ? be16(hdr[8*`OMR_RXF_VLAN_TCI+:16]) : 16'h0000;
    wire             f_opcode_ok = opcode_valid(f_opcode);
    wire             f_qpn_ok = (NUM_QP > 24'hFFFFFF) || (f_dqpn < NUM_QP24);

    wire [HDR_W-1:0] f_record;

    assign f_record[`OMR_RXH_OPCODE_LSB+:8]    = f_opcode;
    assign f_record[`OMR_RXH_PSN_LSB+:24]      = f_psn;
    assign f_record[`OMR_RXH_ACKREQ_LSB]       = f_flags[`OMR_BTH_FLAG_ACKREQ];
    assign f_record[`OMR_RXH_SOLICITED_LSB]    = f_flags[`OMR_BTH_FLAG_SOLICITED];
    assign f_record[`OMR_RXH_SYND_LSB+:8]      = f_synd;
    assign f_record[`OMR_RXH_MSN_LSB+:24]      = f_msn;
    assign f_record[`OMR_RXH_RADDR_LSB+:64]    = f_raddr;
    assign f_record[`OMR_RXH_KEY_LSB+:32]      = f_key;
    assign f_record[`OMR_RXH_MSG_LEN_LSB+:32]  = f_msg_len;
    assign f_record[`OMR_RXH_IMM_LSB+:32]      = f_imm;
    assign f_record[`OMR_RXH_PLEN_LSB+:13]     = f_plen_wide[12:0];
    assign f_record[`OMR_RXH_SMAC_LSB+:48]     = f_smac;
    assign f_record[`OMR_RXH_SIP_LSB+:32]      = f_sip;
    assign f_record[`OMR_RXH_SPORT_LSB+:16]    = f_sport;
    assign f_record[`OMR_RXH_VLAN_EN_LSB]      = f_vlan;
    assign f_record[`OMR_RXH_VLAN_TCI_LSB+:16] = f_tci;
    assign f_record[`OMR_RXH_QPN_LSB+:QPN_W]   = f_dqpn[QPN_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Stage D1: buffer decision inputs, one cycle after the decision beat is in the header register
    // ---------------------------------------------------------------------------------------------
    reg d_go_reg;
    reg d_end_reg;
    reg d_en_reg;

    always @(posedge clk) begin
        if (rst) begin
            d_go_reg <= 1'b0;
        end else begin
            d_go_reg <= r1_dec;
        end
    end

    always @(posedge clk) begin
        if (r1_dec) begin
            d_end_reg <= r1_last_reg;
            d_en_reg  <= en_cur;
        end
    end

    // Entries to reserve: beats PB to the frame's last beat, from the header's lengths (none when
    // the payload is empty); output beats of the packed payload: ceil(payload / BYTES).
    wire [15:0] d_last_beat = (f_ip_len + (f_vlan ? 16'd17 : 16'd13)) >> BW;
    wire [15:0] d_reserve_wide = d_last_beat - PB_LESS1;
    wire [15:0] d_nout_wide = (f_plen_wide + ROUND_UP16) >> BW;
    wire d_plen_zero = (f_ip_len == IP_MIN16);
    wire        d_early_ok = d_en_reg && !d_end_reg && f_eth_ok && f_ip_ok && f_udp_port_ok &&
                             f_opcode_ok && f_udp_ip_ok && f_plen_ok;

    reg dec_valid_reg;
    reg dec_early_ok_reg;
    reg dec_rsp_reg;
    reg [RES_W-1:0] dec_reserve_reg;
    reg [RES_W-1:0] dec_nout_reg;
    reg dec_vlan_reg;

    always @(posedge clk) begin
        if (rst) begin
            dec_valid_reg <= 1'b0;
        end else begin
            dec_valid_reg <= d_go_reg;
        end
    end

    always @(posedge clk) begin
        if (d_go_reg) begin
            dec_early_ok_reg <= d_early_ok;
            dec_rsp_reg      <= opcode_is_rsp(f_opcode);
            dec_reserve_reg  <= d_plen_zero ? {RES_W{1'b0}} : d_reserve_wide[RES_W-1:0];
            dec_nout_reg     <= d_nout_wide[RES_W-1:0];
            dec_vlan_reg     <= f_vlan;
        end
    end

    assign m_dec_valid    = dec_valid_reg;
    assign m_dec_early_ok = dec_early_ok_reg;
    assign m_dec_rsp      = dec_rsp_reg;
    assign m_dec_reserve  = dec_reserve_reg;
    assign m_dec_nout     = dec_nout_reg;
    assign m_dec_vlan     = dec_vlan_reg;

    // ---------------------------------------------------------------------------------------------
    // Stage X: header record, one cycle after the header is complete. It stays valid until the
    // next frame's stage X, which is no earlier than two cycles after this frame's last R1 beat.
    // ---------------------------------------------------------------------------------------------
    reg             x_go_reg;
    reg             x_dec_before_reg;  // the decision beat came before the header-done beat
    reg             x1_valid_reg;
    reg [HDR_W-1:0] frec_hdr_reg;
    reg [     15:0] frec_claim_reg;
    reg             frec_vlan_reg;
    reg             frec_eth_ok_reg;
    reg             frec_ip_ok_reg;
    reg             frec_udp_ip_ok_reg;
    reg             frec_plen_ok_reg;
    reg             frec_udp_port_ok_reg;
    reg             frec_udp_csum_zero_reg;
    reg             frec_opcode_ok_reg;
    reg             frec_qpn_ok_reg;
    reg [     23:0] frec_qpn_field_reg;

    always @(posedge clk) begin
        if (rst) begin
            x_go_reg     <= 1'b0;
            x1_valid_reg <= 1'b0;
        end else begin
            x_go_reg     <= r1_hdr_done;
            x1_valid_reg <= x_go_reg && x_dec_before_reg;
        end
    end

    always @(posedge clk) begin
        if (r1_hdr_done) begin
            x_dec_before_reg <= !r1_dec;
        end
    end

    assign m_hrec_valid = x1_valid_reg;
    assign m_hrec_data  = frec_hdr_reg;

    always @(posedge clk) begin
        if (x_go_reg) begin
            frec_hdr_reg           <= f_record;
            frec_claim_reg         <= f_frame_claim;
            frec_vlan_reg          <= f_vlan;
            frec_eth_ok_reg        <= f_eth_ok;
            frec_ip_ok_reg         <= f_ip_ok;
            frec_udp_ip_ok_reg     <= f_udp_ip_ok;
            frec_plen_ok_reg       <= f_plen_ok;
            frec_udp_port_ok_reg   <= f_udp_port_ok;
            frec_udp_csum_zero_reg <= f_udp_csum_zero;
            frec_opcode_ok_reg     <= f_opcode_ok;
            frec_qpn_ok_reg        <= f_qpn_ok;
            frec_qpn_field_reg     <= f_dqpn;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // IPv4 header checksum (three stages from stage X) and the UDP pseudo-header term
    // ---------------------------------------------------------------------------------------------
    wire [15:0] ipw[0:9];

    genvar gw;
    generate
        for (gw = 0; gw < 10; gw = gw + 1) begin : g_ipw
            assign ipw[gw] = be16(hn[8*(`OMR_RXF_IP+2*gw)+:16]);
        end
    endgenerate

    reg        ipc1_valid_reg;
    reg [17:0] ipc1_s0_reg;
    reg [17:0] ipc1_s1_reg;
    reg [16:0] ipc1_s2_reg;
    reg [16:0] ipc1_pseudo_reg;
    reg        ipc2_valid_reg;
    reg [19:0] ipc2_sum_reg;
    reg [15:0] ipc2_pseudo_reg;
    reg        ipc3_valid_reg;
    reg        ipc3_ok_reg;
    reg [15:0] ipc3_pseudo_reg;

    always @(posedge clk) begin
        if (rst) begin
            ipc1_valid_reg <= 1'b0;
            ipc2_valid_reg <= 1'b0;
            ipc3_valid_reg <= 1'b0;
        end else begin
            ipc1_valid_reg <= x_go_reg;
            ipc2_valid_reg <= ipc1_valid_reg;
            ipc3_valid_reg <= ipc2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (x_go_reg) begin
            ipc1_s0_reg <= ({2'b0, ipw[0]} + {2'b0, ipw[1]}) + ({2'b0, ipw[2]} + {2'b0, ipw[3]});
            ipc1_s1_reg <= ({2'b0, ipw[4]} + {2'b0, ipw[5]}) + ({2'b0, ipw[6]} + {2'b0, ipw[7]});
            ipc1_s2_reg <= {1'b0, ipw[8]} + {1'b0, ipw[9]};
            ipc1_pseudo_reg <= {1'b0, f_udp_len} + {9'd0, `OMR_IP_PROTO_UDP};
        end
    end

    always @(posedge clk) begin
        if (ipc1_valid_reg) begin
            ipc2_sum_reg    <= {2'b0, ipc1_s0_reg} + {2'b0, ipc1_s1_reg} + {3'b0, ipc1_s2_reg};
            ipc2_pseudo_reg <= ipc1_pseudo_reg[15:0] + {15'd0, ipc1_pseudo_reg[16]};
        end
    end

    wire [16:0] ipc_fold1 = {1'b0, ipc2_sum_reg[15:0]} + {13'd0, ipc2_sum_reg[19:16]};
    wire [15:0] ipc_fold2 = ipc_fold1[15:0] + {15'd0, ipc_fold1[16]};

    always @(posedge clk) begin
        if (ipc2_valid_reg) begin
            ipc3_ok_reg     <= (ipc_fold2 == 16'hFFFF);
            ipc3_pseudo_reg <= ipc2_pseudo_reg;
        end
    end

    assign m_ipc_valid  = ipc3_valid_reg;
    assign m_ipc_ok     = ipc3_ok_reg;
    assign m_ipc_pseudo = ipc3_pseudo_reg;

    // ---------------------------------------------------------------------------------------------
    // Frame end: two register stages after the R1 last beat, then the frame record is output
    // ---------------------------------------------------------------------------------------------
    reg        eof1_valid_reg;
    reg [15:0] eof1_len_reg;
    reg        eof1_user_reg;
    reg        eof1_no_crc_reg;
    reg        eof1_en_reg;
    reg        eof2_valid_reg;
    reg [15:0] eof2_len_reg;
    reg        eof2_user_reg;
    reg        eof2_no_crc_reg;
    reg        eof2_en_reg;

    always @(posedge clk) begin
        if (rst) begin
            eof1_valid_reg <= 1'b0;
            eof2_valid_reg <= 1'b0;
        end else begin
            eof1_valid_reg <= r1_eof;
            eof2_valid_reg <= eof1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (r1_eof) begin
            eof1_len_reg    <= frame_len_cur;
            eof1_user_reg   <= user_cur;
            eof1_no_crc_reg <= no_crc_cur;
            eof1_en_reg     <= en_cur;
        end
    end

    always @(posedge clk) begin
        if (eof1_valid_reg) begin
            eof2_len_reg    <= eof1_len_reg;
            eof2_user_reg   <= eof1_user_reg;
            eof2_no_crc_reg <= eof1_no_crc_reg;
            eof2_en_reg     <= eof1_en_reg;
        end
    end

    assign m_info_valid         = eof2_valid_reg;
    assign m_info_frame_len     = eof2_len_reg;
    assign m_info_frame_claim   = frec_claim_reg;
    assign m_info_vlan          = frec_vlan_reg;
    assign m_info_enabled       = eof2_en_reg;
    assign m_info_mac_err       = eof2_user_reg;
    assign m_info_no_crc        = eof2_no_crc_reg;
    assign m_info_eth_ok        = frec_eth_ok_reg;
    assign m_info_ip_ok         = frec_ip_ok_reg;
    assign m_info_udp_ip_ok     = frec_udp_ip_ok_reg;
    assign m_info_plen_ok       = frec_plen_ok_reg;
    assign m_info_udp_port_ok   = frec_udp_port_ok_reg;
    assign m_info_udp_csum_zero = frec_udp_csum_zero_reg;
    assign m_info_opcode_ok     = frec_opcode_ok_reg;
    assign m_info_qpn_ok        = frec_qpn_ok_reg;
    assign m_info_qpn_field     = frec_qpn_field_reg;

    // Bytes of the tag-removed header view outside the fields, and the reserved flag bits
    wire unused_fields = &{1'b0, hn[8*`OMR_RXF_ETHERTYPE-1:0], hn[HCAP_W-1:8*`OMR_RXF_PAYLOAD],
                           f_flags[5:0], d_reserve_wide[15:RES_W], d_nout_wide[15:RES_W],
                           f_plen_wide[15:13]};

endmodule

`default_nettype wire
