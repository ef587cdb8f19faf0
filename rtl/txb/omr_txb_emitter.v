// omr_txb_emitter: sends whole frames (store and forward: a frame is taken only once its message
// is complete in the packet buffer and its checksums are known). At a frame boundary it takes the
// next frame from omr_txb_frame_queues (ACK > read response > request), with no idle cycle
// between frames. Frame beat b is the OR of three parts, each zero outside its bytes: the
// Ethernet/IPv4/UDP header image (42 or 46 bytes, built at load), the message (transport header
// and payload, read from the buffer or, for an ACK, rebuilt from its record) rotated up by the
// header length mod DATA_W/8 and merged with the previous message beat, and the CRC trailer
// (least significant byte first) placed at its frame offset. tkeep is all ones except on the last
// beat. A frame whose gather had a DMA error, or that a QP notice ended, is dropped (its lines
// are freed, nothing is sent); a request or read-response frame taken but whose first beat has
// not been issued is dropped likewise when a notice served names its QPN (s_frame_qpn copy).
// Pipeline: E0 issues a beat (buffer read, header/CRC overlay) when the output FIFO has a credit;
// E1 merges into the output FIFO (omr_fifo_sync, OUT_DEPTH flops) that feeds the MAC-side FIFO.
// Within a frame nothing but output space stops E0, so a started frame never starves the MAC.
// Latency: frame taken to its first beat in the output FIFO 2 cycles.
`default_nettype none
`include "omr_defs.vh"

