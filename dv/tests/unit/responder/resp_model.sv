// resp_model: reference model of the responder, written from the Responder document and the
// transport document (PSN arithmetic, acknowledgement, Refused requests, Send and receive
// WQEs): packets are processed in the order their headers are accepted (per-QP order is what
// the specification keeps; across QPs the model's queues are per QP, except placements and
// receive CQEs, which this bench's responder issues in processing order). For each packet it
// updates the QP's reference state (resp_qp) and appends what must come out: ACKs, NAKs and RNR
// NAKs per QP in order, payload placements in global order (each with its write request
// number, the tag the DMA engine counts), receive CQE requests in order, and the counter
// events. Request packets at the expected PSN go through the refusal checks of the transport
// document (Refused requests, steps 1 to 5) against the QP's open message kept here; a refused
// packet gives its NAK and changes nothing else. An RNR NAK starts a NAK episode like a
// sequence-error NAK (nak_sent set). A scatter write error (scatter_error(), called when the
// responder takes the error response) is the QP's internal entry behind every packet of the
// QP accepted so far (the test holds the QP's headers from before the error response until
// the NAK is seen): NAK remote operational error 0x63 with PSN e, the QP reported once on the
// QP error output with status 8, every receive CQE of the QP still owed that waits for the
// failed write (or a later one) with status 8, those whose writes were all answered before it
// with status 0 or 8 (they may or may not have left the responder by then), and every later
// packet of the QP dropped as a QP_STATE drop. ACK timer entries (cfg timer nonzero) are
// queued, up to TIMER_DEPTH, and expire in expire_timers(), which the test calls once the timer
// has passed for every entry.
class resp_model extends omr_component;
    typedef struct {
        bit [23:0] psn;
        bit [7:0] synd;
        bit check_msn;
        bit [23:0] msn;
        longint unsigned earliest;  // timer ACKs: not before this cycle
    } ack_t;
    typedef struct {
        longint unsigned addr;
        int unsigned len;
        byte unsigned data[];
        resp_pkt pkt;
    } place_t;
    typedef struct {
        bit [15:0]   cqn;
        int unsigned qpn;
        bit [31:0]   byte_len;
        bit [31:0]   imm;
        bit [15:0]   wqe_idx;
        bit [15:0]   wait_seq;
        int unsigned wait_full;  // write requests up to its message's last, since the reset
        bit          err;        // status 8 required (its wait covers a failed write)
        bit          maybe_err;  // status 0 or 8 (a write of its QP failed after its own)
    } cqe_t;
    typedef struct {
        int unsigned qpn;
        longint unsigned armed;
    } tmr_t;

    localparam int unsigned TIMER_DEPTH = 32;
    localparam longint unsigned ADDR_LIMIT = 64'h1_0000_0000_0000;  // 48-bit address space
    resp_qp qps[int unsigned];
    int unsigned cfg_count;
    int unsigned cfg_timer;
    ack_t exp_ack[int unsigned][$];
    place_t exp_place[$];
    cqe_t exp_cqe[$];
    tmr_t timers[$];
    int unsigned n_writes;  // scatter write requests so far
    int unsigned n_evt[8];
    int unsigned n_timer_acks;
    int unsigned n_timer_full;
    int unsigned n_gap_fill_acks;
    int unsigned n_wraps;
    int unsigned n_sr_wrap;  // selective-repeat placements with the window across the wrap
    int unsigned n_invalid;  // NAKs invalid request
    int unsigned n_refused[8];  // refusals by step (1..5)
    int unsigned n_scatter_err;  // internal entries of scatter write errors (NAKs 0x63)
    int unsigned n_err_drops;  // packets dropped because their QP's scatter write failed
    int unsigned n_rnr_quiet;  // out-of-sequence packets in an RNR NAK episode (no NAK)
    int unsigned n_cqe_err_must;  // CQEs predicted with status 8
    // QPs whose headers the source holds back: a write of the QP is to get an error response
    // (set by resp_dma), until the NAK 0x63 of its internal entry is seen (cleared by
    // resp_sink), so that no header of the QP is accepted while the entry's place is unknown
    bit hold[int unsigned];
    int src_cur_qpn;  // QP of the header resp_src presents, -1 when none
    int unsigned exp_qperr[int unsigned];  // QP error reports owed, by QPN

    function new(string name);
        super.new(name);
        cfg_count = 1;
        cfg_timer = 0;
        n_writes  = 0;
        foreach (n_evt[i]) n_evt[i] = 0;
        n_timer_acks    = 0;
        n_timer_full    = 0;
        n_gap_fill_acks = 0;
        n_wraps         = 0;
        n_sr_wrap       = 0;
        n_invalid       = 0;
        foreach (n_refused[i]) n_refused[i] = 0;
        n_scatter_err  = 0;
        n_err_drops    = 0;
        n_rnr_quiet    = 0;
        n_cqe_err_must = 0;
        src_cur_qpn    = -1;
    endfunction

    protected function void ack(resp_qp q, longint unsigned earliest = 0);
        ack_t a;
        a.psn       = 24'(q.epsn - 24'd1);
        a.synd      = 8'h00;
        a.check_msn = 1'b1;
        a.msn       = q.rmsn;
        a.earliest  = earliest;
        exp_ack[q.qpn].push_back(a);
        q.ack_pend = 0;
        n_evt[3]++;
    endfunction

    protected function void nak(resp_qp q, bit [7:0] synd, bit check_msn = 1'b0);
        ack_t a;
        a.psn       = q.epsn;
        a.synd      = synd;
        a.check_msn = check_msn;
        a.msn       = q.rmsn;
        a.earliest  = 0;
        exp_ack[q.qpn].push_back(a);
        q.ack_pend = 0;
        if (synd[7:5] == `OMR_SYND_KIND_RNR) n_evt[5]++;
        else n_evt[4]++;
    endfunction

    protected function void place(resp_pkt p);
        place_t w;
        if (p.payload_len == 0) return;
        w.addr = p.raddr;
        w.len  = p.payload_len;
        w.data = p.payload;
        w.pkt  = p;
        exp_place.push_back(w);
        n_writes++;
    endfunction

    // Count of trailing ones of the bitmap
    protected static function int unsigned trailing_ones(bit [127:0] b);
        int unsigned n;
        n = 0;
        while (n < 128 && b[n]) n++;
        return n;
    endfunction

    // Transport document, Refused requests: the first failing step (0 when the packet passes).
    // Steps 2 to 4 need the open message and apply at the expected PSN only (at_e); steps 2 and
    // 4 are skipped while the open message is being resynchronized after a selective-repeat gap
    // (data structures document, word 12, msg_state 3), except that a Send middle or last packet
    // with no receive WQE bound to an open Send message is refused in every state (Responder
    // document, Refused requests). Opcodes served: Write, Send and Read request.
    function int unsigned refusal_step(resp_qp q, resp_pkt p, bit at_e);
        bit              first;
        bit              middle;
        bit              last;
        bit              only;
        bit              wr;
        bit              send;
        bit              rd;
        bit              resync;
        longint unsigned r;
        longint unsigned L;
        wr   = p.is_write();
        send = p.is_send();
        rd   = p.is_read_req();
        if (at_e && !wr && !send && !rd) return 1;
        first = p.opcode == `OMR_OP_WRITE_FIRST || p.opcode == `OMR_OP_SEND_FIRST;
        middle = p.opcode == `OMR_OP_WRITE_MIDDLE || p.opcode == `OMR_OP_SEND_MIDDLE;
        last = p.opcode == `OMR_OP_WRITE_LAST || p.opcode == `OMR_OP_WRITE_LAST_IMM ||
            p.opcode == `OMR_OP_SEND_LAST || p.opcode == `OMR_OP_SEND_LAST_IMM;
        only = p.opcode == `OMR_OP_WRITE_ONLY || p.opcode == `OMR_OP_WRITE_ONLY_IMM ||
            p.opcode == `OMR_OP_SEND_ONLY || p.opcode == `OMR_OP_SEND_ONLY_IMM;
        resync = q.msg_state == `OMR_MSG_RESYNC;
        if (at_e && !resync) begin
            if ((middle || last) && q.msg_state == `OMR_MSG_NONE) return 2;
            if ((first || only || rd) && q.msg_state != `OMR_MSG_NONE) return 2;
            if (wr && q.msg_state == `OMR_MSG_SEND) return 2;
            if (send && q.msg_state == `OMR_MSG_WRITE) return 2;
        end
        if (p.payload_len > q.mtu) return 3;
        if ((first || middle) && p.payload_len != q.mtu) return 3;
        if (rd && p.payload_len != 0) return 3;
        if (at_e) begin
            r = (q.msg_state == `OMR_MSG_NONE) ? 0 : q.recv_off;
            L = p.msg_len;
            if (!resync) begin
                if (L > 64'h8000_0000) return 4;
                if ((first || middle) && r + q.mtu > L) return 4;
                if (last && r + p.payload_len != L) return 4;
                if (only && p.payload_len != L) return 4;
                if (send && p.raddr != r) return 4;
            end
            if (send && (middle || last) && q.msg_state != `OMR_MSG_SEND) return 4;
        end
        if (wr && p.payload_len != 0 && (p.raddr[63:48] != 0 ||
                                         {16'd0, p.raddr[47:0]} + 64'(p.payload_len) > ADDR_LIMIT))
            return 5;
        if (rd && p.msg_len != 0 && (p.raddr[63:48] != 0 ||
                                     {16'd0, p.raddr[47:0]} + 64'(p.msg_len) > ADDR_LIMIT))
            return 5;
        return 0;
    endfunction

    // Open message after an accepted packet at the expected PSN (Responder document, refused
    // requests): a first packet opens a Write message, a middle one adds its payload, a last or
    // only one closes it; a filled selective-repeat gap leaves it resynchronizing, and a first
    // packet, or a last or only one, ends that.
    protected function void open_msg(resp_qp q, resp_pkt p, bit gap_filled);
        if (p.opcode == `OMR_OP_WRITE_FIRST) begin
            q.msg_state = `OMR_MSG_WRITE;
            q.recv_off  = p.payload_len;
        end else if (p.opcode == `OMR_OP_WRITE_MIDDLE) begin
            q.recv_off = q.recv_off + p.payload_len;
        end else begin
            q.msg_state = `OMR_MSG_NONE;
            q.recv_off  = 0;
        end
        if (gap_filled) q.msg_state = `OMR_MSG_RESYNC;
    endfunction

    function void process(resp_pkt p, longint unsigned cycle);
        resp_qp        q;
        bit     [23:0] d;
        bit            acked;
        q = qps[p.qpn];
        if (q.state != `OMR_QPS_RTS || q.rsp_err) begin
            // not ready-to-send, or its scatter write failed: dropped without a response
            n_evt[6]++;
            if (q.rsp_err) n_err_drops++;
            return;
        end
        d = 24'(p.psn - q.epsn);
        if (d == 0) begin
            bit          [23:0] e0;
            int unsigned        t;
            int unsigned        step;
            step = refusal_step(q, p, 1'b1);
            if (step != 0) begin
                // refused: NAK with PSN e and MSN rmsn, nothing placed, no receive WQE,
                // e, rmsn and the open message unchanged
                nak(q, (step == 5) ? 8'h62 : 8'h61, 1'b1);
                n_refused[step]++;
                if (step != 5) n_invalid++;
                q.refused     = 1'b1;
                q.nak_sent    = 1'b1;
                q.rnr_episode = 1'b0;
                return;
            end
            if (p.is_send() || p.is_read_req()) begin
                // this bench's Sends and Reads are all refused above
                omr_log::error("RESP_MODEL", $sformatf(
                               "%s passes the request checks: not modelled", p.convert2string()));
                return;
            end
            if (p.is_imm() && q.rq_ci == q.rq_pi) begin
                // RNR NAK: nothing placed, e unchanged; it starts a NAK episode (transport
                // document, Send and receive WQEs)
                nak(q, {3'b001, q.min_rnr});
                q.nak_sent    = 1'b1;
                q.rnr_episode = 1'b1;
                return;
            end
            n_evt[0]++;
            place(p);
            if (p.ends_msg()) q.rmsn++;
            if (p.is_imm()) begin
                cqe_t c;
                c.cqn       = q.rcq;
                c.qpn       = q.qpn;
                c.byte_len  = p.msg_len;
                c.imm       = p.imm;
                c.wqe_idx   = q.rq_ci;
                c.wait_seq  = 16'(n_writes);
                c.wait_full = n_writes;
                c.err       = 1'b0;
                c.maybe_err = 1'b0;
                exp_cqe.push_back(c);
                q.rq_ci++;
            end
            e0            = q.epsn;
            t             = q.sr ? trailing_ones(q.bitmap) : 0;
            q.epsn        = 24'(q.epsn + 24'(1 + t));
            q.bitmap      = (t + 1 >= 128) ? '0 : (q.bitmap >> (t + 1));
            q.nak_sent    = 1'b0;
            q.rnr_episode = 1'b0;
            q.refused     = 1'b0;
            open_msg(q, p, t != 0);
            if (q.epsn < e0) n_wraps++;
            if (q.ack_pend < 255) q.ack_pend++;
            acked = 1'b0;
            if (p.ack_req || q.ack_pend >= ((cfg_count == 0) ? 1 : cfg_count) || t != 0) begin
                if (t != 0 && !p.ack_req) n_gap_fill_acks++;
                ack(q);
                acked = 1'b1;
            end
            if (!acked && q.ack_pend == 1 && cfg_timer != 0) begin
                if (timers.size() < TIMER_DEPTH) begin
                    tmr_t e;
                    e.qpn   = q.qpn;
                    e.armed = cycle;
                    timers.push_back(e);
                end else begin
                    n_timer_full++;
                    ack(q);
                end
            end
        end else if (d >= 24'h800000) begin
            n_evt[1]++;
            ack(q);
        end else begin
            n_evt[2]++;
            // while the refused flag is set, out-of-sequence packets are discarded and give no
            // sequence-error NAK; one failing step 3 or 5 is not placed
            if (q.refused) return;
            if (q.sr && d <= 128 && !q.bitmap[d-1] && p.is_write() && !p.is_imm() && refusal_step(
                    q, p, 1'b0
                ) == 0) begin
                place(p);
                if (p.ends_msg()) q.rmsn++;
                q.bitmap[d-1] = 1'b1;
                if (p.psn < q.epsn) n_sr_wrap++;
            end
            if (!q.nak_sent) begin
                nak(q, 8'h60);
                q.nak_sent = 1'b1;
            end else if (q.rnr_episode) begin
                n_rnr_quiet++;
            end
        end
    endfunction

    // The responder took an error response (SLVERR or DECERR) for write request idx (counted from
    // the reset) of QP qpn: its internal entry, behind every packet of the QP accepted so far
    // (transport document, Send and receive WQEs, scatter write errors)
    function void scatter_error(int unsigned qpn, int unsigned idx);
        resp_qp q;
        q = qps[qpn];
        n_scatter_err++;
        if (exp_qperr.exists(qpn)) exp_qperr[qpn]++;
        else exp_qperr[qpn] = 1;
        nak(q, 8'h63);
        q.rsp_err     = 1'b1;
        q.rnr_episode = 1'b0;
        foreach (exp_cqe[i]) begin
            if (exp_cqe[i].qpn != qpn) continue;
            if (exp_cqe[i].wait_full > idx) begin
                exp_cqe[i].err = 1'b1;
                n_cqe_err_must++;
            end else begin
                exp_cqe[i].maybe_err = 1'b1;
            end
        end
    endfunction

    // Every queued timer entry has expired: an ACK where packets are still unacknowledged
    function void expire_timers();
        while (timers.size() != 0) begin
            tmr_t   e;
            resp_qp q;
            e = timers.pop_front();
            q = qps[e.qpn];
            if (q.state == `OMR_QPS_RTS && q.ack_pend != 0) begin
                ack(q, e.armed + 64'(cfg_timer));
                n_timer_acks++;
            end
        end
    endfunction

    // After a reset: nothing in flight is owed any more; the QPs' responder state is what the
    // context holds (line per QP), the write request count restarts at zero
    function void resync(bit [1023:0] lines[int unsigned], int unsigned dut_evt[8]);
        exp_ack.delete();
        exp_place.delete();
        exp_cqe.delete();
        timers.delete();
        hold.delete();
        exp_qperr.delete();
        n_writes = 0;
        n_evt    = dut_evt;
        foreach (qps[q]) begin
            bit [1023:0] l;
            l                  = lines[q];
            qps[q].epsn        = l[`OMR_CTX_EPSN_LSB+:24];
            qps[q].rmsn        = l[`OMR_CTX_RMSN_LSB+:24];
            qps[q].rq_ci       = l[`OMR_CTX_RQ_CI_LSB+:16];
            qps[q].ack_pend    = int'(l[`OMR_CTX_ACK_PEND_LSB+:8]);
            qps[q].nak_sent    = l[`OMR_CTX_NAK_SENT_LSB];
            qps[q].bitmap      = l[`OMR_CTX_SR_BITMAP_LSB+:128];
            qps[q].msg_state   = l[`OMR_CTX_MSG_STATE_LSB+:2];
            qps[q].recv_off    = l[`OMR_CTX_RECV_OFF_LSB+:32];
            qps[q].refused     = l[`OMR_CTX_REFUSED_LSB];
            qps[q].rsp_err     = l[`OMR_CTX_RSP_ERR_LSB];
            // an RNR NAK episode is not recorded apart in the context: only nak_sent counts
            qps[q].rnr_episode = 1'b0;
        end
    endfunction

    // The next expected ACK of a QP, taken off its queue
    function ack_t pop_ack(int unsigned q);
        ack_t t [$];
        ack_t a;
        t          = exp_ack[q];
        a          = t.pop_front();
        exp_ack[q] = t;
        return a;
    endfunction

    function int unsigned acks_owed();
        int unsigned n;
        n = 0;
        foreach (exp_ack[q]) n += exp_ack[q].size();
        return n;
    endfunction
endclass
