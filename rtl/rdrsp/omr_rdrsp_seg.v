// omr_rdrsp_seg: response segmentation of the RDMA Read responder. Holds the record of the
// read-request table entry being sent and the running values of its next packet (index m, PSN,
// DRAM address, byte offset, bytes left); hands one packet command (rdrsp) and, for a packet with
// payload, one gather slice (rdrsp_slice) per response packet to the TX frame builder, then
// steps by one MTU. Opcode: ONLY for a one-packet response, else FIRST, MIDDLE, LAST by index.
// Load (s_load, from the table control) at packet s: cycle L0 sets m = s and the byte offset
// s << (7 + mtu); cycle L1 the address, bytes left and PSN; packets follow from the next cycle.
// Restart (s_restart, packet k before m): registered, then applied when the packet being handed
// out is done (both of its handshakes), also after the last packet; never between a command and
// its slice. End (s_end_*, a QP notice naming the record's QPN, or at the load): idle at once
// when loading or held (s_hold), else after the packet being offered; a pending restart dropped.
// Handshakes: rdrsp and rdrsp_slice valid/ready, independent; a packet is done when both (or the
// command alone, without payload) have been accepted. Latency: load to the first command valid
// 2 cycles. Throughput: one packet per cycle.
`default_nettype none
`include "omr_defs.vh"

