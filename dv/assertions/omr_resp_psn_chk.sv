// omr_resp_psn_chk: bound checker of omr_resp_psn, on its ports only (no internal net).
// It keeps its own record of every entry loaded (header and the slot's context), in pipeline
// order, and per QP the expected PSN and selective-repeat bitmap the unit last wrote back. At
// each retire it classifies the entry itself (the Responder document, "PSN check": expected at
// distance 0, duplicate at 2^23 and beyond, otherwise out of sequence) and checks:
// - the retire belongs to the oldest entry in flight (same QPN), at most four in flight;
// - the event: none for a timer entry, qp_state exactly for a QP not in RTS, and otherwise the
//   class against the last write-back or against the slot's context (a QP created or changed
//   by its other writers since its last write-back); an expected Write without immediate is
//   accepted (inorder); at most one event, and only with a retire;
// - a refusal (Transport, refused requests) only of the expected packet, never with inorder;
// - the written-back expected PSN: unchanged after a duplicate, out-of-sequence or refused packet;
//   after an accepted expected packet, PSN + 1 (Go-Back-N) or PSN + 1 + the consecutive PSNs
//   already received after it (selective repeat, from the bitmap of the state it matched); an
//   accepted Read request moves it by the Read's response count (Transport, RDMA Read). The
//   rule holds against one of the states the reported class matches: firmware may have created
//   the QP again with a new epsn since the record (Data structures, QP context), and the record
//   may be newer than the slot's context; from the ports the two cannot be told apart;
// - every output is offered only while it has room.
// Limitation: a fault that gives the class of the other state (the context where the record
// applies, or the reverse), or a written-back PSN that follows the other state, is not seen.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_psn_chk #(
    parameter int QPN_W = 14,
    parameter int SLOTS = 16
) (
    input wire                             clk,
    input wire                             rst,
    // Entry load (data valid in the cycle after the load)
    input wire                             s_load,
    input wire                             m_load_ready,
    input wire [`OMR_SH_FIXED_W+QPN_W-1:0] s_sh,
    input wire [            `OMR_CI_W-1:0] s_ci,
    input wire [            `OMR_RS_W-1:0] s_rs,
    // Room in the outputs
    input wire                             s_ctx_ready,
    input wire                             s_ack_ready,
    input wire                             s_act_ready,
    input wire                             s_cqe_ready,
    input wire                             s_tmr_ready,
    // Retire and outputs
    input wire                             m_ret_valid,
    input wire                             m_ret_write,
    input wire [                QPN_W-1:0] m_ret_qpn,
    input wire [            `OMR_RS_W-1:0] m_ret_state,
    input wire                             m_ack_valid,
    input wire                             m_act_valid,
    input wire                             m_rc_valid,
    input wire                             m_tmr_valid,
    // Events
    input wire                             m_evt_inorder,
    input wire                             m_evt_dup,
    input wire                             m_evt_ooo,
    input wire                             m_evt_qp_state,
    input wire                             m_evt_refuse_inv,
    input wire                             m_evt_refuse_acc
);

    localparam int PSN_W = `OMR_PSN_W;
    localparam int BM_W = `OMR_SR_BITMAP_W;
    localparam int DEPTH = 4;  // pipeline stages P1..P4
    localparam logic [PSN_W-1:0] HALF = {1'b1, {(PSN_W - 1) {1'b0}}};

    typedef struct {
        bit             timer;
        bit [7:0]       opcode;
        bit [PSN_W-1:0] psn;
        bit [QPN_W-1:0] qpn;
        bit             rts;
        bit             sr;
        bit [PSN_W-1:0] ctx_epsn;
        bit [BM_W-1:0]  ctx_bitmap;
        bit [31:0]      msg_len;
        bit [2:0]       mtu;
    } entry_t;

    typedef struct {
        bit [PSN_W-1:0] epsn;
        bit [BM_W-1:0]  bitmap;
        bit             rsp_err;
    } qp_state_t;

    entry_t    fifo   [$];
    qp_state_t st     [int unsigned];
    bit        load_d;

    function automatic bit write_op(bit [7:0] op);
        return op <= `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    // PSNs a Read occupies: its response count (Transport, RDMA Read)
    function automatic bit [PSN_W-1:0] read_span(bit [31:0] len, bit [2:0] mtu);
        longint unsigned m;
        m = 128 << mtu;
        return (len == 0) ? PSN_W'(1) : PSN_W'((longint'(len) + m - 1) / m);
    endfunction

    function automatic bit imm_op(bit [7:0] op);
        return op == `OMR_OP_WRITE_LAST_IMM || op == `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    localparam int CLASS_EXP = 0;
    localparam int CLASS_DUP = 1;
    localparam int CLASS_OOO = 2;

    // Class of a PSN against an expected PSN (24-bit distance)
    function automatic int psn_class(bit [PSN_W-1:0] psn, bit [PSN_W-1:0] epsn);
        bit [PSN_W-1:0] d;
        d = psn - epsn;
        if (d == '0) return CLASS_EXP;
        if (d >= HALF) return CLASS_DUP;
        return CLASS_OOO;
    endfunction

    function automatic string class_name(int c);
        return (c == CLASS_EXP) ? "expected" : ((c == CLASS_DUP) ? "a duplicate" :
                                                "out of sequence");
    endfunction

    // Count of consecutive set bits from bit 0
    function automatic int unsigned trailing_ones(bit [BM_W-1:0] b);
        int unsigned n;
        n = 0;
        while (n < BM_W && b[n]) n++;
        return n;
    endfunction

    // Entry capture: the header and context of a load are valid in the next cycle
    always @(posedge clk) begin
        if (rst) begin
            load_d <= 1'b0;
            fifo.delete();
            st.delete();
        end else begin
            load_d <= s_load && m_load_ready;
            if (load_d) begin
                entry_t e;
                e.timer = s_sh[`OMR_SH_TIMER_LSB];
                e.opcode = s_sh[`OMR_SH_OPCODE_LSB+:8];
                e.psn = s_sh[`OMR_SH_PSN_LSB+:PSN_W];
                e.qpn = s_sh[`OMR_SH_QPN_LSB+:QPN_W];
                // a QP with a failed scatter write is served as one out of the ready-to-send state
                e.rts        = (s_ci[`OMR_CI_STATE_LSB+:`OMR_QPS_W] == `OMR_QPS_RTS) &&
                               !s_rs[`OMR_RS_RSP_ERR_LSB];
                e.sr = s_ci[`OMR_CI_RETX_LSB];
                e.ctx_epsn = s_rs[`OMR_RS_EPSN_LSB+:PSN_W];
                e.ctx_bitmap = s_rs[`OMR_RS_BITMAP_LSB+:BM_W];
                e.msg_len = s_sh[`OMR_SH_MSG_LEN_LSB+:32];
                e.mtu = s_ci[`OMR_CI_MTU_LSB+:3];
                fifo.push_back(e);
                if (fifo.size() > DEPTH)
                    $error(
                        "omr_resp_psn: %0d entries in flight, the pipeline has %0d stages",
                        fifo.size(),
                        DEPTH
                    );
            end
            if (m_ret_valid) retire();
        end
    end

    task automatic retire();
        entry_t                  e;
        bit          [PSN_W-1:0] epsn;
        bit          [PSN_W-1:0] d;
        bit          [PSN_W-1:0] new_epsn;
        bit                      dup;
        bit                      exp;
        bit                      refused;
        bit                      matched;
        int unsigned             n_match;
        bit          [PSN_W-1:0] m_epsn   [2];
        bit          [ BM_W-1:0] m_bitmap [2];
        refused = 1'b0;
        n_match = 0;
        if (fifo.size() == 0) begin
            $error("omr_resp_psn: retire with no entry loaded");
            return;
        end
        e = fifo.pop_front();
        if (m_ret_qpn != e.qpn)
            $error(
                "omr_resp_psn: retire of QP %0d, the oldest entry is of QP %0d", m_ret_qpn, e.qpn
            );
        // The state to judge against: the checker's record of the QP's last write-back, or the
        // slot's context (the QP created or changed by its other writers since, or never seen).
        // The class the unit reports must be the class against one of them.
        matched = 1'b0;
        if (e.timer) begin
            if (m_evt_inorder || m_evt_dup || m_evt_ooo || m_evt_qp_state)
                $error("omr_resp_psn: event at the retire of an ACK timer entry (QP %0d)", e.qpn);
        end else if (!e.rts) begin
            if (!m_evt_qp_state)
                $error(
                    "omr_resp_psn: packet for QP %0d not in RTS retired without qp_state", e.qpn
                );
        end else if (st.exists(e.qpn) && st[e.qpn].rsp_err && m_evt_qp_state) begin
            // dropped after the QP's scatter write error of the checker's record, which the
            // slot's context can predate (a read before that write-back); a packet served
            // instead is judged below against the slot's context too, as firmware may have
            // re-created the QP since (its context without the error)
        end else begin
            int unsigned             got;
            int unsigned             n_cand;
            bit          [PSN_W-1:0] cand_epsn  [2];
            bit          [ BM_W-1:0] cand_bitmap[2];
            got    = m_evt_dup ? CLASS_DUP : (m_evt_ooo ? CLASS_OOO : CLASS_EXP);
            n_cand = 0;
            if (st.exists(e.qpn)) begin
                cand_epsn[0]   = st[e.qpn].epsn;
                cand_bitmap[0] = st[e.qpn].bitmap;
                n_cand         = 1;
            end
            cand_epsn[n_cand]   = e.ctx_epsn;
            cand_bitmap[n_cand] = e.ctx_bitmap;
            n_cand++;
            // every state of the reported class is kept: the written-back PSN must follow one
            for (int i = 0; i < n_cand; i++) begin
                if (psn_class(e.psn, cand_epsn[i]) == got) begin
                    if (!matched) epsn = cand_epsn[i];
                    matched           = 1'b1;
                    m_epsn[n_match]   = cand_epsn[i];
                    m_bitmap[n_match] = cand_bitmap[i];
                    n_match++;
                end
            end
            if (m_evt_qp_state) $error("omr_resp_psn: qp_state event for QP %0d in RTS", e.qpn);
            if (!matched)
                $error(
                    "omr_resp_psn: QP %0d PSN 0x%06h is %s against the last write-back (expected PSN 0x%06h) and %s against the context (0x%06h); the unit reported %s",
                    e.qpn,
                    e.psn,
                    (n_cand == 2) ? class_name(
                        psn_class(e.psn, cand_epsn[0])
                    ) : "not judged",
                    cand_epsn[0],
                    class_name(
                        psn_class(e.psn, e.ctx_epsn)
                    ),
                    e.ctx_epsn,
                    class_name(
                        got
                    )
                );
            exp     = matched && got == CLASS_EXP;
            dup     = matched && got == CLASS_DUP;
            // A refused request (Transport, refused requests) is an expected packet that is not
            // accepted: its refusal event stands in place of inorder, and the expected PSN stays
            refused = m_evt_refuse_inv || m_evt_refuse_acc;
            if (refused && !exp)
                $error(
                    "omr_resp_psn: refusal of QP %0d PSN 0x%06h, which is not the expected PSN",
                    e.qpn,
                    e.psn
                );
            if (refused && m_evt_inorder)
                $error("omr_resp_psn: QP %0d PSN 0x%06h both accepted and refused", e.qpn, e.psn);
            if (exp && write_op(e.opcode) && !imm_op(e.opcode) && !m_evt_inorder && !refused)
                $error(
                    "omr_resp_psn: expected Write packet QP %0d PSN 0x%06h not accepted",
                    e.qpn,
                    e.psn
                );
        end
        // Written-back expected PSN, against each state of the reported class (the first one
        // named when none fits)
        if (m_ret_write && matched) begin
            bit             fits;
            bit [PSN_W-1:0] want;
            bit [PSN_W-1:0] want0;
            new_epsn = m_ret_state[`OMR_RS_EPSN_LSB+:PSN_W];
            fits     = 1'b0;
            want0    = epsn;
            for (int i = 0; i < n_match; i++) begin
                if (exp && m_evt_inorder && !refused) begin
                    if (e.opcode == `OMR_OP_READ_REQ) begin
                        want = e.psn + read_span(e.msg_len, e.mtu);
                    end else begin
                        want = e.psn + 1 + (e.sr ? PSN_W'(trailing_ones(m_bitmap[i])) : '0);
                    end
                end else if (dup || !exp || refused) begin
                    want = m_epsn[i];
                end else begin
                    want = new_epsn;  // an expected packet not accepted: no rule
                end
                if (i == 0) want0 = want;
                if (new_epsn == want) fits = 1'b1;
            end
            if (!fits && (dup || !exp || refused))
                $error(
                    "omr_resp_psn: QP %0d expected PSN moved from 0x%06h to 0x%06h on a %s packet",
                    e.qpn,
                    epsn,
                    new_epsn,
                    dup ? "duplicate" : (refused ? "refused" : "out-of-sequence")
                );
            else if (!fits)
                $error(
                    "omr_resp_psn: QP %0d expected PSN 0x%06h after accepting PSN 0x%06h (%s), written back 0x%06h",
                    e.qpn,
                    want0,
                    e.psn,
                    e.sr ? "selective repeat" : "Go-Back-N",
                    new_epsn
                );
        end
        if (m_ret_write) begin
            qp_state_t s;  // m_ret_write is qualified by m_ret_valid
            s.epsn    = m_ret_state[`OMR_RS_EPSN_LSB+:PSN_W];
            s.bitmap  = m_ret_state[`OMR_RS_BITMAP_LSB+:BM_W];
            s.rsp_err = m_ret_state[`OMR_RS_RSP_ERR_LSB];
            st[e.qpn] = s;
        end
    endtask

    a_one_event :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {m_evt_inorder, m_evt_dup, m_evt_ooo, m_evt_qp_state}
    ))
    else $error("omr_resp_psn: more than one event in a cycle");

    a_event_at_retire :
    assert property (@(posedge clk) disable iff (rst)
        (m_evt_inorder || m_evt_dup || m_evt_ooo || m_evt_qp_state) |-> m_ret_valid)
    else $error("omr_resp_psn: event without a retire");

    a_outputs_at_retire :
    assert property (@(posedge clk) disable iff (rst)
        (m_ack_valid || m_act_valid || m_rc_valid || m_tmr_valid) |-> m_ret_valid)
    else $error("omr_resp_psn: output offered without a retire");

    a_room :
    assert property (@(posedge clk) disable iff (rst)
        (!(m_ret_valid && m_ret_write) || s_ctx_ready) && (!m_ack_valid || s_ack_ready) &&
        (!m_act_valid || s_act_ready) && (!m_rc_valid || s_cqe_ready) &&
        (!m_tmr_valid || s_tmr_ready))
    else $error("omr_resp_psn: output offered into a full queue");

    c_dup :
    cover property (@(posedge clk) disable iff (rst) m_evt_dup);

    c_ooo :
    cover property (@(posedge clk) disable iff (rst) m_evt_ooo);

endmodule

bind omr_resp_psn omr_resp_psn_chk #(
    .QPN_W(QPN_W),
    .SLOTS(SLOTS)
) u_omr_resp_psn_chk (.*);

`default_nettype wire
