// omr_ref_model: the transaction-level reference model of the specification for RDMA Write and
// Write with immediate between the QPs of two omr_top instances. For each posted send WQE
// predict_write() returns an omr_ref_msg with:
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
//   responder answers with an RNR NAK and retry is not built).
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
    bit [15:0] rq_idx[string][$];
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
        rq_idx[key(q.inst, q.qpn)].delete();
        resp.add_qp(q);
    endfunction

    // A receive WQE was posted on QP q (consumed in posting order).
    function void add_recv(omr_fw_qp q, omr_fw_wqe w);
        rq_idx[key(q.inst, q.qpn)].push_back(w.idx);
        resp.add_recv(q);
    endfunction

    function int unsigned mtu_of(omr_fw_qp q);
        int unsigned m;
        m = 128 << q.mtu_code;
        if (m < 256) m = 256;
        if (m > max_mtu) m = max_mtu;
        return m;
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
        imm_op      = (w.opcode == `OMR_WQE_OP_WRITE_IMM);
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
            if (npkt == 1) p.opcode = imm_op ? `OMR_OP_WRITE_ONLY_IMM : `OMR_OP_WRITE_ONLY;
            else if (p.first) p.opcode = `OMR_OP_WRITE_FIRST;
            else if (p.last) p.opcode = imm_op ? `OMR_OP_WRITE_LAST_IMM : `OMR_OP_WRITE_LAST;
            else p.opcode = `OMR_OP_WRITE_MIDDLE;
            p.psn       = s.npsn + 24'(i);
            p.dqpn      = q.rqpn;
            p.msn       = s.ssn;
            p.raddr     = w.raddr + 64'(off);
            p.rkey      = w.rkey;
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
            c.opcode   = `OMR_CQE_OP_WRITE;
            c.status   = `OMR_CQS_SUCCESS;
            c.flags    = '0;
            c.wqe_idx  = w.idx;
            m.send_cqe = c;
            m.send_cqn = q.scq;
        end
        if (imm_op) begin
            string pk;
            pk = key(q.peer.inst, q.peer.qpn);
            if (rq_idx.exists(pk) && rq_idx[pk].size() != 0) begin
                omr_cqe c;
                c          = new();
                c.inst     = q.peer.inst;
                c.cqn      = q.peer.rcq;
                c.wr_id    = '0;
                c.byte_len = len;
                c.imm      = w.imm;
                c.qpn      = 24'(q.peer.qpn);
                c.opcode   = `OMR_CQE_OP_RECV_WRITE_IMM;
                c.status   = `OMR_CQS_SUCCESS;
                c.flags    = 8'(1 << `OMR_CQE_FLAG_IMM) | 8'(1 << `OMR_CQE_FLAG_RECV);
                c.wqe_idx  = rq_idx[pk].pop_front();
                m.recv_cqe = c;
                m.recv_cqn = q.peer.rcq;
            end else begin
                m.may_be_lost = 1'b1;
            end
        end
        n_msgs++;
        n_pkts += npkt;
        return m;
    endfunction
endclass
