// omr_ref_msg: the reference model's prediction for one posted send WQE: the requester and
// responder QPs, the gathered payload, the destination buffer and its guard bytes in the
// responder's memory (Write: one buffer at dst_addr; Send: the SGEs of the receive WQE the
// message consumes, in dst_seg_addr / dst_seg_len, filled when the model binds the receive WQE),
// the request packets, the send CQE (when signaled) and the receive CQE (Write with immediate,
// Send, Send with immediate; null until a receive WQE is bound). State flags are set by the
// scoreboard as the results are observed. An RDMA Read (Transport, "RDMA Read, requester"):
// the payload is the source bytes in the responder's memory at the WQE's remote address, the
// destination is the requester's own memory along the WQE's SGEs (dst_seg_addr / dst_seg_len),
// pkts holds its one READ_REQ and resp_pkts the response packets the responder sends.
class omr_ref_msg extends omr_transaction;
    string req_inst;
    string rsp_inst;
    int unsigned req_qpn;
    int unsigned rsp_qpn;
    omr_fw_wqe wqe;
    byte unsigned payload[$];
    longint unsigned dst_addr;
    int unsigned guard;
    omr_ref_pkt pkts[$];
    omr_cqe send_cqe;  // null when unsignaled
    omr_cqe recv_cqe;  // null unless Write with immediate or Send, and until bound
    bit needs_recv;  // consumes a receive WQE (Write with immediate, Send, Send with immediate)
    omr_fw_wqe rwqe;  // the receive WQE it consumes, once bound
    omr_fw_qp rsp_q;  // the responder QP
    omr_ref_pkt resp_pkts[$];  // Read: the response packets, PSN order
    int unsigned resp_seen;  // Read: response packets seen at least once
    int unsigned mtu;  // MTU of the requester QP (a Read's response size)
    longint unsigned dst_seg_addr[$];  // Send, Read: where each run of payload bytes is placed
    int unsigned dst_seg_len[$];
    // Error completion (retry exhaustion, flush): the packets may stop at any point and the
    // destination may stay partly unwritten; the send CQE is still required
    bit pkts_optional;
    bit dest_lenient;
    bit recv_registered;  // its receive CQE and buffers are known to the scoreboard
    int unsigned send_cqn;
    int unsigned recv_cqn;
    bit [23:0] first_psn;
    bit [23:0] last_psn;
    bit [23:0] msn;
    int unsigned seq;  // message number on its requester QP, from 0
    // May end without its results (a test dropped its packets, or reset its QP): the
    // scoreboard then checks only that each destination byte is unwritten or as expected.
    bit may_be_lost;
    bit [7:0] expect_status;
    // Observation state
    int unsigned pkts_seen;
    bit send_cqe_seen;
    bit recv_cqe_seen;
    bit mem_checked;
    longint unsigned payload_done;  // latest write response cycle of its payload writes
    longint unsigned cqe_aw_cycle;  // address cycle of its receive CQE write (0: not seen)

    function new();
        super.new();
        payload.delete();
        pkts.delete();
        resp_pkts.delete();
        resp_seen       = 0;
        mtu             = 0;
        wqe             = null;
        send_cqe        = null;
        recv_cqe        = null;
        needs_recv      = 1'b0;
        rwqe            = null;
        rsp_q           = null;
        pkts_optional   = 1'b0;
        dest_lenient    = 1'b0;
        recv_registered = 1'b0;
        may_be_lost     = 1'b0;
        expect_status   = `OMR_CQS_SUCCESS;
        pkts_seen       = 0;
        send_cqe_seen   = 1'b0;
        recv_cqe_seen   = 1'b0;
        mem_checked     = 1'b0;
        payload_done    = 0;
        cqe_aw_cycle    = 0;
        guard           = 0;
    endfunction

    function bit is_imm();
        return wqe.opcode == `OMR_WQE_OP_WRITE_IMM || wqe.opcode == `OMR_WQE_OP_SEND_IMM;
    endfunction

    function bit is_send();
        return wqe.opcode == `OMR_WQE_OP_SEND || wqe.opcode == `OMR_WQE_OP_SEND_IMM;
    endfunction

    function bit is_read();
        return wqe.opcode == `OMR_WQE_OP_READ;
    endfunction

    // The instance whose memory receives the payload (the requester's for a Read)
    function string dest_inst();
        return is_read() ? req_inst : rsp_inst;
    endfunction

    function string op_name();
        case (wqe.opcode)
            `OMR_WQE_OP_WRITE:     return "WRITE";
            `OMR_WQE_OP_WRITE_IMM: return "WRITE_IMM";
            `OMR_WQE_OP_SEND:      return "SEND";
            `OMR_WQE_OP_SEND_IMM:  return "SEND_IMM";
            `OMR_WQE_OP_READ:      return "READ";
            default:               return "OP?";
        endcase
    endfunction

    // Responder address of payload byte i (Write: dst_addr + i; Send: through the receive
    // SGEs; ~0 when not placed)
    function longint unsigned dest_of(int unsigned i);
        int unsigned o;
        if (!is_send() && !is_read()) return dst_addr + 64'(i);
        o = i;
        foreach (dst_seg_len[k]) begin
            if (o < dst_seg_len[k]) return dst_seg_addr[k] + 64'(o);
            o -= dst_seg_len[k];
        end
        return '1;
    endfunction

    function bit complete();
        return (pkts_optional || pkts_seen == pkts.size()) && (send_cqe == null || send_cqe_seen) &&
            (!needs_recv || recv_cqe != null) && (recv_cqe == null || recv_cqe_seen) &&
            (pkts_optional || resp_seen == resp_pkts.size());
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "MSG %s.%0d->%s.%0d #%0d %s len=%0d pkts=%0d psn=0x%06h..0x%06h dst=0x%0h",
            req_inst,
            req_qpn,
            rsp_inst,
            rsp_qpn,
            seq,
            op_name(),
            payload.size(),
            pkts.size(),
            first_psn,
            last_psn,
            dst_addr
        );
    endfunction
endclass