module omr_txb_emitter #(
    parameter integer DATA_W      = 512,
    parameter integer QPN_W       = 14,
    parameter integer LINE_W      = 9,
    parameter integer NMSG_W      = 7,
    parameter integer NB_W        = 7,
    parameter integer TOTAL_LINES = 512,
    parameter integer REQ_LINES   = 384
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Configuration
    input  wire [      `OMR_MAC_W-1:0] cfg_src_mac,
    input  wire [       `OMR_IP_W-1:0] cfg_src_ip,
    input  wire [ `OMR_UDP_PORT_W-1:0] cfg_udp_port,
    // QP notice served (omr_qp_notice)
    input  wire                        s_end_valid,
    input  wire [           QPN_W-1:0] s_end_qpn,
    // Next frame
    input  wire                        s_frame_valid,
    output wire                        s_frame_ready,
    input  wire                        s_frame_ack,
    input  wire                        s_frame_rsp,
    input  wire [      `OMR_MAC_W-1:0] s_frame_dmac,
    input  wire [       `OMR_IP_W-1:0] s_frame_dip,
    input  wire                        s_frame_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_frame_vlan_tci,
    input  wire [                 5:0] s_frame_dscp,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_frame_sport,
    input  wire [                15:0] s_frame_ip_len,
    input  wire [                15:0] s_frame_udp_len,
    input  wire [                15:0] s_frame_ip_csum,
    input  wire [                12:0] s_frame_frame_len,
    input  wire [            NB_W-1:0] s_frame_nbeats,
    input  wire [                12:0] s_frame_crc_off,
    input  wire [          LINE_W-1:0] s_frame_line,
    input  wire [          NMSG_W-1:0] s_frame_nmsg,
    input  wire [                15:0] s_frame_udp_csum,
    input  wire [                31:0] s_frame_crc,
    input  wire                        s_frame_err,
    input  wire [      `OMR_PSN_W-1:0] s_frame_psn,
    input  wire [      `OMR_MSN_W-1:0] s_frame_msn,
    input  wire [     `OMR_SYND_W-1:0] s_frame_synd,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_frame_rqpn,
    input  wire [           QPN_W-1:0] s_frame_qpn,
    // Packet-buffer read port and line release
    output wire                        m_buf_rd_en,
    output wire [          LINE_W-1:0] m_buf_rd_addr,
    input  wire [          DATA_W-1:0] m_buf_rd_data,
    output wire                        m_free_valid,
    output wire                        m_free_rsp,
    output wire [          NMSG_W-1:0] m_free_lines,
    // Frame beats (core clock) towards the MAC-side FIFO
    output wire                        m_tx_valid,
    input  wire                        m_tx_ready,
    output wire [          DATA_W-1:0] m_tx_data,
    output wire [        DATA_W/8-1:0] m_tx_keep,
    output wire                        m_tx_last,
    // Events: frame started (request, ACK, read response), frame dropped, beat, output stall
    output wire                        evt_req_frame,
    output wire                        evt_ack_frame,
    output wire                        evt_rsp_frame,
    output wire                        evt_drop,
    output wire                        evt_beat,
    output wire                        evt_out_stall
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer BTH_B = `OMR_BTH_BYTES;
    localparam integer HDR_B0 = `OMR_HDR_BYTES_NOVLAN - `OMR_BTH_BYTES;  // 42
    localparam integer HDR_B1 = `OMR_HDR_BYTES_VLAN - `OMR_BTH_BYTES;  // 46
    localparam integer Q0_I = HDR_B0 / BB;  // beat of the first message byte
    localparam integer Q1_I = HDR_B1 / BB;
    localparam integer R0 = HDR_B0 % BB;  // lane of the first message byte
    localparam integer R1 = HDR_B1 % BB;
    localparam integer HB = (HDR_B1 + BB - 1) / BB;  // beats holding header bytes
    localparam integer BTH_BEATS = (BTH_B + BB - 1) / BB;
    localparam integer OUT_DEPTH = 4;
    localparam integer OUT_W = DATA_W + BB + 1;
    localparam integer ECNT_W = $clog2(OUT_DEPTH + 1);
    localparam [ECNT_W-1:0] ECNT_FULL = OUT_DEPTH[ECNT_W-1:0];
    localparam [NB_W-1:0] Q0 = Q0_I[NB_W-1:0];
    localparam [NB_W-1:0] Q1 = Q1_I[NB_W-1:0];
    localparam [NMSG_W-1:0] ACK_NMSG = BTH_BEATS[NMSG_W-1:0];
    localparam [LINE_W-1:0] REQ_FIRST = {LINE_W{1'b0}};
    localparam integer REQ_LAST_I = REQ_LINES - 1;
    localparam integer RSP_LAST_I = TOTAL_LINES - 1;
    localparam [LINE_W-1:0] REQ_LAST = REQ_LAST_I[LINE_W-1:0];
    localparam [LINE_W-1:0] RSP_FIRST = REQ_LINES[LINE_W-1:0];
    localparam [LINE_W-1:0] RSP_LAST = RSP_LAST_I[LINE_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W & (DATA_W - 1)) != 0 || DATA_W < 128 || DATA_W > 1024) begin : g_bad_data_w
            omr_param_error_txb_emitter_data_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Frame context, loaded at a frame boundary
    // ---------------------------------------------------------------------------------------------
    reg               active_reg;
    reg               ack_reg;
    reg               rsp_reg;
    reg               vlan_reg;
    reg  [  NB_W-1:0] nbeats_m1_reg;
    reg  [   LBB-1:0] last_lbm1_reg;
    reg  [  12-LBB:0] crc_beat_reg;
    reg  [   LBB-1:0] crc_lane_reg;
    reg  [      31:0] crc_reg;
    reg  [  8*46-1:0] hdr_reg;
    reg  [      23:0] psn_reg;
    reg  [      23:0] msn_reg;
    reg  [       7:0] synd_reg;
    reg  [      23:0] rqpn_reg;
    reg  [LINE_W-1:0] line_reg;
    reg  [NMSG_W-1:0] nmsg_reg;
    reg  [NMSG_W-1:0] msg_cnt_reg;
    reg  [  NB_W-1:0] beat_reg;
    reg  [ECNT_W-1:0] ecnt_reg;
    reg  [ QPN_W-1:0] qpn_reg;

    // A request or read-response frame taken whose first beat has not been issued is ended by a
    // notice served now that names its QPN: no beat of it is issued, its lines are freed
    wire              end_match = s_end_valid && (qpn_reg == s_end_qpn);
    wire              cancel = active_reg && !ack_reg && (beat_reg == {NB_W{1'b0}}) && end_match;
    wire              issue = active_reg && (ecnt_reg != ECNT_FULL) && !cancel;
    wire              last_issue = issue && (beat_reg == nbeats_m1_reg);
    wire              boundary = !active_reg || last_issue;
    wire              load = s_frame_valid && s_frame_ready;
    wire              drop = load && s_frame_err;
    wire              start = load && !s_frame_err;

    // A dropped frame is taken only while idle, so its release never meets the release of the
    // frame that ends in the same cycle
    assign s_frame_ready = s_frame_err ? !active_reg : boundary;

    wire [8*46-1:0] hdr_img;

    omr_txb_eth_hdr_pack u_hdr (
        .dmac    (s_frame_dmac),
        .smac    (cfg_src_mac),
        .vlan_en (s_frame_vlan_en),
        .vlan_tci(s_frame_vlan_tci),
        .dscp    (s_frame_dscp),
        .ip_len  (s_frame_ip_len),
        .ip_csum (s_frame_ip_csum),
        .sip     (cfg_src_ip),
        .dip     (s_frame_dip),
        .sport   (s_frame_sport),
        .dport   (cfg_udp_port),
        .udp_len (s_frame_udp_len),
        .udp_csum(s_frame_udp_csum),
        .hdr     (hdr_img)
    );

    wire [12:0] frame_len_m1 = s_frame_frame_len - 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            active_reg <= 1'b0;
        end else if (start) begin
            active_reg <= 1'b1;
        end else if (last_issue || cancel) begin
            active_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (start) begin
            ack_reg       <= s_frame_ack;
            rsp_reg       <= s_frame_rsp;
            vlan_reg      <= s_frame_vlan_en;
            nbeats_m1_reg <= s_frame_nbeats - 1'b1;
            last_lbm1_reg <= frame_len_m1[LBB-1:0];
            crc_beat_reg  <= s_frame_crc_off[12:LBB];
            crc_lane_reg  <= s_frame_crc_off[LBB-1:0];
            crc_reg       <= s_frame_crc;
            hdr_reg       <= hdr_img;
            psn_reg       <= s_frame_psn;
            msn_reg       <= s_frame_msn;
            synd_reg      <= s_frame_synd;
            rqpn_reg      <= s_frame_rqpn;
            qpn_reg       <= s_frame_qpn;
            nmsg_reg      <= s_frame_ack ? ACK_NMSG : s_frame_nmsg;
        end
    end

    wire [12-LBB:0] frame_len_hi_unused = frame_len_m1[12:LBB];

    // ---------------------------------------------------------------------------------------------
    // E0: beat issue
    // ---------------------------------------------------------------------------------------------
    wire            has_msg;

    // Message beats start at beat Q0 (Q1 with the tag); with Q0 = Q1 = 0 from the first beat
    generate
        if (Q1_I == 0) begin : g_msg_from_first
            assign has_msg = (msg_cnt_reg != nmsg_reg);
        end else begin : g_msg_after_hdr
            wire [NB_W-1:0] q_beat = vlan_reg ? Q1 : Q0;
            assign has_msg = (beat_reg >= q_beat) && (msg_cnt_reg != nmsg_reg);
        end
    endgenerate
    wire buf_read = issue && has_msg && !ack_reg;
    wire [LINE_W-1:0] line_after = rsp_reg ?
        ((line_reg == RSP_LAST) ? RSP_FIRST : line_reg + 1'b1) :
        ((line_reg == REQ_LAST) ? REQ_FIRST : line_reg + 1'b1);

    assign m_buf_rd_en   = buf_read;
    assign m_buf_rd_addr = line_reg;

    always @(posedge clk) begin
        if (rst) begin
            beat_reg    <= {NB_W{1'b0}};
            msg_cnt_reg <= {NMSG_W{1'b0}};
        end else if (start) begin
            beat_reg    <= {NB_W{1'b0}};
            msg_cnt_reg <= {NMSG_W{1'b0}};
        end else if (issue) begin
            beat_reg <= beat_reg + 1'b1;
            if (has_msg) begin
                msg_cnt_reg <= msg_cnt_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            line_reg <= s_frame_line;
        end else if (buf_read) begin
            line_reg <= line_after;
        end
    end

    // Release the frame's lines after its last buffer read has been issued, or when it is
    // dropped or ended before its first beat (never two in one cycle: no frame is taken while
    // one is active, and an ended frame issues no beat)
    assign m_free_valid = (last_issue && !ack_reg) || drop || cancel;
    assign m_free_rsp   = drop ? s_frame_rsp : rsp_reg;
    assign m_free_lines = drop ? s_frame_nmsg : nmsg_reg;

    // ACK message: the transport header rebuilt from the record
    wire [8*BTH_B-1:0] ack_bth;

    omr_txb_bth_pack u_ack_bth (
        .opcode   (`OMR_OP_ACK),
        .psn      (psn_reg),
        .ack_req  (1'b0),
        .solicited(1'b0),
        .dqpn     (rqpn_reg),
        .synd     (synd_reg),
        .msn      (msn_reg),
        .raddr    (64'd0),
        .key      (32'd0),
        .msg_len  (32'd0),
        .imm      (32'd0),
        .bth      (ack_bth)
    );

    wire [BTH_BEATS*DATA_W-1:0] ack_msg = {{(BTH_BEATS * DATA_W - 8 * BTH_B) {1'b0}}, ack_bth};
    wire [          DATA_W-1:0] ack_beat;

    generate
        if (BTH_BEATS == 1) begin : g_ack_one
            assign ack_beat = ack_msg;
        end else begin : g_ack_many
            assign ack_beat = ack_msg[msg_cnt_reg[0]*DATA_W+:DATA_W];
        end
    endgenerate

    // Header overlay: header bytes of beat b (zero beyond the header)
    wire [HB*DATA_W-1:0] hdr_pad = {{(HB * DATA_W - 8 * 46) {1'b0}}, hdr_reg};
    wire [   DATA_W-1:0] hdr_part;

    generate
        if (HB == 1) begin : g_hdr_one
            assign hdr_part = (beat_reg == {NB_W{1'b0}}) ? hdr_pad : {DATA_W{1'b0}};
        end else begin : g_hdr_many
            localparam [NB_W-1:0] HB_V = HB[NB_W-1:0];
            assign hdr_part = (beat_reg < HB_V) ? hdr_pad[beat_reg*DATA_W+:DATA_W] : {DATA_W{1'b0}};
        end
    endgenerate

    // CRC overlay: the trailer at its lane, spilling into the next beat
    wire [2*DATA_W-1:0] crc_win = {{(2 * DATA_W - 32) {1'b0}}, crc_reg} << {crc_lane_reg, 3'b000};
    wire [NB_W-1:0] crc_beat = crc_beat_reg[NB_W-1:0];
    wire [DATA_W-1:0] crc_part = (beat_reg == crc_beat) ? crc_win[DATA_W-1:0] :
        ((beat_reg == crc_beat + 1'b1) ? crc_win[2*DATA_W-1:DATA_W] : {DATA_W{1'b0}});

    // ---------------------------------------------------------------------------------------------
    // E1: message rotation and merge into the output FIFO
    // ---------------------------------------------------------------------------------------------
    reg e1_valid_reg;
    reg e1_has_msg_reg;
    reg e1_ack_reg;
    reg e1_first_reg;
    reg e1_last_reg;
    reg e1_vlan_reg;
    reg [LBB-1:0] e1_lbm1_reg;
    reg [DATA_W-1:0] e1_ack_beat_reg;
    reg [DATA_W-1:0] e1_overlay_reg;
    reg [DATA_W-1:0] prev_reg;

    always @(posedge clk) begin
        if (rst) begin
            e1_valid_reg <= 1'b0;
        end else begin
            e1_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            e1_has_msg_reg  <= has_msg;
            e1_ack_reg      <= ack_reg;
            e1_first_reg    <= (beat_reg == {NB_W{1'b0}});
            e1_last_reg     <= (beat_reg == nbeats_m1_reg);
            e1_vlan_reg     <= vlan_reg;
            e1_lbm1_reg     <= last_lbm1_reg;
            e1_ack_beat_reg <= ack_beat;
            e1_overlay_reg  <= hdr_part | crc_part;
        end
    end

    wire [DATA_W-1:0] msg = !e1_has_msg_reg ? {DATA_W{1'b0}} :
        (e1_ack_reg ? e1_ack_beat_reg : m_buf_rd_data);
    wire [DATA_W-1:0] rot0;
    wire [DATA_W-1:0] rot1;

    generate
        if (R0 == 0) begin : g_rot0_none
            assign rot0 = msg;
        end else begin : g_rot0
            assign rot0 = {msg[DATA_W-8*R0-1:0], msg[DATA_W-1:DATA_W-8*R0]};
        end
        if (R1 == 0) begin : g_rot1_none
            assign rot1 = msg;
        end else begin : g_rot1
            assign rot1 = {msg[DATA_W-8*R1-1:0], msg[DATA_W-1:DATA_W-8*R1]};
        end
    endgenerate

    localparam [BB-1:0] LOW0 = ~({BB{1'b1}} << R0);
    localparam [BB-1:0] LOW1 = ~({BB{1'b1}} << R1);

    wire [DATA_W-1:0] rot = e1_vlan_reg ? rot1 : rot0;
    wire [    BB-1:0] low = e1_vlan_reg ? LOW1 : LOW0;
    wire [DATA_W-1:0] prev = e1_first_reg ? {DATA_W{1'b0}} : prev_reg;
    wire [DATA_W-1:0] out_data;
    wire [    BB-1:0] out_keep = e1_last_reg ? ({BB{1'b1}} >> (~e1_lbm1_reg)) : {BB{1'b1}};

    genvar k;
    generate
        for (k = 0; k < BB; k = k + 1) begin : g_lane
            assign out_data[8*k+:8] = (low[k] ? prev[8*k+:8] : rot[8*k+:8]) |
                e1_overlay_reg[8*k+:8];
        end
    endgenerate

    // The message bytes of this beat that belong to the next frame beat (lanes below R)
    always @(posedge clk) begin
        if (e1_valid_reg) begin
            prev_reg <= rot;
        end
    end

    wire [              OUT_W-1:0] fifo_out;
    wire                           fifo_ready_unused;
    wire [$clog2(OUT_DEPTH+1)-1:0] fifo_level_unused;

    // Credits: beats issued and not yet taken by the MAC-side FIFO
    always @(posedge clk) begin
        if (rst) begin
            ecnt_reg <= {ECNT_W{1'b0}};
        end else begin
            ecnt_reg <= ecnt_reg + {{(ECNT_W - 1) {1'b0}}, issue} -
                {{(ECNT_W - 1) {1'b0}}, (m_tx_valid && m_tx_ready)};
        end
    end

    omr_fifo_sync #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk    (clk),
        .rst    (rst),
        .s_valid(e1_valid_reg),
        .s_ready(fifo_ready_unused),
        .s_data ({out_data, out_keep, e1_last_reg}),
        .m_valid(m_tx_valid),
        .m_ready(m_tx_ready),
        .m_data (fifo_out),
        .level  (fifo_level_unused)
    );

    assign m_tx_data = fifo_out[OUT_W-1-:DATA_W];
    assign m_tx_keep = fifo_out[1+:BB];
    assign m_tx_last = fifo_out[0];

    // ---------------------------------------------------------------------------------------------
    // Events
    // ---------------------------------------------------------------------------------------------
    // A frame starts with its first beat (a frame ended before it is counted as dropped)
    wire first_issue = issue && (beat_reg == {NB_W{1'b0}});

    assign evt_req_frame = first_issue && !ack_reg && !rsp_reg;
    assign evt_ack_frame = first_issue && ack_reg;
    assign evt_rsp_frame = first_issue && rsp_reg;
    assign evt_drop      = drop || cancel;
    assign evt_beat      = e1_valid_reg;
    assign evt_out_stall = active_reg && (ecnt_reg == ECNT_FULL);

endmodule

`default_nettype wire
