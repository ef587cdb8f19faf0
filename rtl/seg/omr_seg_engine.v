// omr_seg_engine: packet engine of the segmenter. Serves one slot (one QP's turn) at a time from
// the slot view the parent selects with eng_slot. LOAD takes the slot's position and plans the
// first packet from the values the WQE loader computed (bytes left, fits in one packet, SQ left,
// segment limit), so a one-packet WQE goes LOAD -> EMIT. PLAN sizes each later packet (payload
// = min(MTU, remaining), opcode, ack request, PSN advance) and checks tokens and the send window
// before it; EMIT walks the SGEs, one gather slice per cycle (a packet may span SGEs, an SGE may
// span packets), and pushes the packet command with its last slice (nslices is then known) and,
// with a packet that requests an ACK, the context word 6 it leaves (next PSN, sq_next, SSN after
// it) for the write that must precede its release; a one-packet selective-repeat replay packet
// always requests an ACK and writes nothing. After the packet it plans the next one, or
// ends: at the end of a WQE with burst, SQ and segment limit left (next WQE wanted), at the end
// of the burst, when the SQ is drained, at the segment limit, or before a packet without tokens
// or outside the PSN window (LOAD then hands over to PLAN, which ends the service). The slot's
// position is saved at the end; a new slot is loaded in the next cycle. A turn a QP notice ended
// (end_vec, end_reg) plans no further packet: the one being emitted is pushed ended (push_end).
// Timing: a one-packet WQE of one slice costs 2 cycles (LOAD, EMIT); a later packet of k slices
// k + 1 cycles (PLAN, EMIT), when the FIFOs have room.
// Handshakes: start_valid/start_ready from the parent; pushes into FIFOs whose s_ready is
// registered (the engine waits while a needed FIFO is full).
`default_nettype none

`include "omr_defs.vh"

