// omr_resp_psn: in-order processing pipeline of the responder (PSN check, state update, ACK,
// placement and CQE decisions). One packet or ACK timer entry per cycle when consecutive
// entries are for different QPs.
// P1: the slot's header and context (read from the slot RAMs, held while P1 waits) and the
//     forwarding table lookup; the responder state is the table's if it hits, else the
//     context's. An entry waits in P1 while P2, P3 or P4 holds the same QP, so it sees that
//     entry's write-back in the table (four cycles per packet on one QP).
// P2: PSN distance d = psn - epsn (24 bits), class (expected, duplicate when d >= 2^23, else out
//     of sequence), selective-repeat window (1 <= d <= 128), bitmap bit d-1, the count of
//     consecutive received PSNs after epsn (trailing ones of the bitmap), and the request checks
//     (opcode sequence, MTU, message length, address width: Transport, refused requests).
// P3: next state and decisions (Responder, PSN check and refused requests); a packet that
//     consumes a receive WQE waits here for its slot (a prefetch or its own fetch).
// P4: retire when every output it needs has room: context write-back and forwarding table,
//     ACK/NAK request, placement action, receive CQE request, ACK timer push (a full timer
//     queue turns the timer push into an immediate ACK).
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_psn #(
    parameter integer QPN_W = 14,
    parameter integer SLOTS = 16
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Configuration
    input  wire [                      7:0] cfg_ack_coalesce_count,
    input  wire [                     15:0] cfg_ack_coalesce_timer,
    // Entry load from the slot RAMs (data valid in the cycle after s_load)
    input  wire                             s_load,
    input  wire [        $clog2(SLOTS)-1:0] s_load_slot,
    output wire                             m_load_ready,
    input  wire [`OMR_SH_FIXED_W+QPN_W-1:0] s_sh,
    input  wire [            `OMR_CI_W-1:0] s_ci,
    input  wire [            `OMR_RS_W-1:0] s_rs,
    // Forwarding table lookup
    output wire [                QPN_W-1:0] m_lk_qpn,
    output wire [        $clog2(SLOTS)-1:0] m_lk_slot,
    input  wire                             s_lk_hit,
    input  wire [            `OMR_RS_W-1:0] s_lk_state,
    // P2 entry (for the slot ownership): valid, QPN, whether its state binds a slot (which: on
    // m_b_slot), whether the QP is ready-to-send
    output wire                             m_p2_valid,
    output wire [                QPN_W-1:0] m_p2_qpn,
    output wire                             m_p2_bound,
    output wire                             m_p2_rts,
    // Message position and buffer size of the receive-WQE slot bound to the P2 entry's QP
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_b_slot,
    input  wire [                     36:0] s_b_pos,
    input  wire [                     36:0] s_b_total,
    // Receive-WQE fetch of the P3 entry: prefetched slot of its intake slot (s_pf_*), else a
    // request (m_fq_*); the slot's result (m_q_slot -> s_q_*); release of an unused prefetch
    input  wire                             s_pf_valid,
    input  wire [     `OMR_RWQE_SLOT_W-1:0] s_pf_slot,
    input  wire [       `OMR_SEG_IDX_W-1:0] s_pf_idx,
    output wire                             m_fq_valid,
    input  wire                             s_fq_ready,
    output wire [          `OMR_ADDR_W-1:0] m_fq_base,
    output wire [                      3:0] m_fq_log,
    output wire [       `OMR_SEG_IDX_W-1:0] m_fq_idx,
    // RQ producer index of the entry's context (the fetch reads no segment past it)
    output wire [       `OMR_SEG_IDX_W-1:0] m_fq_pi,
    input  wire [     `OMR_RWQE_SLOT_W-1:0] s_fq_slot,
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_q_slot,
    input  wire                             s_q_rdy,
    input  wire [                      2:0] s_q_nseg,
    input  wire [                     36:0] s_q_total,
    input  wire                             s_q_err,
    output wire                             m_rel_valid,
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_rel_slot,
    // Prefetch of the QP's next receive WQE after a consumption (m_nx_*; the slot on s_fq_slot)
    output wire                             m_nx_valid,
    input  wire                             s_nx_ready,
    output wire [       `OMR_SEG_IDX_W-1:0] m_nx_idx,
    // The next-WQE register (QP and index of the WQE it holds) and the newest consumption (QP
    // and its rq_ci after it; m_lc_take when it is set), for the filter of the context-arrival
    // prefetches
    output wire                             m_nxh_valid,
    output wire [                QPN_W-1:0] m_nxh_qpn,
    output wire [       `OMR_SEG_IDX_W-1:0] m_nxh_idx,
    output wire                             m_lc_take,
    output wire                             m_lc_valid,
    output wire [                QPN_W-1:0] m_lc_qpn,
    output wire [       `OMR_SEG_IDX_W-1:0] m_lc_ci,
    output wire                             m_p3_adv,
    output wire [        $clog2(SLOTS)-1:0] m_p3_slot,
    // Slot check entry in P3: the checked slot and QP, and whether that QP owns the slot
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_q3_slot,
    output wire [                QPN_W-1:0] m_q3_qpn,
    input  wire                             s_q3_own,
    // Slot ownership at retire: bind (an accepted Send first packet), unbind (the binding ends),
    // pressure (a receive WQE found no free slot); slots on m_bind_slot, m_act_slot
    output wire                             m_bind_valid,
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_bind_slot,
    output wire                             m_unbind_valid,
    output wire                             m_press,
    // Room in the outputs
    input  wire                             s_ctx_ready,
    input  wire                             s_ack_ready,
    input  wire                             s_act_ready,
    input  wire                             s_cqe_ready,
    input  wire                             s_tmr_ready,
    input  wire                             s_fqerr_ready,
    // RDMA Read hand-off: room in the read-request table's input, room in the table
    input  wire                             s_rdreq_ready,
    input  wire                             s_rdreq_room,
    // Retire
    output wire                             m_ret_valid,
    output wire [        $clog2(SLOTS)-1:0] m_ret_slot,
    output wire                             m_ret_write,
    output wire [                QPN_W-1:0] m_ret_qpn,
    output wire [            `OMR_RS_W-1:0] m_ret_state,
    // ACK/NAK request
    output wire                             m_ack_valid,
    output wire [           `OMR_PSN_W-1:0] m_ack_psn,
    output wire [           `OMR_MSN_W-1:0] m_ack_msn,
    output wire [          `OMR_SYND_W-1:0] m_ack_synd,
    output wire [            `OMR_CI_W-1:0] m_ack_ci,
    // Placement action (QPN is m_ret_qpn)
    output wire                             m_act_valid,
    output wire [      `OMR_ACT_KIND_W-1:0] m_act_kind,
    output wire                             m_act_cqe,
    output wire                             m_act_first,
    output wire [          `OMR_ADDR_W-1:0] m_act_addr,
    output wire [     `OMR_RWQE_SLOT_W-1:0] m_act_slot,
    output wire [       `OMR_DMA_LEN_W-1:0] m_act_len,
    // Receive CQE record
    output wire                             m_rc_valid,
    output wire [`OMR_RC_FIXED_W+QPN_W-1:0] m_rc_data,
    // QP error: a receive-WQE fetch error or a scatter error entry (to the QP error output)
    output wire                             m_fqerr_valid,
    // ACK timer push (QPN is m_ret_qpn)
    output wire                             m_tmr_valid,
    // RDMA Read hand-off (QPN m_ret_qpn, address m_act_addr, MSN m_ack_msn, MTU and
    // destination from m_ack_ci)
    output wire                             m_rdreq_valid,
    output wire                             m_rdreq_dup,
    output wire [       `OMR_MSG_LEN_W-1:0] m_rdreq_len,
    output wire [           `OMR_PSN_W-1:0] m_rdreq_psn,
    output wire [           `OMR_PSN_W-1:0] m_rdreq_cnt,
    // Events (single-cycle pulses at retire)
    output wire                             m_evt_inorder,
    output wire                             m_evt_dup,
    output wire                             m_evt_ooo,
    output wire                             m_evt_qp_state,
    output wire                             m_evt_refuse_inv,
    output wire                             m_evt_refuse_acc
);

    localparam integer SW = $clog2(SLOTS);
    localparam integer SH_W = `OMR_SH_FIXED_W + QPN_W;
    localparam integer RS_W = `OMR_RS_W;
    localparam integer CI_W = `OMR_CI_W;
    localparam integer BM_W = `OMR_SR_BITMAP_W;
    localparam [7:0] BM_ALL = BM_W[7:0];

    // ---------------------------------------------------------------------------------------------
    // Stage registers
    // ---------------------------------------------------------------------------------------------
    reg p1_valid_reg;
    reg [SW-1:0] p1_slot_reg;
    reg p2_valid_reg;
    reg [SW-1:0] p2_slot_reg;
    reg [SH_W-1:0] p2_sh_reg;
    reg [CI_W-1:0] p2_ci_reg;
    reg [RS_W-1:0] p2_rs_reg;
    reg p3_valid_reg;
    reg [SW-1:0] p3_slot_reg;
    reg [SH_W-1:0] p3_sh_reg;
    reg [CI_W-1:0] p3_ci_reg;
    reg [RS_W-1:0] p3_rs_reg;
    reg p4_valid_reg;
    reg [SW-1:0] p4_slot_reg;
    reg [SH_W-1:0] p4_sh_reg;
    reg [CI_W-1:0] p4_ci_reg;

    wire [QPN_W-1:0] p1_qpn = s_sh[`OMR_SH_QPN_LSB+:QPN_W];
    wire [QPN_W-1:0] p2_qpn = p2_sh_reg[`OMR_SH_QPN_LSB+:QPN_W];
    wire [QPN_W-1:0] p3_qpn = p3_sh_reg[`OMR_SH_QPN_LSB+:QPN_W];
    wire [QPN_W-1:0] p4_qpn = p4_sh_reg[`OMR_SH_QPN_LSB+:QPN_W];

    wire p4_retire;
    wire p4_free = !p4_valid_reg || p4_retire;
    wire p3_wait;  // P3 waits for its receive-WQE fetch
    wire p3_adv = p3_valid_reg && p4_free && !p3_wait;
    wire p3_free = !p3_valid_reg || p3_adv;
    wire p2_adv = p2_valid_reg && p3_free;
    wire p2_free = !p2_valid_reg || p2_adv;
    // Same-QP hazard: the older entry's write-back must be in the forwarding table first
    wire             p1_hazard = (p2_valid_reg && (p2_qpn == p1_qpn)) ||
                                 (p3_valid_reg && (p3_qpn == p1_qpn)) ||
                                 (p4_valid_reg && (p4_qpn == p1_qpn));
    wire p1_adv = p1_valid_reg && !p1_hazard && p2_free;

    assign m_load_ready = !p1_valid_reg || p1_adv;
    assign m_lk_qpn     = p1_qpn;
    assign m_lk_slot    = p1_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            p1_valid_reg <= 1'b0;
            p2_valid_reg <= 1'b0;
            p3_valid_reg <= 1'b0;
            p4_valid_reg <= 1'b0;
        end else begin
            if (m_load_ready) begin
                p1_valid_reg <= s_load;
            end
            if (p2_free) begin
                p2_valid_reg <= p1_adv;
            end
            if (p3_free) begin
                p3_valid_reg <= p2_adv;
            end
            if (p4_free) begin
                p4_valid_reg <= p3_adv;
            end
        end
    end

    always @(posedge clk) begin
        if (s_load && m_load_ready) begin
            p1_slot_reg <= s_load_slot;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // P1 -> P2: state selection
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (p1_adv) begin
            p2_slot_reg <= p1_slot_reg;
            p2_sh_reg   <= s_sh;
            p2_ci_reg   <= s_ci;
            p2_rs_reg   <= s_lk_hit ? s_lk_state : s_rs;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // P2: PSN class, window, bitmap bit, trailing ones
    // ---------------------------------------------------------------------------------------------
    wire [`OMR_PSN_W-1:0] p2_psn = p2_sh_reg[`OMR_SH_PSN_LSB+:`OMR_PSN_W];
    wire [`OMR_PSN_W-1:0] p2_epsn = p2_rs_reg[`OMR_RS_EPSN_LSB+:`OMR_PSN_W];
    wire [BM_W-1:0] p2_bitmap = p2_rs_reg[`OMR_RS_BITMAP_LSB+:BM_W];
    wire [`OMR_PSN_W-1:0] p2_d = p2_psn - p2_epsn;
    wire p2_expected = (p2_d == {`OMR_PSN_W{1'b0}});
    wire p2_dup = p2_d[`OMR_PSN_W-1];
    wire                  p2_in_win = !p2_dup && !p2_expected &&
                                      ((p2_d[`OMR_PSN_W-1:7] == {(`OMR_PSN_W - 7) {1'b0}}) ||
                                       (p2_d == 24'd128));
    wire [6:0] p2_bit_idx = p2_d[6:0] - 1'b1;
    wire p2_bit_set = p2_bitmap[p2_bit_idx];
    wire p2_zero_found;
    wire [6:0] p2_zero_idx;
    wire [BM_W-1:0] unused_zero_onehot;

    omr_prio_enc #(
        .N        (BM_W),
        .MSB_FIRST(0)
    ) u_trailing_ones (
        .in        (~p2_bitmap),
        .out_valid (p2_zero_found),
        .out_idx   (p2_zero_idx),
        .out_onehot(unused_zero_onehot)
    );

    // Request checks (Transport, refused requests, steps 2 to 5). The opcode sequence and message
    // length need the open message and apply at epsn only; MTU and address checks need none.
    wire [7:0] p2_op = p2_sh_reg[`OMR_SH_OPCODE_LSB+:8];
    wire [`OMR_PKT_LEN_W-1:0] p2_plen = p2_sh_reg[`OMR_SH_PLEN_LSB+:`OMR_PKT_LEN_W];
    wire [`OMR_MSG_LEN_W-1:0] p2_msg_len = p2_sh_reg[`OMR_SH_MSG_LEN_LSB+:`OMR_MSG_LEN_W];
    wire [`OMR_ADDR_W-1:0] p2_raddr = p2_sh_reg[`OMR_SH_RADDR_LSB+:`OMR_ADDR_W];
    wire p2_raddr_hi = p2_sh_reg[`OMR_SH_RADDR_HI_LSB];
    wire [`OMR_MTU_CODE_W-1:0] p2_mtu_code = p2_ci_reg[`OMR_CI_MTU_LSB+:`OMR_MTU_CODE_W];
    wire [`OMR_MSG_STATE_W-1:0] p2_msg = p2_rs_reg[`OMR_RS_MSG_STATE_LSB+:`OMR_MSG_STATE_W];
    wire [`OMR_MSG_LEN_W-1:0] p2_roff = p2_rs_reg[`OMR_RS_RECV_OFF_LSB+:`OMR_MSG_LEN_W];
    wire p2_write = (p2_op <= `OMR_OP_WRITE_ONLY_IMM);
    wire p2_send = (p2_op >= `OMR_OP_SEND_FIRST) && (p2_op <= `OMR_OP_SEND_ONLY_IMM);
    wire p2_first = (p2_op == `OMR_OP_WRITE_FIRST) || (p2_op == `OMR_OP_SEND_FIRST);
    wire p2_middle = (p2_op == `OMR_OP_WRITE_MIDDLE) || (p2_op == `OMR_OP_SEND_MIDDLE);
    wire        p2_last = (p2_op == `OMR_OP_WRITE_LAST) || (p2_op == `OMR_OP_WRITE_LAST_IMM) ||
                          (p2_op == `OMR_OP_SEND_LAST) || (p2_op == `OMR_OP_SEND_LAST_IMM);
    wire        p2_only = (p2_op == `OMR_OP_WRITE_ONLY) || (p2_op == `OMR_OP_WRITE_ONLY_IMM) ||
                          (p2_op == `OMR_OP_SEND_ONLY) || (p2_op == `OMR_OP_SEND_ONLY_IMM);
    wire p2_rwqe_valid = p2_rs_reg[`OMR_RS_RWQE_VALID_LSB];
    // MTU = 128 << code, in MTU_W bits so that every code is representable
    localparam integer MTU_W = 15;
    wire [MTU_W-1:0] p2_mtu = {{(MTU_W - 8) {1'b0}}, 8'd128} << p2_mtu_code;
    wire [MTU_W-1:0] p2_plen_w = {{(MTU_W - `OMR_PKT_LEN_W) {1'b0}}, p2_plen};
    wire p2_mtu_bad = (p2_plen_w > p2_mtu) || ((p2_first || p2_middle) && (p2_plen_w != p2_mtu));
    // Message length: first and middle leave room for their MTU, last and only end the message
    localparam integer LEN_PAD = `OMR_MSG_LEN_W + 1 - MTU_W;
    wire [`OMR_MSG_LEN_W:0] p2_roff_plen = {1'b0, p2_roff} + {{LEN_PAD{1'b0}}, p2_plen_w};
    wire [`OMR_MSG_LEN_W:0] p2_len_w = {1'b0, p2_msg_len};
    wire p2_len_end_bad = (p2_roff_plen != p2_len_w);
    wire p2_len_room_bad = (p2_roff_plen > p2_len_w);
    wire p2_len_only_bad = ({{LEN_PAD{1'b0}}, p2_plen_w} != p2_len_w);
    wire p2_tracked = (p2_msg != `OMR_MSG_RESYNC);
    // Messages up to 2^31 bytes (the requirements' 2 GB)
    wire p2_len_big = p2_msg_len[`OMR_MSG_LEN_W-1] && (p2_msg_len[`OMR_MSG_LEN_W-2:0] != 31'd0);
    // A Send packet's offset (the remote address field) equals the bytes already received
    wire p2_off_bad = p2_send && (p2_raddr != {{(`OMR_ADDR_W - `OMR_MSG_LEN_W) {1'b0}}, p2_roff});
    wire        p2_len_bad = p2_tracked && (p2_len_big || p2_off_bad ||
                                            ((p2_first || p2_middle) && p2_len_room_bad) ||
                                            (p2_last && p2_len_end_bad) ||
                                            (p2_only && p2_len_only_bad));
    wire        p2_seq_bad = ((p2_msg == `OMR_MSG_NONE) && (p2_middle || p2_last)) ||
                             ((p2_msg == `OMR_MSG_WRITE) && (p2_first || p2_only || p2_send)) ||
                             ((p2_msg == `OMR_MSG_SEND) && (p2_first || p2_only || !p2_send));
    // Ready-to-send: the context's state, and no scatter error of the QP
    wire p2_rts = (p2_ci_reg[`OMR_CI_STATE_LSB+:`OMR_QPS_W] == `OMR_QPS_RTS) &&
                  !p2_rs_reg[`OMR_RS_RSP_ERR_LSB];
    // A Send middle or last packet needs the receive WQE bound by its first packet, and its
    // offset must be the bound slot's message position (the bytes of the message placed so far)
    // with its payload inside the receive buffer: in every message state (also while
    // resynchronizing: a Send is never placed out of sequence), so the SGE walk stays inside
    // SGEs 0 to nsge - 1. A Send first or only packet starts at offset 0 (its size against the
    // buffer is checked when its receive WQE is fetched, in P3).
    assign m_b_slot   = p2_rs_reg[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W];
    assign m_p2_valid = p2_valid_reg;
    assign m_p2_qpn   = p2_qpn;
    assign m_p2_bound = p2_rwqe_valid;
    assign m_p2_rts   = p2_rts;
    wire [`OMR_ADDR_W-1:0] p2_b_pos = {{(`OMR_ADDR_W - 37) {1'b0}}, s_b_pos};
    // The end is summed from the offset field (registered), not the position read through the
    // slot mux: a packet whose offset differs from the position is refused anyway
    wire [37:0] p2_b_end = {1'b0, p2_raddr[36:0]} + {{(38 - `OMR_PKT_LEN_W) {1'b0}}, p2_plen};
    wire p2_b_over = (p2_b_end > {1'b0, s_b_total});
    wire p2_cont = p2_send && (p2_middle || p2_last);
    wire p2_nowqe_bad = p2_cont && (!p2_rwqe_valid || (p2_raddr != p2_b_pos) || p2_b_over);
    wire p2_start_bad = p2_send && (p2_first || p2_only) && (p2_raddr != {`OMR_ADDR_W{1'b0}});
    // Address width: bits 63:48 zero and the payload's last byte within the 48-bit space
    localparam integer ADDR_PAD = `OMR_ADDR_W + 1 - `OMR_PKT_LEN_W;
    wire [`OMR_PKT_LEN_W-1:0] p2_plen_less1 = p2_plen - 1'b1;
    wire [`OMR_ADDR_W:0] p2_addr_end = {1'b0, p2_raddr} + {{ADDR_PAD{1'b0}}, p2_plen_less1};
    wire p2_has_data = (p2_plen != {`OMR_PKT_LEN_W{1'b0}});
    wire p2_addr_bad = p2_write && p2_has_data && (p2_raddr_hi || p2_addr_end[`OMR_ADDR_W]);

    // RDMA Read hand-off: checks of a READ_REQ (Transport, refused requests) and its response
    // count n = ceil(L / MTU), 1 for L = 0 (Transport, RDMA Read)
    wire p2_rd_open = (p2_msg == `OMR_MSG_WRITE) || (p2_msg == `OMR_MSG_SEND);
    wire p2_rd_inv = p2_has_data || p2_len_big || p2_rd_open;
    localparam integer RD_PAD = `OMR_ADDR_W + 1 - `OMR_MSG_LEN_W;
    wire [`OMR_ADDR_W:0] p2_rd_end = {1'b0, p2_raddr} + {{RD_PAD{1'b0}}, p2_msg_len};
    wire p2_rd_len0 = (p2_msg_len == {`OMR_MSG_LEN_W{1'b0}});
    wire p2_rd_acc = !p2_rd_len0 && (p2_raddr_hi || (p2_rd_end[`OMR_ADDR_W] &&
                                     (p2_rd_end[`OMR_ADDR_W-1:0] != {`OMR_ADDR_W{1'b0}})));
    wire [`OMR_MSG_LEN_W:0] p2_rd_round = {1'b0, p2_msg_len} +
        {{(`OMR_MSG_LEN_W + 1 - MTU_W) {1'b0}}, p2_mtu} - 1'b1;
    wire [`OMR_MSG_LEN_W:0] p2_rd_quot = p2_rd_round >> (3'd7 + {1'b0, p2_mtu_code});
    wire [`OMR_PSN_W-1:0] p2_rd_cnt = p2_rd_len0 ?
        {{(`OMR_PSN_W - 1) {1'b0}}, 1'b1} : p2_rd_quot[`OMR_PSN_W-1:0];
    wire [`OMR_MSG_LEN_W-`OMR_PSN_W:0] unused_rd_quot = p2_rd_quot[`OMR_MSG_LEN_W:`OMR_PSN_W];

    reg p3_seq_bad_reg;
    reg p3_mtu_bad_reg;
    reg p3_len_bad_reg;
    reg p3_addr_bad_reg;
    reg p3_nowqe_bad_reg;
    reg p3_start_bad_reg;
    reg p3_first_reg;
    reg p3_middle_reg;
    reg p3_rd_inv_reg;
    reg p3_rd_acc_reg;
    reg [`OMR_PSN_W-1:0] p3_rd_cnt_reg;
    reg [`OMR_MSG_LEN_W-1:0] p3_roff_plen_reg;

    reg p3_expected_reg;
    reg p3_dup_reg;
    reg p3_in_win_reg;
    reg [6:0] p3_bit_idx_reg;
    reg p3_bit_set_reg;
    reg [7:0] p3_cto_reg;

    always @(posedge clk) begin
        if (p2_adv) begin
            p3_slot_reg      <= p2_slot_reg;
            p3_sh_reg        <= p2_sh_reg;
            p3_ci_reg        <= p2_ci_reg;
            p3_rs_reg        <= p2_rs_reg;
            p3_expected_reg  <= p2_expected;
            p3_dup_reg       <= p2_dup;
            p3_in_win_reg    <= p2_in_win;
            p3_bit_idx_reg   <= p2_bit_idx;
            p3_bit_set_reg   <= p2_bit_set;
            p3_cto_reg       <= p2_zero_found ? {1'b0, p2_zero_idx} : BM_ALL;
            p3_seq_bad_reg   <= p2_seq_bad;
            p3_mtu_bad_reg   <= p2_mtu_bad;
            p3_len_bad_reg   <= p2_len_bad;
            p3_addr_bad_reg  <= p2_addr_bad;
            p3_nowqe_bad_reg <= p2_nowqe_bad;
            p3_start_bad_reg <= p2_start_bad;
            p3_first_reg     <= p2_first;
            p3_middle_reg    <= p2_middle;
            p3_roff_plen_reg <= p2_roff_plen[`OMR_MSG_LEN_W-1:0];
            p3_rd_inv_reg    <= p2_rd_inv;
            p3_rd_acc_reg    <= p2_rd_acc;
            p3_rd_cnt_reg    <= p2_rd_cnt;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // P3: decisions
    // ---------------------------------------------------------------------------------------------
    wire s3_timer = p3_sh_reg[`OMR_SH_TIMER_LSB];
    wire [7:0] s3_op = p3_sh_reg[`OMR_SH_OPCODE_LSB+:8];
    wire s3_ack_req = p3_sh_reg[`OMR_SH_ACKREQ_LSB];
    wire [`OMR_PKT_LEN_W-1:0] s3_plen = p3_sh_reg[`OMR_SH_PLEN_LSB+:`OMR_PKT_LEN_W];
    wire [`OMR_MSG_LEN_W-1:0] s3_msg_len = p3_sh_reg[`OMR_SH_MSG_LEN_LSB+:`OMR_MSG_LEN_W];
    wire s3_has_data = (s3_plen != {`OMR_PKT_LEN_W{1'b0}});
    wire s3_rsp_err = p3_rs_reg[`OMR_RS_RSP_ERR_LSB];
    wire s3_rts_ctx = (p3_ci_reg[`OMR_CI_STATE_LSB+:`OMR_QPS_W] == `OMR_QPS_RTS);
    // A QP whose scatter write failed is served like a QP out of the ready-to-send state
    wire s3_rts = s3_rts_ctx && !s3_rsp_err;
    wire s3_sr = p3_ci_reg[`OMR_CI_RETX_LSB];
    wire [`OMR_SEG_IDX_W-1:0] s3_rq_pi = p3_ci_reg[`OMR_CI_RQ_PI_LSB+:`OMR_SEG_IDX_W];
    wire [4:0] s3_min_rnr = p3_ci_reg[`OMR_CI_MIN_RNR_LSB+:5];
    wire s3_write_op = (s3_op <= `OMR_OP_WRITE_ONLY_IMM);
    wire s3_send = (s3_op >= `OMR_OP_SEND_FIRST) && (s3_op <= `OMR_OP_SEND_ONLY_IMM);
    wire s3_served = s3_write_op || s3_send;
    wire s3_imm = (s3_op == `OMR_OP_WRITE_LAST_IMM) || (s3_op == `OMR_OP_WRITE_ONLY_IMM);
    wire s3_send_imm = (s3_op == `OMR_OP_SEND_LAST_IMM) || (s3_op == `OMR_OP_SEND_ONLY_IMM);
    wire s3_send_first = (s3_op == `OMR_OP_SEND_FIRST);
    wire s3_send_only = (s3_op == `OMR_OP_SEND_ONLY) || (s3_op == `OMR_OP_SEND_ONLY_IMM);
    wire s3_send_last = (s3_op == `OMR_OP_SEND_LAST) || (s3_op == `OMR_OP_SEND_LAST_IMM);
    wire s3_last = (s3_op == `OMR_OP_WRITE_LAST) || (s3_op == `OMR_OP_WRITE_LAST_IMM) ||
                   (s3_op == `OMR_OP_WRITE_ONLY) || (s3_op == `OMR_OP_WRITE_ONLY_IMM) ||
                   s3_send_last || s3_send_only;
    // Opcodes that consume a receive WQE: a Send's first or only packet, a Write with
    // immediate's last or only packet
    wire s3_opens = s3_send_first || s3_send_only || s3_imm;

    wire [`OMR_PSN_W-1:0] s3_epsn = p3_rs_reg[`OMR_RS_EPSN_LSB+:`OMR_PSN_W];
    wire [`OMR_MSN_W-1:0] s3_rmsn = p3_rs_reg[`OMR_RS_RMSN_LSB+:`OMR_MSN_W];
    wire [`OMR_SEG_IDX_W-1:0] s3_rq_ci = p3_rs_reg[`OMR_RS_RQ_CI_LSB+:`OMR_SEG_IDX_W];
    wire [7:0] s3_pend = p3_rs_reg[`OMR_RS_ACK_PEND_LSB+:8];
    wire s3_nak_sent = p3_rs_reg[`OMR_RS_NAK_SENT_LSB];
    wire s3_refused = p3_rs_reg[`OMR_RS_REFUSED_LSB];
    wire s3_rwqe_valid = p3_rs_reg[`OMR_RS_RWQE_VALID_LSB];
    wire [`OMR_RWQE_SLOT_W-1:0] s3_rwqe_slot = p3_rs_reg[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W];
    wire [BM_W-1:0] s3_bitmap = p3_rs_reg[`OMR_RS_BITMAP_LSB+:BM_W];

    // Entry kinds (exactly one is set for a valid entry)
    wire k_serr = s3_timer && (s3_op == `OMR_RESP_INT_SERR);
    // A receive-WQE slot check (the slot in the PSN field)
    wire k_chk = s3_timer && (s3_op == `OMR_RESP_INT_CHK);
    wire k_timer = s3_timer && !k_serr && !k_chk;
    wire k_state = !s3_timer && !s3_rts;
    wire k_dup = !s3_timer && s3_rts && p3_dup_reg;
    wire k_ooo = !s3_timer && s3_rts && !p3_dup_reg && !p3_expected_reg;
    wire k_exp = !s3_timer && s3_rts && p3_expected_reg;
    // A scatter error seen for the first time: NAK remote operational error, mark the QP,
    // report it. Not conditioned on the ready-to-send state: the completion unit may already
    // have set the error state (a receive-WQE fetch error of the QP, another error path); only
    // a QP created again meanwhile (reset or init) is left alone.
    wire [`OMR_QPS_W-1:0] s3_state = p3_ci_reg[`OMR_CI_STATE_LSB+:`OMR_QPS_W];
    wire s3_live = (s3_state == `OMR_QPS_RTS) || (s3_state == `OMR_QPS_ERROR);
    wire k_serr_new = k_serr && s3_live && !s3_rsp_err;
    // Slot check: a slot the QP owns but its state no longer names (the QP was created again)
    // is released; one it names while the QP is out of the ready-to-send state (the transport
    // ended the message: the QP is in the error state, or being created again) is taken back:
    // its receive WQE completes with WR_FLUSH_ERR. The context is not written (a QP out of the
    // ready-to-send state gets no context change). A slot of a ready-to-send QP's open message
    // is never taken back, however long the message waits.
    wire [`OMR_RWQE_SLOT_W-1:0] chk_slot = p3_sh_reg[`OMR_SH_PSN_LSB+:`OMR_RWQE_SLOT_W];
    wire chk_named = p3_rs_reg[`OMR_RS_RWQE_VALID_LSB] &&
                     (p3_rs_reg[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W] == chk_slot);
    wire k_chk_rel = k_chk && s_q3_own && !chk_named;
    wire k_chk_end = k_chk && s_q3_own && chk_named && !s3_rts;
    // Expected-packet outcomes. k_inv: refused (Transport, refused requests): an opcode not
    // served, or a packet failing a request check (a Read request its own checks); the NAK is
    // remote access error when only the address check fails, else invalid request.
    wire chk_inv = p3_seq_bad_reg || p3_mtu_bad_reg || p3_len_bad_reg || p3_nowqe_bad_reg ||
                   p3_start_bad_reg;
    wire chk_bad = chk_inv || p3_addr_bad_reg;
    // RDMA Read hand-off: a READ_REQ has its own checks; accepted only with room in the table
    // (else an RNR NAK); a duplicate READ_REQ goes to the table instead of an ACK
    wire s3_read = (s3_op == `OMR_OP_READ_REQ);
    wire rd_bad = p3_rd_inv_reg || p3_rd_acc_reg;
    wire k_rd_full = k_exp && s3_read && !rd_bad && !s_rdreq_room;
    wire k_rd_acc = k_exp && s3_read && !rd_bad && s_rdreq_room;
    wire k_rd_dup = k_dup && s3_read;
    wire k_dup_ack = k_dup && !s3_read;
    wire k_inv = k_exp && (s3_read ? rd_bad : (!s3_served || chk_bad));
    wire k_inv_acc = k_exp && (s3_read ? (!p3_rd_inv_reg && p3_rd_acc_reg) :
                               (s3_write_op && !chk_inv && p3_addr_bad_reg));
    // Receive WQE: none posted, or no free slot, is an RNR NAK; else P3 fetches it and waits
    wire k_cons = k_exp && s3_served && !chk_bad && s3_opens;
    wire have_wqe = (s3_rq_ci != s3_rq_pi);

    localparam [1:0] F_IDLE = 2'd0;
    localparam [1:0] F_WAIT = 2'd1;
    localparam [1:0] F_DONE = 2'd2;

    reg [1:0] fst_reg;
    reg [`OMR_RWQE_SLOT_W-1:0] fd_slot_reg;
    reg [2:0] fd_nseg_reg;
    reg fd_err_reg;
    reg fd_len_err_reg;

    reg pf_used_reg;
    // Next-WQE prefetch, one entry: the WQE at the rq_ci that the newest consumption of the QP
    // in nx_qpn left. It serves only the QP's current life: an entry of that QP in P3 with
    // another rq_ci, or out of the ready-to-send state, finds it stale (nx_drop), and a QP
    // created again starts at rq_ci 0, an index the register never holds (no next-WQE prefetch
    // is made for index 0), so the first entry of the new life to reach P3 finds it stale
    // before any consumption of that life can move rq_ci to its index. A fetch still in flight
    // is judged the same way, as the register is loaded when the fetch is requested. A stale
    // entry is released, and so is an unused one when a receive WQE finds no free slot, so the
    // register never keeps a slot from a packet that needs one.
    reg nx_valid_reg;
    reg [QPN_W-1:0] nx_qpn_reg;
    reg [`OMR_SEG_IDX_W-1:0] nx_idx_reg;
    reg [`OMR_RWQE_SLOT_W-1:0] nx_slot_reg;
    reg nx_used_reg;
    reg nx_drop_reg;
    wire nx_live = nx_valid_reg && !nx_drop_reg;
    wire nx_qp = (nx_qpn_reg == p3_qpn);
    wire pf_hit = s_pf_valid && (s_pf_idx == s3_rq_ci);
    wire nx_hit = nx_live && !pf_hit && nx_qp && (nx_idx_reg == s3_rq_ci);
    wire pre_hit = pf_hit || nx_hit;
    wire no_slot = (fst_reg == F_IDLE) && !pre_hit && !s_fq_ready;
    // An RNR NAK: no receive WQE (or no slot), or a Read with the read-request table full
    wire k_rnr = (k_cons && (!have_wqe || no_slot)) || k_rd_full;
    wire fetched = k_cons && have_wqe && (fst_reg == F_DONE);
    wire k_ferr = fetched && fd_err_reg;
    wire k_lenerr = fetched && !fd_err_reg && fd_len_err_reg && s3_send;
    wire k_acc = k_exp && s3_served && !chk_bad && !k_rnr && !k_ferr && !k_lenerr;
    wire f_start = p3_valid_reg && k_cons && have_wqe && (fst_reg == F_IDLE);

    assign p3_wait    = p3_valid_reg && k_cons && have_wqe && !no_slot && (fst_reg != F_DONE);
    assign m_fq_valid = f_start && !pre_hit;
    assign m_fq_base  = p3_ci_reg[`OMR_CI_RQ_BASE_LSB+:`OMR_ADDR_W];
    assign m_fq_log   = p3_ci_reg[`OMR_CI_RQ_LOG_LSB+:4];
    assign m_fq_idx   = s3_rq_ci;
    assign m_fq_pi    = s3_rq_pi;
    assign m_q_slot   = fd_slot_reg;
    // A prefetch for another RQ index (an earlier packet of the QP consumed a WQE after this
    // entry's context was read) or for an entry that consumes none is released
    wire [`OMR_SEG_IDX_W-1:0] rq_ci_adv = s3_rq_ci + {{(`OMR_SEG_IDX_W - 3) {1'b0}}, fd_nseg_reg};
    wire                      own_rel = p3_adv && s_pf_valid && !pf_used_reg;
    // After a consumption, the next WQE of the QP if one is posted and its index is not 0; the
    // entry it replaces is released, unless the release port is taken by this entry's own
    // unused prefetch
    wire                      nx_old = nx_valid_reg && !nx_used_reg;
    wire                      took = fetched && (k_acc || k_lenerr);
    wire                      nx_idx_ok = (rq_ci_adv != {`OMR_SEG_IDX_W{1'b0}});

    assign m_nx_valid = p3_adv && took && (rq_ci_adv != s3_rq_pi) && nx_idx_ok &&
                        !(own_rel && nx_old);
    assign m_nx_idx = rq_ci_adv;

    wire nx_take = m_nx_valid && s_nx_ready;
    // Stale: an entry of the register's QP in P3 that is not at its index, or whose QP is out
    // of the ready-to-send state (neither can use it: exclusive with nx_hit). Pressure: the
    // P3 entry found no free slot (its RNR NAK) while the register holds one unused.
    wire nx_stale = p3_valid_reg && nx_live && !nx_used_reg && nx_qp &&
                    ((nx_idx_reg != s3_rq_ci) || !s3_rts);
    wire nx_press = p3_adv && k_cons && have_wqe && no_slot && nx_live && !nx_used_reg;
    // A stale entry is released in a cycle the release port is free; a new entry's load
    // releases it itself
    wire nx_drop_go = nx_drop_reg && !own_rel && !nx_take;

    assign m_rel_valid = own_rel || (nx_take && nx_old) || nx_drop_go;
    assign m_rel_slot  = own_rel ? s_pf_slot : nx_slot_reg;
    assign m_p3_adv    = p3_adv;
    assign m_p3_slot   = p3_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            fst_reg     <= F_IDLE;
            pf_used_reg <= 1'b0;
        end else if (p3_adv) begin
            fst_reg     <= F_IDLE;
            pf_used_reg <= 1'b0;
        end else if (f_start && (pre_hit || s_fq_ready)) begin
            fst_reg     <= F_WAIT;
            pf_used_reg <= pf_hit;
        end else if ((fst_reg == F_WAIT) && s_q_rdy) begin
            fst_reg <= F_DONE;
        end
    end

    // The Send message, and the first packet's payload, must fit in the receive WQE's SGEs
    always @(posedge clk) begin
        if (f_start) begin
            fd_slot_reg <= pf_hit ? s_pf_slot : (nx_hit ? nx_slot_reg : s_fq_slot);
        end
        if ((fst_reg == F_WAIT) && s_q_rdy) begin
            fd_nseg_reg <= s_q_nseg;
            fd_err_reg <= s_q_err;
            fd_len_err_reg <= ({5'd0, s3_msg_len} > s_q_total) ||
                              ({{(37 - `OMR_PKT_LEN_W) {1'b0}}, s3_plen} > s_q_total);
        end
    end


    // The next-WQE entry: used by the P3 entry that hits it (nx_used until it leaves P3), set by
    // an accepted next-WQE prefetch, marked stale (nx_drop) until its release; a load overrides
    always @(posedge clk) begin
        if (rst) begin
            nx_valid_reg <= 1'b0;
            nx_used_reg  <= 1'b0;
            nx_drop_reg  <= 1'b0;
        end else begin
            if (f_start && nx_hit) begin
                nx_used_reg <= 1'b1;
            end
            if (p3_adv) begin
                nx_used_reg <= 1'b0;
                if (nx_used_reg) begin
                    nx_valid_reg <= 1'b0;
                end
            end
            if (nx_stale || nx_press) begin
                nx_drop_reg <= 1'b1;
            end
            if (nx_drop_go) begin
                nx_valid_reg <= 1'b0;
                nx_drop_reg  <= 1'b0;
            end
            if (nx_take) begin
                nx_valid_reg <= 1'b1;
                nx_drop_reg  <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (nx_take) begin
            nx_qpn_reg  <= p3_qpn;
            nx_idx_reg  <= rq_ci_adv;
            nx_slot_reg <= s_fq_slot;
        end
    end

    // Newest consumption: the QP and its rq_ci after it (the filter applies it only to contexts
    // read before its write-back)
    reg                       lc_valid_reg;
    reg  [         QPN_W-1:0] lc_qpn_reg;
    reg  [`OMR_SEG_IDX_W-1:0] lc_ci_reg;
    wire                      lc_take = p3_adv && took;

    always @(posedge clk) begin
        if (rst) begin
            lc_valid_reg <= 1'b0;
        end else if (lc_take) begin
            lc_valid_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (lc_take) begin
            lc_qpn_reg <= p3_qpn;
            lc_ci_reg  <= rq_ci_adv;
        end
    end

    assign m_nxh_valid = nx_live;
    assign m_nxh_qpn   = nx_qpn_reg;
    assign m_nxh_idx   = nx_idx_reg;
    assign m_lc_take   = lc_take;
    assign m_lc_valid  = lc_valid_reg;
    assign m_lc_qpn    = lc_qpn_reg;
    assign m_lc_ci     = lc_ci_reg;

    // Out-of-sequence packet placed under selective repeat: a Write packet that does not
    // complete a message with immediate (its CQE needs the whole message in order), not one
    // failing its own MTU or address check, and none while the QP has a refused request pending
    wire         k_sr_place = k_ooo && s3_sr && p3_in_win_reg && !p3_bit_set_reg && s3_write_op &&
                              !s3_imm && !p3_mtu_bad_reg && !p3_addr_bad_reg && !s3_refused;
    // Open message after an accepted packet: a filled selective-repeat gap moved epsn past
    // packets whose opcodes were not seen in order (resynchronize); else first opens, middle
    // keeps, last and only close
    wire [`OMR_MSG_STATE_W-1:0] s3_msg = p3_rs_reg[`OMR_RS_MSG_STATE_LSB+:`OMR_MSG_STATE_W];
    reg [`OMR_MSG_STATE_W-1:0] acc_msg;
    reg [`OMR_MSG_LEN_W-1:0] acc_roff;

    always @* begin
        acc_msg  = `OMR_MSG_NONE;
        acc_roff = {`OMR_MSG_LEN_W{1'b0}};
        if (p3_cto_reg != 8'd0) begin
            acc_msg = `OMR_MSG_RESYNC;
        end else if (p3_first_reg) begin
            acc_msg  = s3_send ? `OMR_MSG_SEND : `OMR_MSG_WRITE;
            acc_roff = p3_roff_plen_reg;
        end else if (p3_middle_reg) begin
            acc_msg  = s3_msg;
            acc_roff = p3_roff_plen_reg;
        end
    end

    // Accepted in order: epsn moves past this PSN and the consecutive received PSNs after it;
    // acc_last is the newest in-order PSN (both sums from epsn, in parallel)
    wire [`OMR_PSN_W-1:0] acc_last = s3_epsn + {{(`OMR_PSN_W - 8) {1'b0}}, p3_cto_reg};
    wire [`OMR_PSN_W-1:0] acc_epsn = s3_epsn + {{(`OMR_PSN_W - 8) {1'b0}}, p3_cto_reg} + 1'b1;
    wire [BM_W-1:0] acc_bitmap = (s3_bitmap >> p3_cto_reg) >> 1;
    wire [7:0] acc_pend = (s3_pend == 8'hFF) ? 8'hFF : (s3_pend + 1'b1);
    wire [7:0] count_limit = (cfg_ack_coalesce_count == 8'd0) ? 8'd1 : cfg_ack_coalesce_count;
    // ACK at once: requested, count reached, or a selective-repeat gap was just filled
    wire acc_ack = s3_ack_req || (acc_pend >= count_limit) || (p3_cto_reg != 8'd0);
    wire timer_on = (cfg_ack_coalesce_timer != 16'd0);

    // RDMA Read hand-off: the bitmap after the Read's response PSNs (Transport, RDMA Read)
    wire rd_cnt_big = (p3_rd_cnt_reg[`OMR_PSN_W-1:7] != {(`OMR_PSN_W - 7) {1'b0}});
    wire [BM_W-1:0] rd_bitmap = rd_cnt_big ? {BM_W{1'b0}} : (s3_bitmap >> p3_rd_cnt_reg[6:0]);

    reg [RS_W-1:0] s3_rs_next;
    reg s3_write;
    reg s3_ack;
    reg [7:0] s3_synd;
    reg [23:0] s3_ack_psn;
    reg s3_tmr;

    // Next responder state and write-back
    always @* begin
        s3_rs_next = p3_rs_reg;
        s3_write   = 1'b0;
        if (k_timer && s3_rts && (s3_pend != 8'd0)) begin
            s3_rs_next[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
            s3_write                            = 1'b1;
        end
        if (k_dup_ack || k_inv || k_rnr || k_ferr || k_lenerr || k_serr_new) begin
            s3_rs_next[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
            s3_write                            = 1'b1;
        end
        // An RNR NAK starts a NAK episode: no sequence NAK for the packets behind it (the
        // read-request table's RNR NAK too)
        if (k_rnr) begin
            s3_rs_next[`OMR_RS_NAK_SENT_LSB] = 1'b1;
        end
        // Refused: the open message stays as it was; later out-of-sequence packets are neither
        // placed nor NAKed until an accept at epsn. A length error consumes the receive WQE.
        if (k_inv || k_lenerr || k_ferr) begin
            s3_rs_next[`OMR_RS_NAK_SENT_LSB] = 1'b1;
            s3_rs_next[`OMR_RS_REFUSED_LSB]  = 1'b1;
        end
        if (k_lenerr) begin
            s3_rs_next[`OMR_RS_RQ_CI_LSB+:`OMR_SEG_IDX_W] = rq_ci_adv;
        end
        // A failed receive-WQE fetch or scatter write: the QP is dropped from now on
        if (k_ferr || k_serr_new) begin
            s3_rs_next[`OMR_RS_RSP_ERR_LSB]  = 1'b1;
            s3_rs_next[`OMR_RS_NAK_SENT_LSB] = 1'b1;
        end
        if (k_serr_new) begin
            s3_rs_next[`OMR_RS_RWQE_VALID_LSB] = 1'b0;
        end
        if (k_ooo) begin
            if (k_sr_place) begin
                s3_rs_next[`OMR_RS_BITMAP_LSB+p3_bit_idx_reg] = 1'b1;
                if (s3_last) begin
                    s3_rs_next[`OMR_RS_RMSN_LSB+:`OMR_MSN_W] = s3_rmsn + 1'b1;
                end
            end
            if (!s3_nak_sent && !s3_refused) begin
                s3_rs_next[`OMR_RS_NAK_SENT_LSB]    = 1'b1;
                s3_rs_next[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
            end
            s3_write = k_sr_place || (!s3_nak_sent && !s3_refused);
        end
        if (k_acc) begin
            s3_rs_next[`OMR_RS_EPSN_LSB+:`OMR_PSN_W]            = acc_epsn;
            s3_rs_next[`OMR_RS_BITMAP_LSB+:BM_W]                = acc_bitmap;
            s3_rs_next[`OMR_RS_NAK_SENT_LSB]                    = 1'b0;
            s3_rs_next[`OMR_RS_REFUSED_LSB]                     = 1'b0;
            s3_rs_next[`OMR_RS_ACK_PEND_LSB+:8]                 = acc_ack ? 8'd0 : acc_pend;
            s3_rs_next[`OMR_RS_MSG_STATE_LSB+:`OMR_MSG_STATE_W] = acc_msg;
            s3_rs_next[`OMR_RS_RECV_OFF_LSB+:`OMR_MSG_LEN_W]    = acc_roff;
            if (s3_last) begin
                s3_rs_next[`OMR_RS_RMSN_LSB+:`OMR_MSN_W] = s3_rmsn + 1'b1;
            end
            // The RQ index moves by the receive WQE's own segment count
            if (s3_opens) begin
                s3_rs_next[`OMR_RS_RQ_CI_LSB+:`OMR_SEG_IDX_W] = rq_ci_adv;
            end
            if (s3_send_first) begin
                s3_rs_next[`OMR_RS_RWQE_VALID_LSB]                  = 1'b1;
                s3_rs_next[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W] = fd_slot_reg;
            end
            if (s3_send_last) begin
                s3_rs_next[`OMR_RS_RWQE_VALID_LSB] = 1'b0;
            end
            s3_write = 1'b1;
        end
        // RDMA Read hand-off: epsn advances by the response count, the Read is a message;
        // ack_pend and the open message stay (the response acknowledges the Read)
        if (k_rd_acc) begin
            s3_rs_next[`OMR_RS_EPSN_LSB+:`OMR_PSN_W] = s3_epsn + p3_rd_cnt_reg;
            s3_rs_next[`OMR_RS_BITMAP_LSB+:BM_W]     = rd_bitmap;
            s3_rs_next[`OMR_RS_NAK_SENT_LSB]         = 1'b0;
            s3_rs_next[`OMR_RS_REFUSED_LSB]          = 1'b0;
            s3_rs_next[`OMR_RS_RMSN_LSB+:`OMR_MSN_W] = s3_rmsn + 1'b1;
            s3_write                                 = 1'b1;
        end
    end

    // ACK/NAK decision. ACK PSN: newest in-order PSN (epsn - 1 after the update); NAK PSN: epsn.
    always @* begin
        s3_ack     = 1'b0;
        s3_synd    = {`OMR_SYND_KIND_ACK, 5'd0};
        s3_ack_psn = s3_epsn - 1'b1;
        s3_tmr     = 1'b0;
        if ((k_timer && s3_rts && (s3_pend != 8'd0)) || k_dup_ack) begin
            s3_ack = 1'b1;
        end
        if (k_ooo && !s3_nak_sent && !s3_refused) begin
            s3_ack     = 1'b1;
            s3_synd    = {`OMR_SYND_KIND_NAK, `OMR_NAK_PSN_SEQ};
            s3_ack_psn = s3_epsn;
        end
        if (k_inv || k_lenerr) begin
            s3_ack     = 1'b1;
            s3_synd    = {`OMR_SYND_KIND_NAK, k_inv_acc ? `OMR_NAK_REM_ACCESS : `OMR_NAK_INV_REQ};
            s3_ack_psn = s3_epsn;
        end
        if (k_ferr || k_serr_new) begin
            s3_ack     = 1'b1;
            s3_synd    = {`OMR_SYND_KIND_NAK, `OMR_NAK_REM_OP};
            s3_ack_psn = s3_epsn;
        end
        if (k_rnr) begin
            s3_ack     = 1'b1;
            s3_synd    = {`OMR_SYND_KIND_RNR, s3_min_rnr};
            s3_ack_psn = s3_epsn;
        end
        if (k_acc) begin
            s3_ack     = acc_ack;
            s3_ack_psn = acc_last;
            s3_tmr     = !acc_ack && (s3_pend == 8'd0) && timer_on;
        end
    end

    // Placement action and receive CQE
    wire s3_fd_slot_use = s3_send_first || s3_send_only || s3_imm || k_lenerr || k_ferr;
    wire [`OMR_RWQE_SLOT_W-1:0] s3_slot = k_chk ? chk_slot :
                                          (s3_fd_slot_use ? fd_slot_reg : s3_rwqe_slot);
    wire s3_cqe_ok = k_acc && (s3_imm || s3_send_last || s3_send_only);
    wire s3_unbind = (k_acc && s3_send_last) || (k_serr_new && s3_rwqe_valid) || k_chk_rel ||
                     k_chk_end;
    // Records: a CQE, or (a released slot) only the slot's release after the earlier actions
    wire s3_cqe = s3_cqe_ok || k_lenerr || k_ferr || (k_serr_new && s3_rwqe_valid) || k_chk_end;
    wire s3_rec = s3_cqe || k_chk_rel;
    reg [`OMR_ACT_KIND_W-1:0] s3_act_kind;
    reg [7:0] s3_cqe_op;
    reg [7:0] s3_cqe_status;

    always @* begin
        s3_act_kind = `OMR_ACT_MARK;
        if (s3_has_data && !s3_timer) begin
            s3_act_kind = `OMR_ACT_DISCARD;
            if ((k_acc && s3_write_op) || k_sr_place) begin
                s3_act_kind = `OMR_ACT_WRITE;
            end else if (k_acc && s3_send) begin
                s3_act_kind = `OMR_ACT_SEND;
            end
        end
    end

    always @* begin
        s3_cqe_op = `OMR_CQE_OP_RECV;
        if (s3_imm) begin
            s3_cqe_op = `OMR_CQE_OP_RECV_WRITE_IMM;
        end else if (s3_send_imm) begin
            s3_cqe_op = `OMR_CQE_OP_RECV_IMM;
        end
        s3_cqe_status = `OMR_CQS_SUCCESS;
        if (k_lenerr) begin
            s3_cqe_status = `OMR_CQS_LOC_LEN_ERR;
        end else if (k_ferr || k_serr) begin
            s3_cqe_status = `OMR_CQS_LOC_DMA_ERR;
        end else if (k_chk) begin
            s3_cqe_status = `OMR_CQS_WR_FLUSH_ERR;
        end
    end

    reg                        p4_write_reg;
    reg [            RS_W-1:0] p4_rs_reg;
    reg                        p4_ack_reg;
    reg [                 7:0] p4_synd_reg;
    reg [                23:0] p4_ack_psn_reg;
    reg                        p4_tmr_reg;
    reg                        p4_act_reg;
    reg [ `OMR_ACT_KIND_W-1:0] p4_act_kind_reg;
    reg                        p4_first_reg;
    reg [`OMR_RWQE_SLOT_W-1:0] p4_slot_sel_reg;
    reg                        p4_rc_reg;
    reg                        p4_emit_reg;
    reg                        p4_bind_reg;
    reg                        p4_unbind_reg;
    reg                        p4_press_reg;
    reg                        p4_imm_flag_reg;
    reg [                 7:0] p4_cqe_op_reg;
    reg [                 7:0] p4_cqe_status_reg;
    reg                        p4_fqerr_reg;
    reg                        p4_evt_inorder_reg;
    reg                        p4_evt_dup_reg;
    reg                        p4_evt_ooo_reg;
    reg                        p4_evt_state_reg;
    reg                        p4_evt_ref_inv_reg;
    reg                        p4_evt_ref_acc_reg;
    reg                        p4_rdreq_reg;
    reg                        p4_rdreq_dup_reg;
    reg [      `OMR_PSN_W-1:0] p4_rd_cnt_reg;

    always @(posedge clk) begin
        if (p3_adv) begin
            p4_slot_reg        <= p3_slot_reg;
            p4_sh_reg          <= p3_sh_reg;
            p4_ci_reg          <= p3_ci_reg;
            p4_write_reg       <= s3_write;
            p4_rs_reg          <= s3_rs_next;
            p4_ack_reg         <= s3_ack;
            p4_synd_reg        <= s3_synd;
            p4_ack_psn_reg     <= s3_ack_psn;
            p4_tmr_reg         <= s3_tmr;
            p4_act_reg         <= (s3_has_data && !s3_timer) || s3_rec;
            p4_act_kind_reg    <= s3_act_kind;
            p4_first_reg       <= s3_send_first || s3_send_only;
            p4_slot_sel_reg    <= s3_slot;
            p4_rc_reg          <= s3_rec;
            p4_emit_reg        <= s3_cqe;
            p4_bind_reg        <= k_acc && s3_send_first;
            p4_unbind_reg      <= s3_unbind;
            p4_press_reg       <= k_cons && have_wqe && no_slot;
            p4_imm_flag_reg    <= s3_cqe_ok && (s3_imm || s3_send_imm);
            p4_cqe_op_reg      <= s3_cqe_op;
            p4_cqe_status_reg  <= s3_cqe_status;
            p4_fqerr_reg       <= k_ferr || k_serr_new;
            p4_evt_inorder_reg <= k_acc || k_rd_acc;
            p4_evt_dup_reg     <= k_dup;
            p4_evt_ooo_reg     <= k_ooo;
            p4_evt_state_reg   <= k_state;
            p4_evt_ref_inv_reg <= (k_inv && !k_inv_acc) || k_lenerr;
            p4_evt_ref_acc_reg <= k_inv_acc;
            p4_rdreq_reg       <= k_rd_acc || k_rd_dup;
            p4_rdreq_dup_reg   <= k_rd_dup;
            p4_rd_cnt_reg      <= p3_rd_cnt_reg;
        end
    end

    // P4 needs only the placement and CQE fields of the slot header
    wire        unused_fields = &{1'b0, p4_sh_reg[`OMR_SH_RADDR_LSB-1:0],
                                  p4_sh_reg[`OMR_SH_RADDR_HI_LSB], p2_addr_end[`OMR_ADDR_W-1:0]};

    // ---------------------------------------------------------------------------------------------
    // P4: retire
    // ---------------------------------------------------------------------------------------------
    // A full timer queue: acknowledge at once instead of waiting
    wire tmr_forced = p4_tmr_reg && !s_tmr_ready;
    wire ack_final = p4_ack_reg || tmr_forced;

    assign p4_retire = p4_valid_reg && (!p4_write_reg || s_ctx_ready) &&
                       (!ack_final || s_ack_ready) && (!p4_act_reg || s_act_ready) &&
                       (!p4_rc_reg || s_cqe_ready) && (!p4_fqerr_reg || s_fqerr_ready) &&
                       (!p4_rdreq_reg || s_rdreq_ready);

    reg [RS_W-1:0] ret_state;

    always @* begin
        ret_state = p4_rs_reg;
        if (tmr_forced) begin
            ret_state[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
        end
    end

    assign m_ret_valid = p4_retire;
    assign m_ret_slot  = p4_slot_reg;
    assign m_ret_write = p4_write_reg;
    assign m_ret_qpn   = p4_qpn;
    assign m_ret_state = ret_state;

    assign m_ack_valid = p4_retire && ack_final;
    assign m_ack_psn   = p4_ack_psn_reg;
    assign m_ack_msn   = p4_rs_reg[`OMR_RS_RMSN_LSB+:`OMR_MSN_W];
    assign m_ack_synd  = p4_synd_reg;
    assign m_ack_ci    = p4_ci_reg;

    assign m_act_valid = p4_retire && p4_act_reg;
    assign m_act_kind  = p4_act_kind_reg;
    assign m_act_cqe   = p4_rc_reg;
    assign m_act_first = p4_first_reg;
    assign m_act_addr  = p4_sh_reg[`OMR_SH_RADDR_LSB+:`OMR_ADDR_W];
    assign m_act_slot  = p4_slot_sel_reg;
    assign m_act_len   = p4_sh_reg[`OMR_SH_PLEN_LSB+:`OMR_DMA_LEN_W];

    // Receive CQE record: byte count of a successful message, 0 after an error
    wire p4_ok = (p4_cqe_status_reg == `OMR_CQS_SUCCESS);
    wire [31:0] p4_byte_len = p4_ok ? p4_sh_reg[`OMR_SH_MSG_LEN_LSB+:`OMR_MSG_LEN_W] : 32'd0;
    wire [ 7:0] p4_flags = (8'd1 << `OMR_CQE_FLAG_RECV) |
                           ({7'd0, p4_imm_flag_reg} << `OMR_CQE_FLAG_IMM);

    assign m_rc_valid = p4_retire && p4_rc_reg;
    assign m_rc_data = {
        p4_qpn,
        p4_ci_reg[`OMR_CI_RCQ_LSB+:`OMR_CQN_W],
        p4_byte_len,
        p4_sh_reg[`OMR_SH_IMM_LSB+:`OMR_IMM_W],
        p4_flags,
        p4_cqe_status_reg,
        p4_cqe_op_reg,
        p4_slot_sel_reg,
        1'b1,
        1'b0,
        p4_emit_reg
    };

    assign m_q3_slot = chk_slot;
    assign m_q3_qpn = p3_qpn;
    assign m_bind_valid = p4_retire && p4_bind_reg;
    assign m_bind_slot = p4_slot_sel_reg;
    assign m_unbind_valid = p4_retire && p4_unbind_reg;
    assign m_press = p4_retire && p4_press_reg;

    assign m_fqerr_valid = p4_retire && p4_fqerr_reg;

    assign m_tmr_valid = p4_retire && p4_tmr_reg && s_tmr_ready;

    assign m_rdreq_valid = p4_retire && p4_rdreq_reg;
    assign m_rdreq_dup = p4_rdreq_dup_reg;
    assign m_rdreq_psn = p4_sh_reg[`OMR_SH_PSN_LSB+:`OMR_PSN_W];
    assign m_rdreq_cnt = p4_rd_cnt_reg;
    assign m_rdreq_len = p4_sh_reg[`OMR_SH_MSG_LEN_LSB+:`OMR_MSG_LEN_W];

    assign m_evt_inorder = p4_retire && p4_evt_inorder_reg;
    assign m_evt_dup = p4_retire && p4_evt_dup_reg;
    assign m_evt_ooo = p4_retire && p4_evt_ooo_reg;
    assign m_evt_qp_state = p4_retire && p4_evt_state_reg;
    assign m_evt_refuse_inv = p4_retire && p4_evt_ref_inv_reg;
    assign m_evt_refuse_acc = p4_retire && p4_evt_ref_acc_reg;

    // The internal entry of a scatter error has no payload and no PSN check of its own
    wire unused_s3 = &{1'b0, s3_rts_ctx};

endmodule

`default_nettype wire
