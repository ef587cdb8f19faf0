// omr_ref_model: the transaction-level reference model of the specification for RDMA Write,
// Write with immediate, Send and Send with immediate between the QPs of two omr_top instances.
// For each posted send WQE predict_write() (any of the four opcodes) returns an omr_ref_msg
// with:
// - the payload: the SGE list gathered in order from the requester's memory, zero-length SGEs
//   skipped (Data structures, "Send WQE"); the destination is the WQE's remote address in the
//   responder's memory;
// - the packets: MTU = 128 << code clamped to 256 .. MAX_MTU, one WRITE_ONLY for a zero-length
//   message, FIRST / MIDDLE / LAST (with _IMM on the last or only packet of a Write with
//   immediate), first and middle packets of one MTU; PSN from the QP's next PSN, +1 per packet,
//   24-bit wrap; MSN = the QP's send message count; remote address = WQE address + offset;
//   ack-request bit on the last packet and on every ACK_REQ_INTERVAL-th packet counted since
//   the previous ack request; immediate and solicited bit on the last packet only; addressing
//   from the QP context and the instance's SRC_MAC, SRC_IP and UDP_PORT (Transport, "Frame
//   layout"; the UDP source port is the context's, or 0xC000 | QPN[13:0] when it is 0);
// - the send CQE when signaled: wr_id, byte_len, qpn, opcode 0, status 0, flags 0, wqe_idx =
//   SQ index (Data structures, "CQE");
// - the receive CQE of a Write with immediate: wr_id 0, byte_len, imm, the responder's qpn,
//   opcode RECV_WRITE_IMM, status 0, flags immediate valid and receive side, wqe_idx = the RQ
//   index of the oldest receive WQE not yet consumed on the responder QP. Without a posted
//   receive WQE no receive CQE is predicted and the message is marked may_be_lost (the
//   responder answers with an RNR NAK and retry is not built), unless rnr_retry is set;
// - Send and Send with immediate (Transport, "Transport header" and "Opcodes"; Data
//   structures, "Receive WQE" and "CQE"): SEND_FIRST / MIDDLE / LAST (_IMM) or SEND_ONLY (_IMM),
//   remote address field = the packet's byte offset in the message, remote key 0; send CQE
//   opcode SEND; receive CQE wr_id from the receive WQE, byte_len, imm (with immediate), opcode
//   RECV or RECV_IMM, flags receive side (and immediate valid), wqe_idx = the receive WQE's RQ
//   index; the payload is placed into the receive WQE's SGEs in order, zero-length SGEs skipped.
// Every message that consumes a receive WQE (Write with immediate, Send, Send with immediate)
// takes the oldest receive WQE of the responder QP not yet taken, in posting order of the
// messages on the requester QP: with rnr_retry set (retransmission built) a message posted
// while no receive WQE is there waits for the next one posted (the responder's RNR NAK and the
// requester's retry bring it there), and bound() lists each message when its receive WQE is
// known. recv_wr_id: the receive CQE of a Write with immediate carries the receive WQE's wr_id
// (the receive-WQE path built) instead of 0.
// predict_read() (Transport, "RDMA Read" and "RDMA Read, requester"): the Read's one READ_REQ
// (PSN p from the QP's next PSN, ack-request bit set, solicited clear, remote address, key,
// length L, MSN the QP's send message count, no payload, span n = max(1, ceil(L / MTU)) PSNs);
// the responder's n response packets (READ_RESP_ONLY, or FIRST, MIDDLE..., LAST; PSN p + i;
// bytes i x MTU .. min(L, (i + 1) x MTU) of the source at the remote address in the peer's
// memory; remote address field the offset i x MTU, length L, MSN the responder's message count
// after the Read (the Read's message number + 1), key, immediate, flags and syndrome 0,
// addressed from the responder QP's context); the payload placed in the requester's memory
// along the WQE's SGEs, zero-length SGEs skipped; the send CQE when signaled: opcode READ,
// byte_len L, status 0, flags 0. The next request of the QP has PSN p + n.
// read_req_at() gives the shortened READ_REQ of a replay k PSNs into the Read (PSN p + k,
// remote address + k x MTU, length L - k x MTU, the rest as the original).
// resp (omr_ref_resp) predicts the responder's PSN check and responses from the frames the
// link delivers; add_qp() and add_recv() keep it informed.
class omr_ref_model;
    typedef struct {
        bit [23:0]   npsn;
        bit [23:0]   ssn;
        int unsigned ack_cnt;
        int unsigned n_msgs;
    } req_state_t;

    req_state_t req[string];
    omr_fw_wqe rq_wqe[string][$];  // posted receive WQEs not yet taken, per responder QP
    omr_ref_msg rq_wait[string][$];  // messages waiting for a receive WQE, per responder QP
    omr_ref_msg bound_q[$];  // messages bound to their receive WQE since the last bound()
    bit rnr_retry;
    bit recv_wr_id;
    bit [47:0] src_mac[string];
    bit [31:0] src_ip[string];
    bit [15:0] udp_port[string];
    int unsigned ack_req_interval[string];
    int unsigned max_mtu;
    int unsigned n_msgs;
    int unsigned n_pkts;
    omr_ref_resp resp;

    function new(int unsigned max_mtu, int unsigned num_qp = 16384);
        this.max_mtu = max_mtu;
        resp         = new(num_qp);
        n_msgs       = 0;
        n_pkts       = 0;
        rnr_retry    = 1'b0;
        recv_wr_id   = 1'b0;
    endfunction

    static function string key(string inst, int unsigned qpn);
        return $sformatf("%s.%0d", inst, qpn);
    endfunction

    function void set_inst(string inst, bit [47:0] mac, bit [31:0] ip, bit [15:0] port,
                           int unsigned ack_interval);
        src_mac[inst]          = mac;
        src_ip[inst]           = ip;
        udp_port[inst]         = port;
        ack_req_interval[inst] = ack_interval;
    endfunction

    // A QP was created: its requester position starts at its initial PSN, message count 0,
    // and no receive WQE is posted.
    function void add_qp(omr_fw_qp q);
        req_state_t s;
        s.npsn                  = q.init_psn;
        s.ssn                   = '0;
        s.ack_cnt               = 0;
        s.n_msgs                = 0;
        req[key(q.inst, q.qpn)] = s;
        rq_wqe[key(q.inst, q.qpn)].delete();
        rq_wait[key(q.inst, q.qpn)].delete();
        resp.add_qp(q);
    endfunction

    // A receive WQE was posted on QP q (consumed in posting order).
    function void add_recv(omr_fw_qp q, omr_fw_wqe w);
        string k;
        k = key(q.inst, q.qpn);
        rq_wqe[k].push_back(w);
        resp.add_recv(q);
        while (rq_wait[k].size() != 0 && rq_wqe[k].size() != 0)
        bind_recv(rq_wait[k].pop_front(), rq_wqe[k].pop_front());
    endfunction

    // The messages bound to their receive WQE since the last call
    function void bound(ref omr_ref_msg ms[$]);
        ms = bound_q;
        bound_q.delete();
    endfunction

    // Message m consumes receive WQE w: its receive CQE and, for a Send, its placement.
    protected function void bind_recv(omr_ref_msg m, omr_fw_wqe w);
        omr_cqe      c;
        int unsigned left;
        omr_fw_qp    q;
        q          = m.rsp_q;
        m.rwqe     = w;
        c          = new();
        c.inst     = q.inst;
        c.cqn      = q.rcq;
        c.wr_id    = (m.is_send() || recv_wr_id) ? w.wr_id : '0;
        c.byte_len = m.payload.size();
        c.imm      = m.is_imm() ? m.wqe.imm : '0;
        c.qpn      = 24'(q.qpn);
        if (!m.is_send()) c.opcode = `OMR_CQE_OP_RECV_WRITE_IMM;
        else c.opcode = m.is_imm() ? `OMR_CQE_OP_RECV_IMM : `OMR_CQE_OP_RECV;
        c.status   = `OMR_CQS_SUCCESS;
        c.flags    = (m.is_imm() ? 8'(1 << `OMR_CQE_FLAG_IMM) : 8'd0) | 8'(1 << `OMR_CQE_FLAG_RECV);
        c.wqe_idx  = w.idx;
        m.recv_cqe = c;
        m.recv_cqn = q.rcq;
        if (m.is_send()) begin
            left = m.payload.size();
            foreach (w.sge_len[i]) begin
                int unsigned l;
                if (left == 0) break;
                if (w.sge_len[i] == 0) continue;
                l = (w.sge_len[i] < left) ? w.sge_len[i] : left;
                m.dst_seg_addr.push_back(w.sge_addr[i]);
                m.dst_seg_len.push_back(l);
                left -= l;
            end
            if (left != 0)
                omr_log::error("MODEL", $sformatf(
                               "Send of %0d bytes longer than its receive WQE (%0d bytes): %s",
                               m.payload.size(),
                               w.sge_sum(),
                               m.convert2string()
                               ));
        end
        bound_q.push_back(m);
    endfunction

    function int unsigned mtu_of(omr_fw_qp q);
        int unsigned m;
        m = 128 << q.mtu_code;
        if (m < 256) m = 256;
        if (m > max_mtu) m = max_mtu;
        return m;
    endfunction

    function omr_ref_msg predict_read(omr_fw_qp q, omr_fw_wqe w, omr_mem_access src_mem);
        omr_ref_msg  m;
        req_state_t  s;
        string       k;
        int unsigned mtu;
        int unsigned len;
        int unsigned n;
        omr_ref_pkt  p;
        omr_fw_qp    r;
        k = key(q.inst, q.qpn);
        if (!req.exists(k)) begin
            omr_log::error("MODEL", $sformatf("post on unknown QP %s", k));
            add_qp(q);
        end
        s          = req[k];
        r          = q.peer;
        m          = new();
        m.req_inst = q.inst;
        m.rsp_inst = r.inst;
        m.req_qpn  = q.qpn;
        m.rsp_qpn  = r.qpn;
        m.wqe      = w;
        m.dst_addr = 0;
        m.guard    = 64;
        m.seq      = s.n_msgs;
        m.msn      = s.ssn;
        m.rsp_q    = r;
        len        = w.length;
        for (int unsigned b = 0; b < len; b++)
        m.payload.push_back(src_mem.read_byte(w.raddr + 64'(b)));
        begin
            int unsigned left;
            left = len;
            foreach (w.sge_len[i]) begin
                int unsigned l;
                if (left == 0) break;
                if (w.sge_len[i] == 0) continue;
                l = (w.sge_len[i] < left) ? w.sge_len[i] : left;
                m.dst_seg_addr.push_back(w.sge_addr[i]);
                m.dst_seg_len.push_back(l);
                left -= l;
            end
            if (left != 0 || w.sge_sum() != 64'(len))
                omr_log::error("MODEL", $sformatf(
                               "%s: Read of %0d bytes into SGEs of %0d bytes", k, len, w.sge_sum()
                               ));
        end
        mtu         = mtu_of(q);
        m.mtu       = mtu;
        n           = (len == 0) ? 1 : (len + mtu - 1) / mtu;
        m.first_psn = s.npsn;
        m.last_psn  = s.npsn + 24'(n - 1);
        // the request
        p           = new();
        p.index     = 0;
        p.first     = 1'b1;
        p.last      = 1'b1;
        p.opcode    = `OMR_OP_READ_REQ;
        p.psn       = s.npsn;
        p.span      = n;
        p.dqpn      = q.rqpn;
        p.msn       = s.ssn;
        p.raddr     = w.raddr;
        p.rkey      = w.rkey;
        p.msg_len   = len;
        p.imm       = '0;
        p.solicited = 1'b0;
        p.ack_req   = 1'b1;
        s.ack_cnt   = 0;
        p.dmac      = q.dmac;
        p.smac      = src_mac[q.inst];
        p.vlan_en   = q.vlan_en;
        p.vlan_tci  = q.vlan_tci;
        p.sip       = src_ip[q.inst];
        p.dip       = q.dip;
        p.dscp      = q.dscp;
        p.sport     = (q.sport != 0) ? q.sport : (16'hC000 | 16'(q.qpn & 32'h3FFF));
        p.dport     = udp_port[q.inst];
        p.msg       = m;
        m.pkts.push_back(p);
        // the responses, from the responder QP
        for (int unsigned i = 0; i < n; i++) begin
            omr_ref_pkt  a;
            int unsigned off;
            int unsigned plen;
            a       = new();
            off     = i * mtu;
            plen    = (len == 0) ? 0 : ((len - off < mtu) ? len - off : mtu);
            a.index = i;
            a.first = (i == 0);
            a.last  = (i == n - 1);
            if (n == 1) a.opcode = `OMR_OP_READ_RESP_ONLY;
            else if (a.first) a.opcode = `OMR_OP_READ_RESP_FIRST;
            else if (a.last) a.opcode = `OMR_OP_READ_RESP_LAST;
            else a.opcode = `OMR_OP_READ_RESP_MIDDLE;
            a.psn       = s.npsn + 24'(i);
            a.dqpn      = r.rqpn;
            a.msn       = 24'(s.n_msgs + 1);
            a.raddr     = 64'(off);
            a.rkey      = '0;
            a.msg_len   = len;
            a.imm       = '0;
            a.solicited = 1'b0;
            a.ack_req   = 1'b0;
            for (int unsigned b = 0; b < plen; b++) a.payload.push_back(m.payload[off+b]);
            a.dmac     = r.dmac;
            a.smac     = src_mac[r.inst];
            a.vlan_en  = r.vlan_en;
            a.vlan_tci = r.vlan_tci;
            a.sip      = src_ip[r.inst];
            a.dip      = r.dip;
            a.dscp     = r.dscp;
            a.sport    = (r.sport != 0) ? r.sport : (16'hC000 | 16'(r.qpn & 32'h3FFF));
            a.dport    = udp_port[r.inst];
            a.msg      = m;
            m.resp_pkts.push_back(a);
        end
        s.npsn += 24'(n);
        s.ssn += 24'd1;
        s.n_msgs++;
        req[k] = s;
        if (w.signaled) begin
            omr_cqe c;
            c          = new();
            c.inst     = q.inst;
            c.cqn      = q.scq;
            c.wr_id    = w.wr_id;
            c.byte_len = len;
            c.imm      = '0;
            c.qpn      = 24'(q.qpn);
            c.opcode   = `OMR_CQE_OP_READ;
            c.status   = `OMR_CQS_SUCCESS;
            c.flags    = '0;
            c.wqe_idx  = w.idx;
            m.send_cqe = c;
            m.send_cqn = q.scq;
        end
        n_msgs++;
        n_pkts += 1;
        return m;
    endfunction

    // The READ_REQ a replay sends k PSNs into Read m (k = 0: the original)
    static function omr_ref_pkt read_req_at(omr_ref_msg m, int unsigned k);
        omr_ref_pkt o;
        omr_ref_pkt p;
        o = m.pkts[0];
        if (k == 0) return o;
        p = new();
        p.copy_from(o);
        p.psn     = o.psn + 24'(k);
        p.span    = o.span - k;
        p.raddr   = o.raddr + 64'(k * m.mtu);
        p.msg_len = o.msg_len - 32'(k * m.mtu);
        return p;
    endfunction

    function omr_ref_msg predict_write(omr_fw_qp q, omr_fw_wqe w, omr_mem_access src_mem,
                                       longint unsigned dst_addr, int unsigned guard);
        omr_ref_msg  m;
        req_state_t  s;
        string       k;
        int unsigned mtu;
        int unsigned len;
        int unsigned npkt;
        bit          imm_op;
        bit          send_op;
        k = key(q.inst, q.qpn);
        if (!req.exists(k)) begin
            omr_log::error("MODEL", $sformatf("post on unknown QP %s", k));
            add_qp(q);
        end
        s          = req[k];
        m          = new();
        m.req_inst = q.inst;
        m.rsp_inst = q.peer.inst;
        m.req_qpn  = q.qpn;
        m.rsp_qpn  = q.peer.qpn;
        m.wqe      = w;
        m.dst_addr = dst_addr;
        m.guard    = guard;
        m.seq      = s.n_msgs;
        m.msn      = s.ssn;
        foreach (w.sge_len[i]) begin
            for (int unsigned b = 0; b < w.sge_len[i]; b++)
            m.payload.push_back(src_mem.read_byte(w.sge_addr[i] + 64'(b)));
        end
        len = m.payload.size();
        if (len != w.length)
            omr_log::error("MODEL", $sformatf(
                           "%s: WQE length %0d differs from its SGE sum %0d", k, w.length, len));
        imm_op      = (w.opcode == `OMR_WQE_OP_WRITE_IMM) || (w.opcode == `OMR_WQE_OP_SEND_IMM);
        send_op     = (w.opcode == `OMR_WQE_OP_SEND) || (w.opcode == `OMR_WQE_OP_SEND_IMM);
        m.rsp_q     = q.peer;
        mtu         = mtu_of(q);
        npkt        = (len == 0) ? 1 : (len + mtu - 1) / mtu;
        m.first_psn = s.npsn;
        for (int unsigned i = 0; i < npkt; i++) begin
            omr_ref_pkt  p;
            int unsigned off;
            int unsigned plen;
            p    = new();
            off  = i * mtu;
            plen = (len - off < mtu) ? len - off : mtu;
            if (len == 0) plen = 0;
            p.index = i;
            p.first = (i == 0);
            p.last  = (i == npkt - 1);
            if (send_op) begin
                if (npkt == 1) p.opcode = imm_op ? `OMR_OP_SEND_ONLY_IMM : `OMR_OP_SEND_ONLY;
                else if (p.first) p.opcode = `OMR_OP_SEND_FIRST;
                else if (p.last) p.opcode = imm_op ? `OMR_OP_SEND_LAST_IMM : `OMR_OP_SEND_LAST;
                else p.opcode = `OMR_OP_SEND_MIDDLE;
            end else begin
                if (npkt == 1) p.opcode = imm_op ? `OMR_OP_WRITE_ONLY_IMM : `OMR_OP_WRITE_ONLY;
                else if (p.first) p.opcode = `OMR_OP_WRITE_FIRST;
                else if (p.last) p.opcode = imm_op ? `OMR_OP_WRITE_LAST_IMM : `OMR_OP_WRITE_LAST;
                else p.opcode = `OMR_OP_WRITE_MIDDLE;
            end
            p.psn       = s.npsn + 24'(i);
            p.dqpn      = q.rqpn;
            p.msn       = s.ssn;
            p.raddr     = send_op ? 64'(off) : w.raddr + 64'(off);
            p.rkey      = send_op ? 32'd0 : w.rkey;
            p.msg_len   = len;
            p.imm       = (p.last && imm_op) ? w.imm : '0;
            p.solicited = p.last && w.solicited;
            s.ack_cnt++;
            p.ack_req = p.last ||
                (ack_req_interval[q.inst] != 0 && s.ack_cnt >= ack_req_interval[q.inst]);
            if (p.ack_req) s.ack_cnt = 0;
            for (int unsigned b = 0; b < plen; b++) p.payload.push_back(m.payload[off+b]);
            p.dmac     = q.dmac;
            p.smac     = src_mac[q.inst];
            p.vlan_en  = q.vlan_en;
            p.vlan_tci = q.vlan_tci;
            p.sip      = src_ip[q.inst];
            p.dip      = q.dip;
            p.dscp     = q.dscp;
            p.sport    = (q.sport != 0) ? q.sport : (16'hC000 | 16'(q.qpn & 32'h3FFF));
            p.dport    = udp_port[q.inst];
            p.msg      = m;
            m.pkts.push_back(p);
        end
        m.last_psn = s.npsn + 24'(npkt - 1);
        s.npsn += 24'(npkt);
        s.ssn += 24'd1;
        s.n_msgs++;
        req[k] = s;
        if (w.signaled) begin
            omr_cqe c;
            c          = new();
            c.inst     = q.inst;
            c.cqn      = q.scq;
            c.wr_id    = w.wr_id;
            c.byte_len = len;
            c.imm      = '0;
            c.qpn      = 24'(q.qpn);
            c.opcode   = send_op ? `OMR_CQE_OP_SEND : `OMR_CQE_OP_WRITE;
            c.status   = `OMR_CQS_SUCCESS;
            c.flags    = '0;
            c.wqe_idx  = w.idx;
            m.send_cqe = c;
            m.send_cqn = q.scq;
        end
        if (imm_op || send_op) begin
            string pk;
            pk           = key(q.peer.inst, q.peer.qpn);
            m.needs_recv = 1'b1;
            if (rq_wqe.exists(
                    pk
                ) && rq_wqe[pk].size() != 0 && (!rq_wait.exists(
                    pk
                ) || rq_wait[pk].size() == 0)) begin
                bind_recv(m, rq_wqe[pk].pop_front());
            end else if (rnr_retry) begin
                rq_wait[pk].push_back(m);
            end else begin
                m.needs_recv  = 1'b0;
                m.may_be_lost = 1'b1;
            end
        end
        n_msgs++;
        n_pkts += npkt;
        return m;
    endfunction
endclass
