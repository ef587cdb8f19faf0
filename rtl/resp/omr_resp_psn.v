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
// P3: next state and decisions (Responder, PSN check and refused requests).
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
    // Room in the outputs
    input  wire                             s_ctx_ready,
    input  wire                             s_ack_ready,
    input  wire                             s_act_ready,
    input  wire                             s_cqe_ready,
    input  wire                             s_tmr_ready,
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
    // Placement action
    output wire                             m_act_valid,
    output wire                             m_act_place,
    output wire [          `OMR_ADDR_W-1:0] m_act_addr,
    output wire [       `OMR_DMA_LEN_W-1:0] m_act_len,
    // Receive CQE request
    output wire                             m_cqe_valid,
    output wire [           `OMR_CQN_W-1:0] m_cqe_cqn,
    output wire [       `OMR_MSG_LEN_W-1:0] m_cqe_byte_len,
    output wire [           `OMR_IMM_W-1:0] m_cqe_imm,
    output wire [       `OMR_SEG_IDX_W-1:0] m_cqe_wqe_idx,
    output wire [                     15:0] m_cqe_wait_seq,
    // ACK timer push (QPN is m_ret_qpn)
    output wire                             m_tmr_valid,
    // RDMA Read hand-off (QPN m_ret_qpn, address m_act_addr, length m_cqe_byte_len, MSN
    // m_ack_msn, MTU and destination from m_ack_ci)
    output wire                             m_rdreq_valid,
    output wire                             m_rdreq_dup,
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
    wire p3_adv = p3_valid_reg && p4_free;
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
    wire p2_first = (p2_op == `OMR_OP_WRITE_FIRST);
    wire p2_middle = (p2_op == `OMR_OP_WRITE_MIDDLE);
    wire p2_last = (p2_op == `OMR_OP_WRITE_LAST) || (p2_op == `OMR_OP_WRITE_LAST_IMM);
    wire p2_only = (p2_op == `OMR_OP_WRITE_ONLY) || (p2_op == `OMR_OP_WRITE_ONLY_IMM);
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
    wire        p2_len_bad = p2_tracked && (p2_len_big ||
                                            ((p2_first || p2_middle) && p2_len_room_bad) ||
                                            (p2_last && p2_len_end_bad) ||
                                            (p2_only && p2_len_only_bad));
    wire        p2_seq_bad = ((p2_msg == `OMR_MSG_NONE) && (p2_middle || p2_last)) ||
                             ((p2_msg == `OMR_MSG_WRITE) && (p2_first || p2_only)) ||
                             (p2_msg == `OMR_MSG_SEND);
    // Address width: bits 63:48 zero and the payload's last byte within the 48-bit space
    localparam integer ADDR_PAD = `OMR_ADDR_W + 1 - `OMR_PKT_LEN_W;
    wire [`OMR_PKT_LEN_W-1:0] p2_plen_less1 = p2_plen - 1'b1;
    wire [`OMR_ADDR_W:0] p2_addr_end = {1'b0, p2_raddr} + {{ADDR_PAD{1'b0}}, p2_plen_less1};
    wire p2_has_data = (p2_plen != {`OMR_PKT_LEN_W{1'b0}});
    wire p2_addr_bad = p2_has_data && (p2_raddr_hi || p2_addr_end[`OMR_ADDR_W]);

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
    wire s3_has_data = (s3_plen != {`OMR_PKT_LEN_W{1'b0}});
    wire s3_rts = (p3_ci_reg[`OMR_CI_STATE_LSB+:`OMR_QPS_W] == `OMR_QPS_RTS);
    wire s3_sr = p3_ci_reg[`OMR_CI_RETX_LSB];
    wire [`OMR_SEG_IDX_W-1:0] s3_rq_pi = p3_ci_reg[`OMR_CI_RQ_PI_LSB+:`OMR_SEG_IDX_W];
    wire [4:0] s3_min_rnr = p3_ci_reg[`OMR_CI_MIN_RNR_LSB+:5];
    wire s3_write_op = (s3_op <= `OMR_OP_WRITE_ONLY_IMM);
    wire                      s3_last = (s3_op == `OMR_OP_WRITE_LAST) ||
                                        (s3_op == `OMR_OP_WRITE_LAST_IMM) ||
                                        (s3_op == `OMR_OP_WRITE_ONLY) ||
                                        (s3_op == `OMR_OP_WRITE_ONLY_IMM);
    wire s3_imm = (s3_op == `OMR_OP_WRITE_LAST_IMM) || (s3_op == `OMR_OP_WRITE_ONLY_IMM);

    wire [`OMR_PSN_W-1:0] s3_epsn = p3_rs_reg[`OMR_RS_EPSN_LSB+:`OMR_PSN_W];
    wire [`OMR_MSN_W-1:0] s3_rmsn = p3_rs_reg[`OMR_RS_RMSN_LSB+:`OMR_MSN_W];
    wire [`OMR_SEG_IDX_W-1:0] s3_rq_ci = p3_rs_reg[`OMR_RS_RQ_CI_LSB+:`OMR_SEG_IDX_W];
    wire [7:0] s3_pend = p3_rs_reg[`OMR_RS_ACK_PEND_LSB+:8];
    wire s3_nak_sent = p3_rs_reg[`OMR_RS_NAK_SENT_LSB];
    wire s3_refused = p3_rs_reg[`OMR_RS_REFUSED_LSB];
    wire [BM_W-1:0] s3_bitmap = p3_rs_reg[`OMR_RS_BITMAP_LSB+:BM_W];

    // Entry kinds (exactly one is set for a valid entry)
    wire k_timer = s3_timer;
    wire k_state = !s3_timer && !s3_rts;
    wire k_dup = !s3_timer && s3_rts && p3_dup_reg;
    wire k_ooo = !s3_timer && s3_rts && !p3_dup_reg && !p3_expected_reg;
    wire k_exp = !s3_timer && s3_rts && p3_expected_reg;
    // Expected-packet outcomes. k_inv: refused (Transport, refused requests): an opcode not
    // served (Send, Read request), or a Write packet failing a request check; the NAK is remote
    // access error when only the address check fails, else invalid request.
    wire chk_inv = p3_seq_bad_reg || p3_mtu_bad_reg || p3_len_bad_reg;
    wire chk_bad = chk_inv || p3_addr_bad_reg;
    // RDMA Read hand-off: a READ_REQ has its own checks; accepted only with room in the table
    // (else an RNR NAK); a duplicate READ_REQ goes to the table instead of an ACK
    wire s3_read = (s3_op == `OMR_OP_READ_REQ);
    wire rd_bad = p3_rd_inv_reg || p3_rd_acc_reg;
    wire k_rd_full = k_exp && s3_read && !rd_bad && !s_rdreq_room;
    wire k_rd_acc = k_exp && s3_read && !rd_bad && s_rdreq_room;
    wire k_rd_dup = k_dup && s3_read;
    wire k_dup_ack = k_dup && !s3_read;
    wire k_inv = k_exp && (s3_read ? rd_bad : (!s3_write_op || chk_bad));
    wire k_inv_acc = k_exp && (s3_read ? (!p3_rd_inv_reg && p3_rd_acc_reg) :
                               (s3_write_op && !chk_inv && p3_addr_bad_reg));
    wire k_rnr_wqe = k_exp && s3_write_op && !chk_bad && s3_imm && (s3_rq_ci == s3_rq_pi);
    wire k_rnr = k_rnr_wqe || k_rd_full;
    wire k_acc = k_exp && s3_write_op && !chk_bad && !k_rnr_wqe;
    // Out-of-sequence packet placed under selective repeat: not one that completes a message
    // with immediate (its CQE needs the whole message in order), not one failing its own MTU
    // or address check, and none while the QP has a refused request pending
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
            acc_msg  = `OMR_MSG_WRITE;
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
        if (k_dup_ack || k_inv || k_rnr) begin
            s3_rs_next[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
            s3_write                            = 1'b1;
        end
        // RDMA Read hand-off: the table-full RNR NAK is its episode's NAK
        if (k_rd_full) begin
            s3_rs_next[`OMR_RS_NAK_SENT_LSB] = 1'b1;
        end
        // Refused: the open message stays as it was; later out-of-sequence packets are neither
        // placed nor NAKed until an accept at epsn
        if (k_inv) begin
            s3_rs_next[`OMR_RS_NAK_SENT_LSB] = 1'b1;
            s3_rs_next[`OMR_RS_REFUSED_LSB]  = 1'b1;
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
            if (s3_imm) begin
                s3_rs_next[`OMR_RS_RQ_CI_LSB+:`OMR_SEG_IDX_W] = s3_rq_ci + 1'b1;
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
        if (k_inv) begin
            s3_ack     = 1'b1;
            s3_synd    = {`OMR_SYND_KIND_NAK, k_inv_acc ? `OMR_NAK_REM_ACCESS : `OMR_NAK_INV_REQ};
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

    reg            p4_write_reg;
    reg [RS_W-1:0] p4_rs_reg;
    reg            p4_ack_reg;
    reg [     7:0] p4_synd_reg;
    reg [    23:0] p4_ack_psn_reg;
    reg            p4_tmr_reg;
    reg            p4_place_reg;
    reg            p4_act_reg;
    reg            p4_cqe_reg;
    reg [    15:0] p4_wqe_idx_reg;
    reg            p4_evt_inorder_reg;
    reg            p4_evt_dup_reg;
    reg            p4_evt_ooo_reg;
    reg            p4_evt_state_reg;
    reg            p4_evt_ref_inv_reg;
    reg            p4_evt_ref_acc_reg;
    reg            p4_rdreq_reg;
    reg            p4_rdreq_dup_reg;
    reg [    23:0] p4_rd_cnt_reg;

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
            p4_place_reg       <= (k_acc || k_sr_place) && s3_has_data;
            p4_act_reg         <= !s3_timer && s3_has_data;
            p4_cqe_reg         <= k_acc && s3_imm;
            p4_wqe_idx_reg     <= s3_rq_ci;
            p4_evt_inorder_reg <= k_acc || k_rd_acc;
            p4_evt_dup_reg     <= k_dup;
            p4_evt_ooo_reg     <= k_ooo;
            p4_evt_state_reg   <= k_state;
            p4_evt_ref_inv_reg <= k_inv && !k_inv_acc;
            p4_evt_ref_acc_reg <= k_inv_acc;
            p4_rdreq_reg       <= k_rd_acc || k_rd_dup;
            p4_rdreq_dup_reg   <= k_rd_dup;
            p4_rd_cnt_reg      <= p3_rd_cnt_reg;
        end
    end

    // P4 needs only the placement fields of the slot header
    wire        unused_fields = &{1'b0, p4_sh_reg[`OMR_SH_RADDR_LSB-1:0],
                                  p4_sh_reg[`OMR_SH_RADDR_HI_LSB], p2_addr_end[`OMR_ADDR_W-1:0]};

    // ---------------------------------------------------------------------------------------------
    // P4: retire
    // ---------------------------------------------------------------------------------------------
    reg [15:0] plan_cnt_reg;  // scatter write requests decided so far (issue order)

    // A full timer queue: acknowledge at once instead of waiting
    wire tmr_forced = p4_tmr_reg && !s_tmr_ready;
    wire ack_final = p4_ack_reg || tmr_forced;

    assign p4_retire = p4_valid_reg && (!p4_write_reg || s_ctx_ready) &&
                       (!ack_final || s_ack_ready) && (!p4_act_reg || s_act_ready) &&
                       (!p4_cqe_reg || s_cqe_ready) && (!p4_rdreq_reg || s_rdreq_ready);

    always @(posedge clk) begin
        if (rst) begin
            plan_cnt_reg <= 16'd0;
        end else if (p4_retire && p4_place_reg) begin
            plan_cnt_reg <= plan_cnt_reg + 1'b1;
        end
    end

    reg [RS_W-1:0] ret_state;

    always @* begin
        ret_state = p4_rs_reg;
        if (tmr_forced) begin
            ret_state[`OMR_RS_ACK_PEND_LSB+:8] = 8'd0;
        end
    end

    assign m_ret_valid      = p4_retire;
    assign m_ret_slot       = p4_slot_reg;
    assign m_ret_write      = p4_write_reg;
    assign m_ret_qpn        = p4_qpn;
    assign m_ret_state      = ret_state;

    assign m_ack_valid      = p4_retire && ack_final;
    assign m_ack_psn        = p4_ack_psn_reg;
    assign m_ack_msn        = p4_rs_reg[`OMR_RS_RMSN_LSB+:`OMR_MSN_W];
    assign m_ack_synd       = p4_synd_reg;
    assign m_ack_ci         = p4_ci_reg;

    assign m_act_valid      = p4_retire && p4_act_reg;
    assign m_act_place      = p4_place_reg;
    assign m_act_addr       = p4_sh_reg[`OMR_SH_RADDR_LSB+:`OMR_ADDR_W];
    assign m_act_len        = p4_sh_reg[`OMR_SH_PLEN_LSB+:`OMR_DMA_LEN_W];

    assign m_cqe_valid      = p4_retire && p4_cqe_reg;
    assign m_cqe_cqn        = p4_ci_reg[`OMR_CI_RCQ_LSB+:`OMR_CQN_W];
    assign m_cqe_byte_len   = p4_sh_reg[`OMR_SH_MSG_LEN_LSB+:`OMR_MSG_LEN_W];
    assign m_cqe_imm        = p4_sh_reg[`OMR_SH_IMM_LSB+:`OMR_IMM_W];
    assign m_cqe_wqe_idx    = p4_wqe_idx_reg;
    // The count after this packet's write, if it has one
    assign m_cqe_wait_seq   = plan_cnt_reg + {15'd0, p4_place_reg};

    assign m_tmr_valid      = p4_retire && p4_tmr_reg && s_tmr_ready;

    assign m_rdreq_valid    = p4_retire && p4_rdreq_reg;
    assign m_rdreq_dup      = p4_rdreq_dup_reg;
    assign m_rdreq_psn      = p4_sh_reg[`OMR_SH_PSN_LSB+:`OMR_PSN_W];
    assign m_rdreq_cnt      = p4_rd_cnt_reg;

    assign m_evt_inorder    = p4_retire && p4_evt_inorder_reg;
    assign m_evt_dup        = p4_retire && p4_evt_dup_reg;
    assign m_evt_ooo        = p4_retire && p4_evt_ooo_reg;
    assign m_evt_qp_state   = p4_retire && p4_evt_state_reg;
    assign m_evt_refuse_inv = p4_retire && p4_evt_ref_inv_reg;
    assign m_evt_refuse_acc = p4_retire && p4_evt_ref_acc_reg;

endmodule

`default_nettype wire