module omr_rdrsp_seg #(
    parameter integer QPN_W = 14,
    parameter integer EW    = 8
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Load from the table control: entry, start packet, record
    input  wire                        s_load,
    input  wire [              EW-1:0] s_load_idx,
    input  wire [      `OMR_PSN_W-1:0] s_load_start,
    input  wire [           QPN_W-1:0] s_load_qpn,
    input  wire [      `OMR_PSN_W-1:0] s_load_psn,
    input  wire [      `OMR_PSN_W-1:0] s_load_cnt_m1,
    input  wire [     `OMR_ADDR_W-1:0] s_load_addr,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_load_len,
    input  wire [      `OMR_MSN_W-1:0] s_load_msn,
    input  wire [ `OMR_MTU_CODE_W-1:0] s_load_mtu,
    input  wire [      `OMR_MAC_W-1:0] s_load_dmac,
    input  wire [       `OMR_IP_W-1:0] s_load_dip,
    input  wire                        s_load_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_load_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_load_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_load_sport,
    input  wire [                 5:0] s_load_dscp,
    // Restart request for the entry being sent (packet index k, before next_idx)
    input  wire                        s_restart,
    input  wire [      `OMR_PSN_W-1:0] s_restart_k,
    // End of the entry of a QPN (QP notice served now), compared with the record's QPN
    input  wire                        s_end_valid,
    input  wire [           QPN_W-1:0] s_end_qpn,
    // Read ordering holds the entry: no packet offered (outputs gated outside)
    input  wire                        s_hold,
    // State for the table control
    output wire                        active,
    output wire [              EW-1:0] active_idx,
    output wire [      `OMR_PSN_W-1:0] next_idx,
    // Read-response packet commands to the TX frame builder
    output wire                        m_rdrsp_valid,
    input  wire                        m_rdrsp_ready,
    output wire [           QPN_W-1:0] m_rdrsp_qpn,
    output wire [   `OMR_OPCODE_W-1:0] m_rdrsp_opcode,
    output wire [      `OMR_PSN_W-1:0] m_rdrsp_psn,
    output wire                        m_rdrsp_ack_req,
    output wire                        m_rdrsp_solicited,
    output wire [      `OMR_MSN_W-1:0] m_rdrsp_msn,
    output wire [                63:0] m_rdrsp_raddr,
    output wire [      `OMR_KEY_W-1:0] m_rdrsp_rkey,
    output wire [  `OMR_MSG_LEN_W-1:0] m_rdrsp_msg_len,
    output wire [      `OMR_IMM_W-1:0] m_rdrsp_imm,
    output wire [  `OMR_PKT_LEN_W-1:0] m_rdrsp_payload_len,
    output wire [                 4:0] m_rdrsp_nslices,
    output wire [      `OMR_MAC_W-1:0] m_rdrsp_dmac,
    output wire [       `OMR_IP_W-1:0] m_rdrsp_dip,
    output wire                        m_rdrsp_vlan_en,
    output wire [ `OMR_VLAN_TCI_W-1:0] m_rdrsp_vlan_tci,
    output wire [`OMR_QPN_FIELD_W-1:0] m_rdrsp_rqpn,
    output wire [ `OMR_UDP_PORT_W-1:0] m_rdrsp_sport,
    output wire [                 5:0] m_rdrsp_dscp,
    // Read-response gather slices
    output wire                        m_rdrsp_slice_valid,
    input  wire                        m_rdrsp_slice_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rdrsp_slice_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rdrsp_slice_len,
    output wire                        m_rdrsp_slice_last,
    // Event: a response packet handed out (both handshakes done)
    output wire                        evt_pkt
);

    localparam integer PSN_W = `OMR_PSN_W;
    localparam integer LEN_W = `OMR_MSG_LEN_W;
    localparam integer ADDR_W = `OMR_ADDR_W;
    localparam integer PL_W = `OMR_PKT_LEN_W;
    localparam integer MTU_SH_BASE = 7;  // MTU = 128 << code
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_L0 = 2'd1;  // next cycle: address, bytes left, PSN
    localparam [1:0] ST_SEND = 2'd2;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < 1 || QPN_W > 24) begin : g_bad_qpn_w
            omr_param_error_rdrsp_seg_qpn_w u_error ();
        end
        if (EW < 3 || EW > 10) begin : g_bad_ew
            omr_param_error_rdrsp_seg_ew u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Record of the entry being sent (loaded once per start)
    // ---------------------------------------------------------------------------------------------
    reg [           QPN_W-1:0] r_qpn_reg;
    reg [           PSN_W-1:0] r_psn_reg;
    reg [           PSN_W-1:0] r_cnt_m1_reg;
    reg [          ADDR_W-1:0] r_addr_reg;
    reg [           LEN_W-1:0] r_len_reg;
    reg [      `OMR_MSN_W-1:0] r_msn_reg;
    reg [ `OMR_MTU_CODE_W-1:0] r_mtu_reg;
    reg [      `OMR_MAC_W-1:0] r_dmac_reg;
    reg [       `OMR_IP_W-1:0] r_dip_reg;
    reg                        r_vlan_en_reg;
    reg [ `OMR_VLAN_TCI_W-1:0] r_vlan_tci_reg;
    reg [`OMR_QPN_FIELD_W-1:0] r_rqpn_reg;
    reg [ `OMR_UDP_PORT_W-1:0] r_sport_reg;
    reg [                 5:0] r_dscp_reg;
    reg [              EW-1:0] idx_reg;

    always @(posedge clk) begin
        if (s_load) begin
            idx_reg        <= s_load_idx;
            r_qpn_reg      <= s_load_qpn;
            r_psn_reg      <= s_load_psn;
            r_cnt_m1_reg   <= s_load_cnt_m1;
            r_addr_reg     <= s_load_addr;
            r_len_reg      <= s_load_len;
            r_msn_reg      <= s_load_msn;
            r_mtu_reg      <= s_load_mtu;
            r_dmac_reg     <= s_load_dmac;
            r_dip_reg      <= s_load_dip;
            r_vlan_en_reg  <= s_load_vlan_en;
            r_vlan_tci_reg <= s_load_vlan_tci;
            r_rqpn_reg     <= s_load_rqpn;
            r_sport_reg    <= s_load_sport;
            r_dscp_reg     <= s_load_dscp;
        end
    end

    // MTU in bytes and the shift from packets to bytes
    wire [       PL_W-1:0] mtu_bytes = {{(PL_W - 8) {1'b0}}, 8'd128} << r_mtu_reg;
    wire [            4:0] mtu_sh = MTU_SH_BASE[4:0] + {2'b00, r_mtu_reg};

    // ---------------------------------------------------------------------------------------------
    // State and running values of the next packet
    // ---------------------------------------------------------------------------------------------
    reg  [            1:0] st_reg;
    reg  [            1:0] st_next;
    reg  [      PSN_W-1:0] m_reg;  // packet index
    reg  [      LEN_W-1:0] off_reg;  // byte offset in the message
    reg  [     ADDR_W-1:0] cur_addr_reg;
    reg  [      LEN_W-1:0] rem_reg;  // bytes left from off_reg
    reg  [      PSN_W-1:0] cur_psn_reg;
    reg                    cmd_done_reg;  // the packet's command has been accepted
    reg                    sl_done_reg;  // the packet's slice has been accepted
    reg                    rs_pend_reg;  // a restart waits for the packet boundary
    reg  [      PSN_W-1:0] rs_k_reg;
    reg                    end_pend_reg;  // the entry is ended: stop at the next boundary

    wire                   sending = (st_reg == ST_SEND);
    wire                   rem_big = (rem_reg > {{(LEN_W - PL_W) {1'b0}}, mtu_bytes});
    wire [       PL_W-1:0] plen = rem_big ? mtu_bytes : rem_reg[PL_W-1:0];
    wire                   has_data = (rem_reg != {LEN_W{1'b0}});
    wire                   cmd_xfer = m_rdrsp_valid && m_rdrsp_ready;
    wire                   sl_xfer = m_rdrsp_slice_valid && m_rdrsp_slice_ready;
    wire                   cmd_ok = cmd_done_reg || cmd_xfer;
    wire                   sl_ok = !has_data || sl_done_reg || sl_xfer;
    wire                   pkt_fin = sending && cmd_ok && sl_ok;
    wire                   is_last = (m_reg == r_cnt_m1_reg);
    // End: the record's QPN named by a notice now, or earlier (pending). While sending, and not
    // held, a packet is always being offered (a valid once high stays high), so the engine stops
    // when that packet is done; loading or held, nothing was offered and it stops at once.
    wire                   active_w = (st_reg != ST_IDLE);
    wire                   end_hit = s_end_valid && (r_qpn_reg == s_end_qpn);
    wire                   ending = active_w && (end_pend_reg || end_hit);
    wire                   stop = ending && ((st_reg == ST_L0) || (sending && s_hold) || pkt_fin);
    wire                   load_end = s_end_valid && (s_load_qpn == s_end_qpn);
    // A restart request is registered first (its packet index comes from the table's look-up
    // stage), then applied at the next packet boundary. Two requests keep the lower index.
    wire                   do_restart = pkt_fin && rs_pend_reg && !ending;
    wire                   rs_keep = rs_pend_reg && !do_restart && (rs_k_reg < s_restart_k);
    // A request registered in the cycle a waiting restart is applied was judged against the
    // packet index before that restart: at or after the applied index, the restarted run sends
    // its packet in order, so it is dropped; below it, it waits for the next boundary
    wire                   rs_covered = do_restart && (s_restart_k >= rs_k_reg);
    // Packet index to load: a start, or a restart at the packet boundary
    wire                   do_load = s_load || do_restart;
    wire [      PSN_W-1:0] load_k = s_load ? s_load_start : rs_k_reg;
    // Offset of the loaded packet: k << (7 + mtu), in message bytes (below 2^31)
    wire [            4:0] load_sh = s_load ? (MTU_SH_BASE[4:0] + {2'b00, s_load_mtu}) : mtu_sh;
    wire [PSN_W+LEN_W-1:0] load_off_wide = {{LEN_W{1'b0}}, load_k} << load_sh;
    wire [      LEN_W-1:0] load_off = load_off_wide[LEN_W-1:0];
    wire [      PSN_W-1:0] unused_off_hi = load_off_wide[PSN_W+LEN_W-1:LEN_W];

    always @* begin
        st_next = st_reg;
        if (stop) begin
            st_next = ST_IDLE;
        end else if (do_load) begin
            st_next = ST_L0;
        end else if (st_reg == ST_L0) begin
            st_next = ST_SEND;
        end else if (pkt_fin && is_last) begin
            st_next = ST_IDLE;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            st_reg       <= ST_IDLE;
            cmd_done_reg <= 1'b0;
            sl_done_reg  <= 1'b0;
            rs_pend_reg  <= 1'b0;
            end_pend_reg <= 1'b0;
        end else begin
            st_reg <= st_next;
            if (pkt_fin || !sending) begin
                cmd_done_reg <= 1'b0;
                sl_done_reg  <= 1'b0;
            end else begin
                cmd_done_reg <= cmd_ok;
                sl_done_reg  <= sl_done_reg || sl_xfer;
            end
            // A start replaces any restart of the previous entry; a restart is consumed at the
            // boundary that applies it, unless a new one arrives in that cycle; an end drops it
            if (stop) begin
                rs_pend_reg <= 1'b0;
            end else if (s_restart && !rs_covered) begin
                rs_pend_reg <= 1'b1;
            end else if (s_load || do_restart) begin
                rs_pend_reg <= 1'b0;
            end
            // An end is kept until the engine stops; a load ended in its own cycle starts ended
            if (s_load) begin
                end_pend_reg <= load_end;
            end else if (stop || !active_w) begin
                end_pend_reg <= 1'b0;
            end else if (ending) begin
                end_pend_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (s_restart && !rs_keep && !rs_covered) begin
            rs_k_reg <= s_restart_k;
        end
    end

    // Running values: load (L0), then address, bytes left and PSN (L1), then a step per packet
    always @(posedge clk) begin
        if (do_load) begin
            m_reg   <= load_k;
            off_reg <= load_off;
        end else if (st_reg == ST_L0) begin
            cur_addr_reg <= r_addr_reg + {{(ADDR_W - LEN_W) {1'b0}}, off_reg};
            rem_reg      <= r_len_reg - off_reg;
            cur_psn_reg  <= r_psn_reg + m_reg;
        end else if (pkt_fin) begin
            m_reg <= m_reg + 1'b1;
            off_reg <= off_reg + {{(LEN_W - PL_W) {1'b0}}, mtu_bytes};
            cur_addr_reg <= cur_addr_reg + {{(ADDR_W - PL_W) {1'b0}}, mtu_bytes};
            rem_reg <= rem_big ? (rem_reg - {{(LEN_W - PL_W) {1'b0}}, mtu_bytes}) : {LEN_W{1'b0}};
            cur_psn_reg <= cur_psn_reg + 1'b1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Outputs
    // ---------------------------------------------------------------------------------------------
    wire                     one_pkt = (r_cnt_m1_reg == {PSN_W{1'b0}});
    wire                     first_pkt = (m_reg == {PSN_W{1'b0}});
    reg  [`OMR_OPCODE_W-1:0] opcode;

    always @* begin
        if (one_pkt) begin
            opcode = `OMR_OP_READ_RESP_ONLY;
        end else if (first_pkt) begin
            opcode = `OMR_OP_READ_RESP_FIRST;
        end else if (is_last) begin
            opcode = `OMR_OP_READ_RESP_LAST;
        end else begin
            opcode = `OMR_OP_READ_RESP_MIDDLE;
        end
    end

    assign active              = active_w;
    assign active_idx          = idx_reg;
    assign next_idx            = m_reg;

    assign m_rdrsp_valid       = sending && !cmd_done_reg;
    assign m_rdrsp_qpn         = r_qpn_reg;
    assign m_rdrsp_opcode      = opcode;
    assign m_rdrsp_psn         = cur_psn_reg;
    assign m_rdrsp_ack_req     = 1'b0;
    assign m_rdrsp_solicited   = 1'b0;
    assign m_rdrsp_msn         = r_msn_reg;
    assign m_rdrsp_raddr       = {{(64 - LEN_W) {1'b0}}, off_reg};
    assign m_rdrsp_rkey        = {`OMR_KEY_W{1'b0}};
    assign m_rdrsp_msg_len     = r_len_reg;
    assign m_rdrsp_imm         = {`OMR_IMM_W{1'b0}};
    assign m_rdrsp_payload_len = plen;
    assign m_rdrsp_nslices     = {4'd0, has_data};
    assign m_rdrsp_dmac        = r_dmac_reg;
    assign m_rdrsp_dip         = r_dip_reg;
    assign m_rdrsp_vlan_en     = r_vlan_en_reg;
    assign m_rdrsp_vlan_tci    = r_vlan_tci_reg;
    assign m_rdrsp_rqpn        = r_rqpn_reg;
    assign m_rdrsp_sport       = r_sport_reg;
    assign m_rdrsp_dscp        = r_dscp_reg;

    assign m_rdrsp_slice_valid = sending && has_data && !sl_done_reg;
    assign m_rdrsp_slice_addr  = cur_addr_reg;
    assign m_rdrsp_slice_len   = plen;
    assign m_rdrsp_slice_last  = 1'b1;

    assign evt_pkt             = pkt_fin;

endmodule

`default_nettype wire