module omr_seg_engine #(
    parameter QPN_W   = 14,  // QP number width, 2..14
    parameter SLOTS   = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W  = 4,   // log2(SLOTS)
    parameter DEST_W  = 8,   // destination bundle bits of the packet command
    parameter PKT_W   = 8,   // packet command record: the pkt stream's fields, word-6 hold in bit 0
    parameter SLICE_W = 8,   // gather slice record: address, length, last
    parameter W6_W    = 8    // word-6 write record: turn-end flag, slot, QPN, words 6-8 fields
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Slot to serve
    input  wire                          start_valid,
    output wire                          start_ready,
    input  wire [            SLOT_W-1:0] start_slot,
    output wire [            SLOT_W-1:0] eng_slot,
    // Slots whose turn is ended (a QP notice: set in the cycle the notice is served); the served
    // slot's, registered, marks the pushes
    input  wire [             SLOTS-1:0] end_vec,
    output wire                          push_end,
    // Slot view: turn and context
    input  wire [             QPN_W-1:0] v_qpn,
    input  wire [            DEST_W-1:0] v_dest,
    input  wire [                   3:0] v_mtu_log,
    input  wire [                   8:0] v_burst,
    input  wire [                  15:0] v_rate,
    input  wire                          v_vlan_en,
    // Slot view: WQE
    input  wire [                   7:0] v_op,
    input  wire [                   7:0] v_flags,
    input  wire [                   2:0] v_nseg,
    input  wire [    `OMR_MSG_LEN_W-1:0] v_len,
    input  wire [                  63:0] v_raddr,
    input  wire [        `OMR_KEY_W-1:0] v_rkey,
    input  wire [        `OMR_IMM_W-1:0] v_imm,
    // Slot view: values the WQE loader computed for the first packet of the service
    input  wire [    `OMR_MSG_LEN_W-1:0] v_rem0,
    input  wire                          v_fits0,
    input  wire                          v_sq_more0,
    input  wire                          v_segs_ok0,
    input  wire [        `OMR_PSN_W-1:0] v_psn_adv0,
    input  wire [       `OMR_ADDR_W-1:0] v_sge_addr,
    input  wire [                  31:0] v_sge_avail,
    // Slot view: position
    input  wire [        `OMR_PSN_W-1:0] v_npsn,
    input  wire [        `OMR_MSN_W-1:0] v_ssn,
    input  wire [    `OMR_SEG_IDX_W-1:0] v_sq_next,
    input  wire [    `OMR_MSG_LEN_W-1:0] v_msg_off,
    input  wire [                   4:0] v_sge_idx,
    input  wire [                  31:0] v_sge_off,
    input  wire [                  31:0] v_tokens,
    input  wire [                   7:0] v_ackcnt,
    input  wire [                   8:0] v_pkts,
    input  wire [        `OMR_PSN_W-1:0] v_inflight,
    input  wire                          v_sr,
    // A selective-repeat replay slot whose WQE is of a kind the responder discards out of
    // sequence: the replay rewinds as Go-Back-N (pulse at LOAD; the slot is eng_slot)
    output wire                          sr_rewind,
    // SGE RAM read port: {address[47:0], length[31:0]}, read latency 1
    output wire                          sge_rd_en,
    output wire [            SLOT_W+3:0] sge_rd_addr,
    input  wire [                  79:0] sge_rd_data,
    // Packet command, gather slice and word-6 write pushes
    output wire                          pkt_push,
    input  wire                          pkt_room,
    output wire [             PKT_W-1:0] pkt_data,
    output wire                          slice_push,
    input  wire                          slice_room,
    output wire [           SLICE_W-1:0] slice_data,
    output wire                          w6_push,
    input  wire                          w6_room,
    output wire [              W6_W-1:0] w6_data,
    // End of service, and what the slot does next
    output wire                          save_valid,
    output wire                          save_next_wqe,
    output wire [`OMR_TURN_REASON_W-1:0] save_reason,
    output wire                          save_carry,
    output wire                          save_msg_done,
    output wire                          save_rd_fence,
    output wire [        `OMR_PSN_W-1:0] save_npsn,
    output wire [        `OMR_MSN_W-1:0] save_ssn,
    output wire [    `OMR_SEG_IDX_W-1:0] save_sq_next,
    output wire [    `OMR_MSG_LEN_W-1:0] save_msg_off,
    output wire [                   4:0] save_sge_idx,
    output wire [                  31:0] save_sge_off,
    output wire [                  31:0] save_tokens,
    output wire [                   7:0] save_ackcnt,
    output wire [                   8:0] save_pkts,
    output wire [        `OMR_PSN_W-1:0] save_inflight,
    // Configuration
    input  wire [                   7:0] cfg_ack_req_interval,
    input  wire [                  15:0] cfg_psn_window
);

    localparam PSN_W = `OMR_PSN_W;
    localparam LEN_W = `OMR_PKT_LEN_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_LOAD = 2'd1;
    localparam [1:0] ST_PLAN = 2'd2;
    localparam [1:0] ST_EMIT = 2'd3;
    // Frame bytes besides the payload, charged to the token bucket: headers and CRC trailer
    localparam [LEN_W-1:0] OVH_NOVLAN = `OMR_HDR_BYTES_NOVLAN + `OMR_CRC_BYTES;
    localparam [LEN_W-1:0] OVH_VLAN = `OMR_HDR_BYTES_VLAN + `OMR_CRC_BYTES;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_engine_slots u_error ();
        end
        if (PKT_W != QPN_W + DEST_W + 8 + 2 * `OMR_PSN_W + 2 + 64 + 3 * 32 + 13 + 5 + 1 ||
            SLICE_W != `OMR_ADDR_W + 13 + 1 ||
            W6_W != 1 + SLOT_W + QPN_W + 8 + 32 + 64 + 64) begin : g_bad_w
            omr_param_error_seg_engine_record_widths u_error ();
        end
    endgenerate

    // Opcode of a packet from the WQE kind and its place in the message
    function automatic [7:0] pkt_op(input rd, input snd, input imm, input first, input last);
        begin
            if (rd) begin
                pkt_op = `OMR_OP_READ_REQ;
            end else if (snd) begin
                if (first && last) begin
                    pkt_op = imm ? `OMR_OP_SEND_ONLY_IMM : `OMR_OP_SEND_ONLY;
                end else if (first) begin
                    pkt_op = `OMR_OP_SEND_FIRST;
                end else if (last) begin
                    pkt_op = imm ? `OMR_OP_SEND_LAST_IMM : `OMR_OP_SEND_LAST;
                end else begin
                    pkt_op = `OMR_OP_SEND_MIDDLE;
                end
            end else begin
                if (first && last) begin
                    pkt_op = imm ? `OMR_OP_WRITE_ONLY_IMM : `OMR_OP_WRITE_ONLY;
                end else if (first) begin
                    pkt_op = `OMR_OP_WRITE_FIRST;
                end else if (last) begin
                    pkt_op = imm ? `OMR_OP_WRITE_LAST_IMM : `OMR_OP_WRITE_LAST;
                end else begin
                    pkt_op = `OMR_OP_WRITE_MIDDLE;
                end
            end
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // State and working registers
    // ---------------------------------------------------------------------------------------------
    reg [       1:0] state_reg;
    reg [SLOT_W-1:0] slot_reg;
    reg [ PSN_W-1:0] w_npsn_reg;
    reg [      23:0] w_ssn_reg;
    reg [      15:0] w_sq_next_reg;
    reg [      31:0] w_msg_off_reg;
    reg [      31:0] w_rem_reg;
    reg [      63:0] w_raddr_reg;
    reg [       4:0] w_sge_idx_reg;
    reg [ADDR_W-1:0] w_sge_addr_reg;
    reg [      31:0] w_sge_avail_reg;
    reg [      31:0] w_sge_off_reg;
    reg [      31:0] w_tokens_reg;
    reg [       7:0] w_ackcnt_reg;
    reg [       8:0] w_pkts_reg;
    reg [ PSN_W-1:0] w_inflight_reg;

    // Packet plan
    reg [ LEN_W-1:0] p_payload_reg;
    reg [ LEN_W-1:0] p_wire_reg;
    reg [ LEN_W-1:0] p_left_reg;
    reg              p_last_reg;
    reg [       7:0] p_opcode_reg;
    reg              p_ack_req_reg;
    reg [       7:0] p_ackcnt_reg;
    reg [ PSN_W-1:0] p_psn_adv_reg;
    reg              p_burst_end_reg;
    reg [       4:0] p_nsl_reg;

    assign eng_slot = slot_reg;

    // The served turn is ended: from the cycle after the notice is served (the pushes of that
    // cycle are ended by the FIFOs' own compare)
    reg end_reg;

    always @(posedge clk) begin
        if (rst) begin
            end_reg <= 1'b0;
        end else if (start_valid && start_ready) begin
            end_reg <= end_vec[start_slot];
        end else begin
            end_reg <= end_reg || end_vec[slot_reg];
        end
    end

    assign push_end = end_reg;

    // WQE kind
    wire is_send = (v_op == `OMR_WQE_OP_SEND) || (v_op == `OMR_WQE_OP_SEND_IMM);
    wire is_read = (v_op == `OMR_WQE_OP_READ);
    wire with_imm = (v_op == `OMR_WQE_OP_WRITE_IMM) || (v_op == `OMR_WQE_OP_SEND_IMM);
    wire [12:0] mtu = 13'd1 << v_mtu_log;
    wire [LEN_W-1:0] ovh = v_vlan_en ? OVH_VLAN : OVH_NOVLAN;
    wire [PSN_W-1:0] psn_adv = is_read ? v_psn_adv0 : {{(PSN_W - 1) {1'b0}}, 1'b1};
    wire window_off = (cfg_psn_window == 16'd0);
    wire rate_off = (v_rate == 16'd0);
    // Selective-repeat replay: the responder places an out-of-sequence Write packet but discards
    // every out-of-sequence Send packet, so the packets of a Send after a lost one were all
    // discarded. A replay whose WQE (the one at sq_done, which holds una_psn) is a Send goes on
    // from there as a Go-Back-N rewind (the slot's selective-repeat mark is cleared at LOAD, so
    // the rest of the turn and its write-back are those of Go-Back-N); other kinds take the
    // one-packet replay. Only one WQE is served in a one-packet replay turn (burst 1).
    wire sr_discard_kind = is_send;
    wire sr_one = v_sr && !sr_discard_kind;
    wire [8:0] burst_eff = sr_one ? 9'd1 : v_burst;
    wire w6_hold = p_ack_req_reg && !sr_one;

    // ---------------------------------------------------------------------------------------------
    // LOAD: plan of the first packet from the slot view (the loader's precomputed values)
    // ---------------------------------------------------------------------------------------------
    wire l_tokens_ok = rate_off || (!v_tokens[31] && (v_tokens != 32'd0));
    wire l_window_ok = window_off || (v_inflight < {8'd0, cfg_psn_window});
    wire l_go = l_tokens_ok && l_window_ok && !end_reg;
    wire l_last = is_read || v_fits0;
    wire [LEN_W-1:0] l_payload = is_read ? {LEN_W{1'b0}} : (v_fits0 ? v_rem0[LEN_W-1:0] : mtu);
    wire l_first = (v_msg_off == 32'd0);
    wire l_ack_interval = (cfg_ack_req_interval != 8'd0) &&
        ({1'b0, v_ackcnt} + 9'd1 >= {1'b0, cfg_ack_req_interval});
    wire l_ack_req = l_last || l_ack_interval || sr_one;

    // ---------------------------------------------------------------------------------------------
    // PLAN: size a later packet and check tokens and the PSN window
    // ---------------------------------------------------------------------------------------------
    wire rem_fits = (w_rem_reg[31:13] == 19'd0) && (w_rem_reg[12:0] <= mtu);
    wire plan_last = is_read || rem_fits;
    wire [LEN_W-1:0] plan_payload = is_read ? {LEN_W{1'b0}} : (rem_fits ? w_rem_reg[12:0] : mtu);
    wire plan_first = (w_msg_off_reg == 32'd0);
    wire tokens_ok = rate_off || (!w_tokens_reg[31] && (w_tokens_reg != 32'd0));
    wire window_ok = window_off || (w_inflight_reg < {8'd0, cfg_psn_window});
    wire [8:0] pkts_inc = w_pkts_reg + 9'd1;
    wire ack_interval = (cfg_ack_req_interval != 8'd0) &&
        ({1'b0, w_ackcnt_reg} + 9'd1 >= {1'b0, cfg_ack_req_interval});
    wire plan_ack_req = plan_last || ack_interval;
    wire [15:0] sq_after_wqe = w_sq_next_reg + {13'd0, v_nseg};
    wire [7:0] plan_opcode = pkt_op(is_read, is_send, with_imm, plan_first, plan_last);
    wire [7:0] l_opcode = pkt_op(is_read, is_send, with_imm, l_first, l_last);

    // ---------------------------------------------------------------------------------------------
    // EMIT: one slice per cycle from the current SGE; the next SGE is the SGE RAM output, read at
    // LOAD and again at every SGE change
    // ---------------------------------------------------------------------------------------------
    wire [ADDR_W-1:0] next_sge_addr = sge_rd_data[79:32];
    wire [31:0] next_sge_len = sge_rd_data[31:0];
    wire no_payload = (p_payload_reg == {LEN_W{1'b0}});
    wire sge_empty = (w_sge_avail_reg == 32'd0);
    wire avail_covers = (w_sge_avail_reg[31:LEN_W] != {(32 - LEN_W) {1'b0}}) ||
        (w_sge_avail_reg[LEN_W-1:0] >= p_left_reg);
    wire [LEN_W-1:0] take = avail_covers ? p_left_reg : w_sge_avail_reg[LEN_W-1:0];
    wire want_slice = !no_payload && !sge_empty;
    wire pkt_final = no_payload || (want_slice && avail_covers);
    wire sge_done = want_slice && (w_sge_avail_reg == {{(32 - LEN_W) {1'b0}}, take});
    wire sge_switch = !no_payload && (sge_empty || sge_done);
    wire emit_go = (state_reg == ST_EMIT) && (!want_slice || slice_room) &&
        (!pkt_final || pkt_room) && (!(pkt_final && w6_hold) || w6_room);
    wire commit = emit_go && pkt_final;

    // After the packet: end of service or the next packet. The segment limit (v_segs_ok0) is
    // checked before the next WQE is loaded.
    // The Read fence: nothing follows a Read's request in its turn
    wire more_wqe = !p_burst_end_reg && v_sq_more0 && !is_read;
    wire end_wqe_next = commit && p_last_reg && more_wqe && v_segs_ok0;
    wire end_finish_pkt = commit && !end_wqe_next && (p_last_reg || p_burst_end_reg);
    wire end_plan = (state_reg == ST_PLAN) && (!(tokens_ok && window_ok) || end_reg);
    wire service_end = end_wqe_next || end_finish_pkt || end_plan;

    assign start_ready = (state_reg == ST_IDLE) || service_end;
    assign sr_rewind   = (state_reg == ST_LOAD) && v_sr && sr_discard_kind;
    wire start_fire = start_valid && start_ready;

    always @(posedge clk) begin
        if (rst) begin
            state_reg <= ST_IDLE;
        end else begin
            case (state_reg)
                ST_LOAD: state_reg <= l_go ? ST_EMIT : ST_PLAN;
                ST_PLAN: begin
                    if (end_plan) begin
                        state_reg <= start_fire ? ST_LOAD : ST_IDLE;
                    end else begin
                        state_reg <= ST_EMIT;
                    end
                end
                ST_EMIT: begin
                    if (service_end) begin
                        state_reg <= start_fire ? ST_LOAD : ST_IDLE;
                    end else if (commit) begin
                        state_reg <= ST_PLAN;
                    end
                end
                default: begin
                    if (start_fire) begin
                        state_reg <= ST_LOAD;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start_fire) begin
            slot_reg <= start_slot;
        end
    end

    // Values after the committed packet; tokens are charged the frame's wire bytes
    wire [PSN_W-1:0] c_npsn = w_npsn_reg + p_psn_adv_reg;
    wire [PSN_W-1:0] c_inflight = w_inflight_reg + p_psn_adv_reg;
    wire [31:0] c_msg_off = w_msg_off_reg + {{(32 - LEN_W) {1'b0}}, p_payload_reg};
    wire [31:0] c_tokens = rate_off ? w_tokens_reg :
        (w_tokens_reg - {{(32 - LEN_W) {1'b0}}, p_wire_reg});

    // ---------------------------------------------------------------------------------------------
    // Working register updates
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        case (state_reg)
            ST_LOAD: begin
                w_npsn_reg      <= v_npsn;
                w_ssn_reg       <= v_ssn;
                w_sq_next_reg   <= v_sq_next;
                w_msg_off_reg   <= v_msg_off;
                w_rem_reg       <= v_rem0;
                // A Read replayed from inside it asks for the rest of its remote buffer
                w_raddr_reg     <= is_send ? {32'd0, v_msg_off} : (v_raddr + {32'd0, v_msg_off});
                w_sge_idx_reg   <= v_sge_idx;
                w_sge_addr_reg  <= v_sge_addr;
                w_sge_avail_reg <= v_sge_avail;
                w_sge_off_reg   <= v_sge_off;
                w_tokens_reg    <= v_tokens;
                w_ackcnt_reg    <= v_ackcnt;
                w_pkts_reg      <= v_pkts;
                w_inflight_reg  <= v_inflight;
                p_payload_reg   <= l_payload;
                p_wire_reg      <= l_payload + ovh;
                p_left_reg      <= l_payload;
                p_last_reg      <= l_last;
                p_opcode_reg    <= l_opcode;
                p_ack_req_reg   <= l_ack_req;
                p_ackcnt_reg    <= l_ack_req ? 8'd0 : (v_ackcnt + 8'd1);
                p_psn_adv_reg   <= psn_adv;
                p_burst_end_reg <= (v_pkts + 9'd1 == burst_eff);
                p_nsl_reg       <= 5'd0;
            end
            ST_PLAN: begin
                p_payload_reg   <= plan_payload;
                p_wire_reg      <= plan_payload + ovh;
                p_left_reg      <= plan_payload;
                p_last_reg      <= plan_last;
                p_opcode_reg    <= plan_opcode;
                p_ack_req_reg   <= plan_ack_req;
                p_ackcnt_reg    <= plan_ack_req ? 8'd0 : (w_ackcnt_reg + 8'd1);
                p_psn_adv_reg   <= psn_adv;
                p_burst_end_reg <= (pkts_inc == burst_eff);
                p_nsl_reg       <= 5'd0;
            end
            ST_EMIT: begin
                if (emit_go && want_slice) begin
                    p_left_reg <= p_left_reg - take;
                    p_nsl_reg  <= p_nsl_reg + 5'd1;
                end
                if (emit_go && sge_switch) begin
                    w_sge_idx_reg   <= w_sge_idx_reg + 5'd1;
                    w_sge_addr_reg  <= next_sge_addr;
                    w_sge_avail_reg <= next_sge_len;
                    w_sge_off_reg   <= 32'd0;
                end else if (emit_go && want_slice) begin
                    w_sge_addr_reg  <= w_sge_addr_reg + {{(ADDR_W - LEN_W) {1'b0}}, take};
                    w_sge_avail_reg <= w_sge_avail_reg - {{(32 - LEN_W) {1'b0}}, take};
                    w_sge_off_reg   <= w_sge_off_reg + {{(32 - LEN_W) {1'b0}}, take};
                end
                if (commit) begin
                    w_npsn_reg     <= c_npsn;
                    w_inflight_reg <= c_inflight;
                    w_msg_off_reg  <= c_msg_off;
                    w_rem_reg      <= w_rem_reg - {{(32 - LEN_W) {1'b0}}, p_payload_reg};
                    w_raddr_reg    <= w_raddr_reg + {{(64 - LEN_W) {1'b0}}, p_payload_reg};
                    w_tokens_reg   <= c_tokens;
                    w_ackcnt_reg   <= p_ackcnt_reg;
                    w_pkts_reg     <= pkts_inc;
                end
            end
            default: begin
            end
        endcase
    end

    // Next SGE prefetch: at LOAD, and at every SGE change (the one after the new current SGE)
    wire [4:0] sge_rd_idx = (state_reg == ST_LOAD) ? (v_sge_idx + 5'd1) : (w_sge_idx_reg + 5'd2);

    assign sge_rd_en   = (state_reg == ST_LOAD) || (emit_go && sge_switch);
    assign sge_rd_addr = {slot_reg, sge_rd_idx[3:0]};

    // ---------------------------------------------------------------------------------------------
    // Pushes
    // ---------------------------------------------------------------------------------------------
    wire [`OMR_PKT_LEN_W-1:0] slice_len = take;
    wire                      slice_last = avail_covers;
    wire [`OMR_PKT_LEN_W-1:0] pkt_payload_len = p_payload_reg;
    wire [               4:0] pkt_nslices = p_nsl_reg + {4'd0, want_slice};
    wire [    `OMR_KEY_W-1:0] pkt_rkey = is_send ? {`OMR_KEY_W{1'b0}} : v_rkey;
    wire [    `OMR_IMM_W-1:0] pkt_imm = (p_last_reg && with_imm) ? v_imm : {`OMR_IMM_W{1'b0}};
    wire                      pkt_solicited = p_last_reg && v_flags[`OMR_WQE_FLAG_SOLICITED];
    // A Read's request carries the length still to be read (the whole length unless replayed)
    wire [`OMR_MSG_LEN_W-1:0] pkt_msg_len = is_read ? v_rem0 : v_len;

    assign pkt_push = commit;
    assign pkt_data = {
        v_qpn,
        p_opcode_reg,
        w_npsn_reg,
        p_ack_req_reg,
        pkt_solicited,
        w_ssn_reg,
        w_raddr_reg,
        pkt_rkey,
        pkt_msg_len,
        pkt_imm,
        pkt_payload_len,
        pkt_nslices,
        v_dest,
        w6_hold
    };
    assign slice_push = emit_go && want_slice;
    assign slice_data = {w_sge_addr_reg, slice_len, slice_last};
    // Context word 6 after the packet, written before the packet is released (an ACK for it must
    // find the context's next PSN past it). When the turn ends with this packet (no next WQE or
    // packet), the record also carries words 7 and 8 as the turn end leaves them (the context
    // port adds the slot's token time and replay_seen), and that write stands for the turn-end
    // write-back; not for a Read's request (the turn end sets the Read fence in word 8) nor in a
    // selective-repeat replay turn.
    wire        w6_turn_end = end_finish_pkt && !is_read && !v_sr;
    wire [63:0] w6_word7 = {save_sge_off[23:0], 3'd0, save_sge_idx, save_msg_off};

    assign w6_push = commit && w6_hold;
    assign w6_data = {
        w6_turn_end,
        slot_reg,
        v_qpn,
        save_ackcnt,
        save_tokens,
        w6_word7,
        save_ssn,
        save_sq_next,
        c_npsn
    };

    // ---------------------------------------------------------------------------------------------
    // Saved position: after the last packet of a WQE the position moves to the next WQE
    // ---------------------------------------------------------------------------------------------
    wire msg_done = commit && p_last_reg;

    // SGE position after the final slice of the packet (an exhausted SGE moves to the next one)
    wire [4:0] save_sge_idx_emit = sge_switch ? (w_sge_idx_reg + 5'd1) : w_sge_idx_reg;
    wire [31:0] save_sge_off_emit = sge_switch ? 32'd0 :
        (w_sge_off_reg + {{(32 - LEN_W) {1'b0}}, take});

    // Reason when the service ends the turn: before a packet the window wins over tokens (the
    // window's wake will come; a QP without tokens asks again), and an ended turn with both is
    // STOPPED; after a packet the burst wins
    reg [`OMR_TURN_REASON_W-1:0] end_reason;

    always @* begin
        if (end_plan) begin
            end_reason = !window_ok ? `OMR_TURN_WINDOW :
                (!tokens_ok ? `OMR_TURN_TOKENS : `OMR_TURN_STOPPED);
        end else if (p_burst_end_reg) begin
            end_reason = `OMR_TURN_BURST;
        end else if (p_last_reg && !v_sq_more0) begin
            end_reason = `OMR_TURN_DRAINED;
        end else if (p_last_reg && is_read) begin
            end_reason = `OMR_TURN_WINDOW;
        end else if (p_last_reg && !v_segs_ok0) begin
            end_reason = `OMR_TURN_WINDOW;
        end else begin
            end_reason = `OMR_TURN_BURST;
        end
    end

    assign save_valid    = service_end;
    assign save_next_wqe = end_wqe_next;
    assign save_reason   = end_reason;
    assign save_carry    = end_finish_pkt && !p_last_reg;
    assign save_msg_done = msg_done;
    assign save_rd_fence = msg_done && is_read;
    assign save_npsn     = end_plan ? w_npsn_reg : c_npsn;
    assign save_inflight = end_plan ? w_inflight_reg : c_inflight;
    assign save_ssn      = msg_done ? (w_ssn_reg + 24'd1) : w_ssn_reg;
    assign save_sq_next  = msg_done ? sq_after_wqe : w_sq_next_reg;
    assign save_msg_off  = msg_done ? 32'd0 : (end_plan ? w_msg_off_reg : c_msg_off);
    assign save_sge_idx  = msg_done ? 5'd0 : (end_plan ? w_sge_idx_reg : save_sge_idx_emit);
    assign save_sge_off  = msg_done ? 32'd0 : (end_plan ? w_sge_off_reg : save_sge_off_emit);
    assign save_tokens   = end_plan ? w_tokens_reg : c_tokens;
    assign save_ackcnt   = end_plan ? w_ackcnt_reg : p_ackcnt_reg;
    assign save_pkts     = end_plan ? w_pkts_reg : pkts_inc;

    wire unused_ok = &{1'b0, v_flags, sge_rd_idx[4]};

endmodule

`default_nettype wire
