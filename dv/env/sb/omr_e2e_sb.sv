// omr_e2e_sb: end-to-end scoreboard of two omr_top instances ("A" and "B") against the
// reference model's messages (omr_ref_msg).
// - Request frames (every frame each instance transmits, from its TX sink): each is matched to
//   the next predicted packet of its connection (source instance and destination QPN) and
//   compared field by field: transport header, payload bytes, Ethernet/IPv4/UDP addressing
//   and the fixed IPv4 fields (checksums and the CRC-32 trailer are left to check_frames.py).
// - ACK frames: addressing from the responder QP; the acknowledged PSN within the packets the
//   requester has sent; the MSN equal to the number of messages completed up to that PSN;
//   NAK and RNR NAK kinds only where the test allows them. Every ACK/NAK is sampled for
//   coverage.
// - CQEs (from both firmware agents): compared with the expected CQE at the head of the queue
//   of their (instance, CQ, QP, send/receive) in order; an unexpected CQE is an error. When a
//   receive CQE is seen, the message's destination bytes must already be in memory.
// - Memory writes (every completed AXI write burst): each written byte must fall inside a
//   registered region (destination buffer, CQ ring, context area); a receive CQE's write must
//   be issued after the write responses of all its message's payload writes.
// - At the end (report): every message not marked may_be_lost has all its packets and CQEs;
//   every destination buffer holds the payload byte for byte and its guard bytes were never
//   written (for may_be_lost messages each byte is unwritten or as expected).
// abandon() marks the messages of given QPs as may_be_lost (reset under traffic): their later
// frames and CQEs are matched leniently (by PSN / WQE index, skipping lost ones).
// Retransmission (retx_ok set): a request frame is either the next packet never sent of its
// connection (new PSNs in the model's order) or a resend of a PSN already sent, compared field
// by field with that PSN's prediction (the ack-request bit is judged on last packets only,
// where it must be set, as the ACK_REQ_INTERVAL count after a replay is the requester's
// choice); resends are counted per QP with the newest new PSN at that moment (n_resent,
// resends). After close_qp() (the QP went to the error state at its error CQE) a request of the
// QP more than close_grace cycles later is an error (an errored QP sends nothing more).
// Send and Send with immediate: bind_recv() registers the receive CQE and the receive SGE
// buffers once the model knows the receive WQE; placement is checked through the SGEs (bytes
// past the message in its last SGE and the guard bytes around each SGE stay unwritten).
// RDMA Read (Transport, "RDMA Read, requester"): the READ_REQ is a request packet spanning its
// response count in PSNs (ACK coverage counts PSNs); the responder's response frames are each
// the next predicted response of the requester QP, or again one already sent (a duplicate Read
// answered from the read-request table), compared field by field with its prediction; with
// retransmission a resent READ_REQ at PSN p + k inside the Read must be the shortened request
// (omr_ref_model::read_req_at). The payload lands in the requester's memory along the WQE's
// SGEs (checked at the Read's send CQE and at the end, guard bytes around each SGE unwritten),
// and the send CQE's write is issued only after every placement write of the Read is answered.
// Responder predictions (resp_model, omr_ref_resp, fed by add_delivery() with the frames the
// link delivers to each instance): for a QP the model predicts, a sequence-error NAK is an
// error at once unless the link reordered, dropped or corrupted a request frame of that QP, and
// at the end the model's required responses (NAKs, RNR NAKs, duplicate and ack-request ACKs)
// must appear in order among the QP's ACK frames, with no other NAK. check_resp_counters() and
// check_rx_drops() compare the responder's counters and the RX drop counters with the model's
// counts (skipped once a QP was abandoned or left unpredicted).
class omr_e2e_sb extends omr_component;
    omr_mem_access mem[string];
    omr_region_map regions[string];
    string other[string];
    bit [47:0] inst_mac[string];
    bit [31:0] inst_ip[string];
    bit [15:0] inst_port[string];
    omr_top_cov cov;
    omr_ref_resp resp_model;
    omr_ref_resp::resp_t obs_resp[string][$];  // ACK frames per responder QP, in TX order
    omr_ref_msg msgs[$];
    // msgs[0 .. done_ptr-1] were each seen done (complete or allowed lost) by a progress query:
    // the polling queries below scan from there, so a poll costs the messages still open, not
    // every message of the run; all_done() still checks every message before it says yes.
    int unsigned done_ptr;
    omr_fw_qp qp_of[string];
    string conn_of[string];  // "<src inst>><dqpn>" -> requester QP key
    omr_ref_pkt pkt_q[string][$];
    omr_ref_msg cqe_q[string][$];
    omr_ref_msg req_msgs[string][$];
    int unsigned ack_ptr[string];
    int unsigned req_pkts_seen[string];
    int unsigned req_psns_seen[string];  // PSNs of the new request packets seen (Read spans)
    omr_ref_pkt resp_q[string][$];  // Read responses not yet seen, per requester QP
    omr_ref_pkt resp_sent[string][int unsigned];  // Read responses seen, by PSN
    omr_ref_msg read_of[string][int unsigned];  // Reads by each PSN of their span
    omr_ref_msg read_by_idx[string];  // Reads by "inst.qpn.wqe_idx", for the CQE order
    int unsigned n_resp_frames;
    int unsigned n_resp_again;  // response frames sent again (duplicate Reads)
    int unsigned n_read_resent;  // READ_REQs resent (k = 0) or shortened (k > 0)
    int unsigned n_read_short;
    omr_ref_msg recv_by_idx[string];
    bit abandoned[string];
    bit no_msn_check[string];
    int unsigned pending[string];  // predicted request packets not yet seen, per instance
    // Retransmission
    typedef struct {
        bit [23:0]       psn;
        bit [23:0]       front;  // newest new PSN of the QP when the resend was seen
        longint unsigned t;
    } resend_t;
    bit retx_ok;
    omr_ref_pkt sent_pkt[string][int unsigned];  // per requester QP, by PSN
    bit [23:0] front_psn[string];
    int unsigned n_resent[string];
    resend_t resends[string][$];
    int unsigned n_resent_total;
    longint unsigned closed_at[string];
    longint unsigned close_grace;
    // Knobs
    bit ignore[string];  // frames and CQEs of these instances are not checked (a test checks them)
    bit watch_cq[string];  // CQEs of these CQs ("inst.cqn") go to watched, for the test to judge
    omr_cqe watched[$];
    bit allow_nak_seq;
    bit allow_rnr;
    bit check_msn;
    // Statistics
    int unsigned n_frames;
    int unsigned n_req_frames;
    int unsigned n_ack_frames;
    int unsigned n_kind[int unsigned];
    int unsigned n_cqes;
    int unsigned n_write_bursts;
    int unsigned n_lenient;
    int unsigned n_pkt_errors;
    longint unsigned last_req_time[string];
    longint unsigned first_req_time[string];
    protected mailbox #(omr_eth_frame) frame_mbx[string];
    protected mailbox #(omr_cqe) cqe_mbx[string];
    protected mailbox #(omr_axi_burst) wr_mbx[string];
    protected mailbox #(omr_eth_frame) deliv_mbx[string];

    function new(string name, omr_top_cov cov);
        super.new(name);
        this.cov       = cov;
        other["A"]     = "B";
        other["B"]     = "A";
        allow_nak_seq  = 1'b0;
        allow_rnr      = 1'b0;
        check_msn      = 1'b1;
        n_frames       = 0;
        n_req_frames   = 0;
        n_ack_frames   = 0;
        n_cqes         = 0;
        n_write_bursts = 0;
        n_lenient      = 0;
        n_pkt_errors   = 0;
        n_resp_frames  = 0;
        n_resp_again   = 0;
        n_read_resent  = 0;
        n_read_short   = 0;
        pending["A"]   = 0;
        pending["B"]   = 0;
        resp_model     = null;
        retx_ok        = 1'b0;
        n_resent_total = 0;
        close_grace    = 4000;
    endfunction

    // Requester QP k went to the error state (its error CQE seen): no request frame later.
    function void close_qp(string k);
        if (!closed_at.exists(k)) closed_at[k] = longint'($time);
    endfunction

    // Frames delivered to instance inst's RX (by the link), for the responder model
    function void add_delivery(string inst, mailbox#(omr_eth_frame) m);
        deliv_mbx[inst] = m;
    endfunction

    // The responder model predicts QP qpn of instance inst (and it was not abandoned)
    function bit predicted(string inst, int unsigned qpn);
        return resp_model != null && resp_model.predicts(inst, qpn) &&
            !abandoned.exists(qkey(inst, qpn));
    endfunction

    static function string qkey(string inst, int unsigned qpn);
        return $sformatf("%s.%0d", inst, qpn);
    endfunction

    // Connect one instance: its memory, TX frames, CQEs and addressing.
    function void add_inst(string inst, omr_mem_access m, mailbox#(omr_eth_frame) frames,
                           mailbox#(omr_cqe) cqes, bit [47:0] mac, bit [31:0] ip, bit [15:0] port);
        mailbox #(omr_axi_burst) wm;
        mem[inst]       = m;
        regions[inst]   = new();
        frame_mbx[inst] = frames;
        cqe_mbx[inst]   = cqes;
        wm              = new();
        m.subscribe_writes(wm);
        wr_mbx[inst] = wm;
        set_addr(inst, mac, ip, port);
    endfunction

    function void set_addr(string inst, bit [47:0] mac, bit [31:0] ip, bit [15:0] port);
        inst_mac[inst]  = mac;
        inst_ip[inst]   = ip;
        inst_port[inst] = port;
    endfunction

    function void add_region(string inst, longint unsigned start, longint unsigned len, string kind,
                             omr_ref_msg m = null);
        omr_mem_region r;
        r = new(start, len, kind, m);
        regions[inst].add(r);
    endfunction

    function void add_qp(omr_fw_qp q);
        string k;
        k                                            = qkey(q.inst, q.qpn);
        qp_of[k]                                     = q;
        conn_of[$sformatf("%s>%0d", q.inst, q.rqpn)] = k;
        pkt_q[k].delete();
        req_msgs[k].delete();
        ack_ptr[k]       = 0;
        req_pkts_seen[k] = 0;
        req_psns_seen[k] = 0;
        resp_q[k].delete();
        if (resp_sent.exists(k)) resp_sent[k].delete();
        if (read_of.exists(k)) read_of[k].delete();
        if (abandoned.exists(k)) abandoned.delete(k);
    endfunction

    function void add_msg(omr_ref_msg m);
        string k;
        k = qkey(m.req_inst, m.req_qpn);
        msgs.push_back(m);
        req_msgs[k].push_back(m);
        foreach (m.pkts[i]) pkt_q[k].push_back(m.pkts[i]);
        pending[m.req_inst] += m.pkts.size();
        if (m.send_cqe != null)
            cqe_q[$sformatf("%s.c%0d.q%0d.s", m.req_inst, m.send_cqn, m.req_qpn)].push_back(m);
        if (m.recv_cqe != null) bind_recv(m);
        if (m.payload.size() != 0 && !m.is_send() && !m.is_read())
            add_region(m.rsp_inst, m.dst_addr, m.payload.size(), "dest", m);
        if (m.is_read()) begin
            foreach (m.resp_pkts[i]) resp_q[k].push_back(m.resp_pkts[i]);
            foreach (m.wqe.sge_len[i])
            if (m.wqe.sge_len[i] != 0)
                add_region(m.req_inst, m.wqe.sge_addr[i], m.wqe.sge_len[i], "dest", m);
            for (int unsigned j = 0; j < m.pkts[0].span; j++)
            read_of[k][int'(24'(m.first_psn+24'(j)))] = m;
            read_by_idx[$sformatf("%s.%0d.%0d", m.req_inst, m.req_qpn, m.wqe.idx)] = m;
        end
    endfunction

    // Message m (already added) has its receive WQE: expect its receive CQE and, for a Send,
    // allow writes into the receive WQE's SGEs.
    function void bind_recv(omr_ref_msg m);
        if (m.recv_registered || m.recv_cqe == null) return;
        m.recv_registered = 1'b1;
        cqe_q[$sformatf("%s.c%0d.q%0d.r", m.rsp_inst, m.recv_cqn, m.rsp_qpn)].push_back(m);
        recv_by_idx[$sformatf("%s.%0d.%0d", m.rsp_inst, m.rsp_qpn, m.recv_cqe.wqe_idx)] = m;
        if (m.is_send() && m.rwqe != null)
            foreach (m.rwqe.sge_len[i])
            if (m.rwqe.sge_len[i] != 0)
                add_region(m.rsp_inst, m.rwqe.sge_addr[i], m.rwqe.sge_len[i], "dest", m);
    endfunction

    // Messages of the QPs whose keys are given (all QPs when empty) may now end incomplete.
    function void abandon(string keys[$]);
        if (keys.size() == 0) foreach (qp_of[k]) keys.push_back(k);
        foreach (keys[i]) begin
            abandoned[keys[i]] = 1'b1;
            if (qp_of.exists(keys[i]) && qp_of[keys[i]].peer != null)
                abandoned[qkey(qp_of[keys[i]].peer.inst, qp_of[keys[i]].peer.qpn)] = 1'b1;
        end
        foreach (msgs[i]) begin
            if (abandoned.exists(qkey(msgs[i].req_inst, msgs[i].req_qpn)) && !msgs[i].complete())
                msgs[i].may_be_lost = 1'b1;
        end
        if (resp_model != null)
            foreach (abandoned[k]) resp_model.forget(k, "abandoned by the test");
    endfunction

    protected function bit msg_done(int unsigned i);
        return msgs[i].may_be_lost || msgs[i].complete();
    endfunction

    protected function void advance_done_ptr();
        while (done_ptr < msgs.size() && msg_done(done_ptr)) done_ptr++;
    endfunction

    function bit all_done();
        advance_done_ptr();
        if (done_ptr < msgs.size()) return 1'b0;
        foreach (msgs[i])
        if (!msg_done(i)) begin
            done_ptr = i;
            return 1'b0;
        end
        return 1'b1;
    endfunction

    // Messages not yet done, counted from done_ptr (a progress figure for pacing and reports)
    function int unsigned n_incomplete();
        int unsigned n;
        advance_done_ptr();
        n = 0;
        for (int unsigned i = done_ptr; i < msgs.size(); i++) if (!msg_done(i)) n++;
        return n;
    endfunction

    static function bit psn_at_or_before(bit [23:0] a, bit [23:0] b);
        return 24'(b - a) < 24'h80_0000;
    endfunction

    // ----- Request frames -----
    protected function void check_addressing(string what, omr_wire_pkt w, bit [47:0] dmac,
                                             bit [47:0] smac, bit vlan_en, bit [15:0] tci,
                                             bit [31:0] sip, bit [31:0] dip, bit [5:0] dscp,
                                             bit [15:0] sport, bit [15:0] dport, ref string diff);
        int unsigned l2;
        l2 = w.vlan_en ? 18 : 14;
        if (w.dmac != dmac) diff = {diff, $sformatf(" dmac %012h/%012h", w.dmac, dmac)};
        if (w.smac != smac) diff = {diff, $sformatf(" smac %012h/%012h", w.smac, smac)};
        if (w.vlan_en != vlan_en) diff = {diff, $sformatf(" vlan %0b/%0b", w.vlan_en, vlan_en)};
        else if (vlan_en && w.vlan_tci != tci)
            diff = {diff, $sformatf(" vlan_tci %04h/%04h", w.vlan_tci, tci)};
        if (w.ip_vihl != 8'h45) diff = {diff, $sformatf(" ip ver/ihl %02h", w.ip_vihl)};
        if (w.ip_tos != {dscp, 2'b00})
            diff = {diff, $sformatf(" tos %02h/%02h", w.ip_tos, {dscp, 2'b00})};
        if (32'(w.ip_len) != w.frame_len - l2)
            diff = {diff, $sformatf(" ip len %0d/%0d", w.ip_len, w.frame_len - l2)};
        if (w.ip_id != 0) diff = {diff, $sformatf(" ip id %0d", w.ip_id)};
        if (w.ip_frag != `OMR_IP_FLAGS_DF) diff = {diff, $sformatf(" ip flags %04h", w.ip_frag)};
        if (w.ip_ttl != `OMR_IP_TTL) diff = {diff, $sformatf(" ttl %0d", w.ip_ttl)};
        if (w.ip_proto != `OMR_IP_PROTO_UDP) diff = {diff, $sformatf(" proto %0d", w.ip_proto)};
        if (w.sip != sip) diff = {diff, $sformatf(" sip %08h/%08h", w.sip, sip)};
        if (w.dip != dip) diff = {diff, $sformatf(" dip %08h/%08h", w.dip, dip)};
        if (w.sport != sport) diff = {diff, $sformatf(" sport %04h/%04h", w.sport, sport)};
        if (w.dport != dport) diff = {diff, $sformatf(" dport %04h/%04h", w.dport, dport)};
        if (32'(w.udp_len) != w.frame_len - l2 - 20)
            diff = {diff, $sformatf(" udp len %0d/%0d", w.udp_len, w.frame_len - l2 - 20)};
        if (w.flags[5:0] != 0) diff = {diff, $sformatf(" reserved flags %02h", w.flags)};
    endfunction

    protected function string compare_pkt(omr_ref_pkt p, omr_wire_pkt w, omr_eth_frame f,
                                          bit any_ack_req = 1'b0);
        string diff;
        diff = "";
        if (w.opcode != p.opcode) diff = {diff, $sformatf(" opcode %02h/%02h", w.opcode, p.opcode)};
        if (w.psn != p.psn) diff = {diff, $sformatf(" psn %06h/%06h", w.psn, p.psn)};
        if (w.ack_req() != p.ack_req && !(any_ack_req && !p.last))
            diff = {diff, $sformatf(" ack_req %0b/%0b", w.ack_req(), p.ack_req)};
        if (w.solicited() != p.solicited)
            diff = {diff, $sformatf(" solicited %0b/%0b", w.solicited(), p.solicited)};
        if (w.synd != 0) diff = {diff, $sformatf(" synd %02h", w.synd)};
        if (w.msn != p.msn) diff = {diff, $sformatf(" msn %0d/%0d", w.msn, p.msn)};
        if (w.raddr != p.raddr) diff = {diff, $sformatf(" raddr %0h/%0h", w.raddr, p.raddr)};
        if (w.key != p.rkey) diff = {diff, $sformatf(" key %0h/%0h", w.key, p.rkey)};
        if (w.msg_len != p.msg_len)
            diff = {diff, $sformatf(" msg_len %0d/%0d", w.msg_len, p.msg_len)};
        if (w.imm != p.imm) diff = {diff, $sformatf(" imm %08h/%08h", w.imm, p.imm)};
        check_addressing("request", w, p.dmac, p.smac, p.vlan_en, p.vlan_tci, p.sip, p.dip, p.dscp,
                         p.sport, p.dport, diff);
        if (w.payload_len != p.payload.size()) begin
            diff = {diff, $sformatf(" payload %0d/%0d bytes", w.payload_len, p.payload.size())};
        end else begin
            foreach (p.payload[i]) begin
                if (f.data[w.payload_off+i] != p.payload[i]) begin
                    diff = {
                        diff,
                        $sformatf(
                            " payload byte %0d %02h/%02h", i, f.data[w.payload_off+i], p.payload[i]
                        )
                    };
                    break;
                end
            end
        end
        return diff;
    endfunction

    protected function void on_request(string src, omr_wire_pkt w, omr_eth_frame f);
        string      ck;
        string      k;
        string      diff;
        omr_ref_pkt p;
        n_req_frames++;
        if (!first_req_time.exists(src)) first_req_time[src] = longint'($time);
        last_req_time[src] = longint'($time);
        ck                 = $sformatf("%s>%0d", src, w.dqpn);
        if (!conn_of.exists(ck)) begin
            omr_log::error(
                "SB_FRAME", $sformatf(
                "%s: %s sent a request for no connection: %s", name, src, w.convert2string()));
            return;
        end
        k = conn_of[ck];
        if (closed_at.exists(k) && longint'($time) > closed_at[k] + close_grace * 2500)
            omr_log::error("SB_CLOSED", $sformatf(
                           "%s: %s sent a request on QP %s after its error completion: %s",
                           name,
                           src,
                           k,
                           w.convert2string()
                           ));
        if (retx_ok && !abandoned.exists(
                k
            ) && (pkt_q[k].size() == 0 || pkt_q[k][0].psn != w.psn)) begin
            resend_t r;
            if (w.opcode == `OMR_OP_READ_REQ && read_of.exists(
                    k
                ) && read_of[k].exists(
                    int'(w.psn)
                ) && read_of[k][int'(w.psn)].pkts_seen != 0) begin
                // a replay inside a Read: the shortened READ_REQ for its rest
                omr_ref_msg  rm;
                int unsigned kk;
                rm = read_of[k][int'(w.psn)];
                kk = int'(24'(w.psn - rm.first_psn));
                p  = omr_ref_model::read_req_at(rm, kk);
                n_read_resent++;
                if (kk != 0) n_read_short++;
                diff = compare_pkt(p, w, f, 1'b1);
                if (diff != "") begin
                    n_pkt_errors++;
                    omr_log::error("SB_PKT", $sformatf(
                                   "%s: QP %s READ_REQ resent %0d PSNs into %s: observed/expected:%s\n  expected %s\n  observed %s",
                                   name,
                                   k,
                                   kk,
                                   rm.convert2string(),
                                   diff,
                                   p.convert2string(),
                                   w.convert2string()
                                   ));
                end
                if (!n_resent.exists(k)) n_resent[k] = 0;
                n_resent[k]++;
                n_resent_total++;
                return;
            end
            if (!sent_pkt.exists(k) || !sent_pkt[k].exists(int'(w.psn))) begin
                omr_log::error("SB_FRAME", $sformatf(
                               "%s: %s sent PSN 0x%06h on QP %s: neither its next new packet (%s) nor a packet already sent: %s",
                               name,
                               src,
                               w.psn,
                               k,
                               (pkt_q[k].size() != 0) ? $sformatf(
                                   "0x%06h", pkt_q[k][0].psn
                               ) : "none",
                               w.convert2string()
                               ));
                return;
            end
            p    = sent_pkt[k][int'(w.psn)];
            diff = compare_pkt(p, w, f, 1'b1);
            if (diff != "") begin
                n_pkt_errors++;
                omr_log::error("SB_PKT", $sformatf(
                               "%s: QP %s resent packet %0d of %s: observed/expected:%s\n  expected %s\n  observed %s",
                               name,
                               k,
                               p.index,
                               p.msg.convert2string(),
                               diff,
                               p.convert2string(),
                               w.convert2string()
                               ));
            end
            if (!n_resent.exists(k)) n_resent[k] = 0;
            n_resent[k]++;
            n_resent_total++;
            r.psn   = w.psn;
            r.front = front_psn[k];
            r.t     = longint'($time);
            resends[k].push_back(r);
            if (qp_of.exists(k)) cov.sample_resend(qp_of[k].retx_mode, p.first);
            return;
        end
        if (abandoned.exists(k)) begin
            // lenient: skip predicted packets before this PSN
            int found;
            found = -1;
            foreach (pkt_q[k][i]) begin
                if (pkt_q[k][i].psn == w.psn) begin
                    found = i;
                    break;
                end
            end
            n_lenient++;
            if (found < 0) return;
            for (int i = 0; i < found; i++) begin
                void'(pkt_q[k].pop_front());
                if (pending[src] != 0) pending[src]--;
            end
        end
        if (pkt_q[k].size() == 0) begin
            omr_log::error("SB_FRAME", $sformatf(
                           "%s: %s sent a request on QP %s with nothing expected: %s",
                           name,
                           src,
                           k,
                           w.convert2string()
                           ));
            return;
        end
        p = pkt_q[k].pop_front();
        if (pending[src] != 0) pending[src]--;
        diff = compare_pkt(p, w, f, retx_ok);
        if (retx_ok) begin
            sent_pkt[k][int'(p.psn)] = p;
            front_psn[k]             = p.psn;
        end
        if (diff != "") begin
            n_pkt_errors++;
            omr_log::error("SB_PKT", $sformatf(
                           "%s: QP %s packet %0d of %s: observed/expected:%s\n  expected %s\n  observed %s",
                           name,
                           k,
                           p.index,
                           p.msg.convert2string(),
                           diff,
                           p.convert2string(),
                           w.convert2string()
                           ));
        end
        p.msg.pkts_seen++;
        req_pkts_seen[k]++;
        req_psns_seen[k] += p.span;
        if (qp_of.exists(k)) cov.sample_pkt(w.opcode, qp_of[k].mtu_code);
    endfunction

    // ----- ACK frames -----
    protected function void on_ack(string src, omr_wire_pkt w);
        string              k;
        omr_fw_qp           rq;
        omr_fw_qp           sq;
        string              diff;
        bit          [23:0] base;
        int unsigned        covered;
        n_ack_frames++;
        cov.sample_ack(w.synd);
        if (!n_kind.exists(int'(w.synd))) n_kind[int'(w.synd)] = 0;
        n_kind[int'(w.synd)]++;
        k = qkey(other[src], w.dqpn);
        if (!qp_of.exists(k)) begin
            omr_log::error(
                "SB_ACK", $sformatf(
                "%s: %s sent an ACK for unknown QP %s: %s", name, src, k, w.convert2string()));
            return;
        end
        if (abandoned.exists(k)) return;
        rq   = qp_of[k];  // requester QP (receives the ACK)
        sq   = rq.peer;  // responder QP (sends it)
        diff = "";
        begin
            omr_ref_resp::resp_t o;
            o.synd = w.synd;
            o.psn  = w.psn;
            o.why  = "";
            obs_resp[qkey(sq.inst, sq.qpn)].push_back(o);
        end
        check_addressing("ack", w, sq.dmac, inst_mac[src], sq.vlan_en, sq.vlan_tci, inst_ip[src],
                         sq.dip, sq.dscp,
                         (sq.sport != 0) ? sq.sport : (16'hC000 | 16'(sq.qpn & 32'h3FFF)),
                         inst_port[src], diff);
        if (w.payload_len != 0) diff = {diff, $sformatf(" payload %0d bytes", w.payload_len)};
        if (w.key != 0) diff = {diff, $sformatf(" key %0h", w.key)};
        base = rq.init_psn;
        case (w.synd[7:5])
            `OMR_SYND_KIND_ACK: begin
                if (w.synd[4:0] != 0) diff = {diff, $sformatf(" ACK syndrome %02h", w.synd)};
                covered = int'(24'(w.psn - base + 24'd1));
                if (covered > req_psns_seen[k])
                    diff = {
                        diff,
                        $sformatf(
                            " ACK PSN %06h covers %0d PSNs, %0d sent",
                            w.psn,
                            covered,
                            req_psns_seen[k]
                        )
                    };
                else if (check_msn && !no_msn_check.exists(k)) begin
                    // messages whose last PSN is at or before the acknowledged PSN
                    while (ack_ptr[k] < req_msgs[k].size() && psn_at_or_before(
                        req_msgs[k][ack_ptr[k]].last_psn, w.psn
                    ))
                    ack_ptr[k]++;
                    if (w.msn != 24'(ack_ptr[k]))
                        diff = {
                            diff,
                            $sformatf(
                                " ACK MSN %0d, %0d messages completed up to PSN %06h",
                                w.msn,
                                ack_ptr[k],
                                w.psn
                            )
                        };
                end
            end
            `OMR_SYND_KIND_RNR: begin
                // a predicted QP's RNR NAKs are judged against the model at the end
                if (!allow_rnr && !predicted(sq.inst, sq.qpn))
                    diff = {diff, " RNR NAK not expected"};
            end
            `OMR_SYND_KIND_NAK: begin
                if (predicted(sq.inst, sq.qpn)) begin
                    // sequence errors only where the link broke the QP's packet sequence
                    if (w.synd[4:0] == `OMR_NAK_PSN_SEQ && !resp_model.impaired(sq.inst, sq.qpn))
                        diff = {
                            diff,
                            $sformatf(
                                " sequence-error NAK, but the link never reordered, dropped or corrupted a request frame of responder QP %s",
                                qkey(
                                    sq.inst, sq.qpn
                                )
                            )
                        };
                    else if (w.synd[4:0] != `OMR_NAK_PSN_SEQ)
                        diff = {diff, $sformatf(" NAK syndrome %02h not expected", w.synd)};
                end else if (w.synd[4:0] != `OMR_NAK_PSN_SEQ || !allow_nak_seq)
                    diff = {diff, $sformatf(" NAK syndrome %02h not expected", w.synd)};
                covered = int'(24'(w.psn - base));
                if (covered > req_psns_seen[k])
                    diff = {
                        diff,
                        $sformatf(" NAK PSN %06h beyond the %0d PSNs sent", w.psn, req_psns_seen[k])
                    };
            end
            default: diff = {diff, $sformatf(" syndrome kind %03b", w.synd[7:5])};
        endcase
        if (diff != "")
            omr_log::error("SB_ACK", $sformatf(
                           "%s: ACK from %s for QP %s: observed/expected:%s (%s)",
                           name,
                           src,
                           k,
                           diff,
                           w.convert2string()
                           ));
    endfunction

    // ----- Read response frames -----
    protected function void on_read_resp(string src, omr_wire_pkt w, omr_eth_frame f);
        string      k;
        string      diff;
        omr_ref_pkt p;
        bit         again;
        n_resp_frames++;
        k = qkey(other[src], w.dqpn);  // the requester QP the response is for
        if (!qp_of.exists(k)) begin
            omr_log::error("SB_RESP_FRAME", $sformatf(
                           "%s: %s sent a Read response for unknown QP %s: %s",
                           name,
                           src,
                           k,
                           w.convert2string()
                           ));
            return;
        end
        if (abandoned.exists(k)) return;
        again = 1'b0;
        if (resp_q[k].size() != 0 && resp_q[k][0].psn == w.psn) begin
            p                         = resp_q[k].pop_front();
            resp_sent[k][int'(w.psn)] = p;
            p.msg.resp_seen++;
        end else if (resp_sent.exists(k) && resp_sent[k].exists(int'(w.psn))) begin
            p     = resp_sent[k][int'(w.psn)];
            again = 1'b1;
            n_resp_again++;
        end else begin
            omr_log::error("SB_RESP_FRAME", $sformatf(
                           "%s: %s sent Read response PSN 0x%06h for QP %s: neither its next response (%s) nor one already sent: %s",
                           name,
                           src,
                           w.psn,
                           k,
                           (resp_q[k].size() != 0) ? $sformatf(
                               "0x%06h", resp_q[k][0].psn
                           ) : "none",
                           w.convert2string()
                           ));
            return;
        end
        diff = compare_pkt(p, w, f);
        if (diff != "") begin
            n_pkt_errors++;
            omr_log::error("SB_RESP_PKT", $sformatf(
                           "%s: QP %s Read response %0d%s of %s: observed/expected:%s\n  expected %s\n  observed %s",
                           name,
                           k,
                           p.index,
                           again ? " (sent again)" : "",
                           p.msg.convert2string(),
                           diff,
                           p.convert2string(),
                           w.convert2string()
                           ));
        end
        if (qp_of.exists(k)) cov.sample_pkt(w.opcode, qp_of[k].mtu_code);
    endfunction

    function void on_frame(string src, omr_eth_frame f);
        omr_wire_pkt w;
        n_frames++;
        if (ignore.exists(src)) return;
        w = omr_wire_pkt::decode(f);
        if (!w.ok) begin
            omr_log::error(
                "SB_FRAME", $sformatf(
                "%s: %s sent an undecodable frame (%s): %s", name, src, w.err, f.convert2string()));
            return;
        end
        if (w.is_ack()) on_ack(src, w);
        else if (w.is_request()) on_request(src, w, f);
        else if (w.is_read_resp()) on_read_resp(src, w, f);
        else
            omr_log::error("SB_FRAME", $sformatf(
                           "%s: %s sent opcode 0x%02h: %s", name, src, w.opcode, w.convert2string()
                           ));
    endfunction

    // ----- CQEs -----
    function void on_cqe(omr_cqe c);
        string      ck;
        string      diff;
        omr_ref_msg m;
        omr_cqe     e;
        n_cqes++;
        if (ignore.exists(c.inst)) return;
        if (watch_cq.exists($sformatf("%s.%0d", c.inst, c.cqn))) begin
            watched.push_back(c);
            return;
        end
        ck = $sformatf("%s.c%0d.q%0d.%s", c.inst, c.cqn, c.qpn, c.is_recv() ? "r" : "s");
        if (!cqe_q.exists(ck) || cqe_q[ck].size() == 0) begin
            omr_log::error("SB_CQE", $sformatf("%s: unexpected %s", name, c.convert2string()));
            return;
        end
        if (abandoned.exists(qkey(c.inst, c.qpn))) begin
            int found;
            found = -1;
            foreach (cqe_q[ck][i]) begin
                e = c.is_recv() ? cqe_q[ck][i].recv_cqe : cqe_q[ck][i].send_cqe;
                if (e.wqe_idx == c.wqe_idx) begin
                    found = i;
                    break;
                end
            end
            n_lenient++;
            if (found < 0) begin
                omr_log::error(
                    "SB_CQE", $sformatf(
                    "%s: CQE of a reset QP for no posted WQE: %s", name, c.convert2string()));
                return;
            end
            for (int i = 0; i < found; i++) void'(cqe_q[ck].pop_front());
        end
        m = cqe_q[ck].pop_front();
        e = c.is_recv() ? m.recv_cqe : m.send_cqe;
        if (!e.compare(c, diff)) begin
            omr_log::error("SB_CQE", $sformatf(
                           "%s: %s\n  expected %s\n  observed %s\n  message %s",
                           name,
                           diff,
                           e.convert2string(),
                           c.convert2string(),
                           m.convert2string()
                           ));
        end
        if (c.is_recv()) begin
            m.recv_cqe_seen = 1'b1;
            check_dest(m, !m.may_be_lost && !m.dest_lenient, "at its receive CQE");
        end else begin
            m.send_cqe_seen = 1'b1;
            if (m.is_read() && c.status == `OMR_CQS_SUCCESS)
                check_dest(m, !m.may_be_lost && !m.dest_lenient, "at its send CQE");
        end
    endfunction

    // ----- Memory writes -----
    protected function void on_write(string inst, omr_axi_burst b);
        int unsigned   db;
        bit            stray;
        byte unsigned  cq_bytes[longint unsigned];
        omr_mem_region r;
        n_write_bursts++;
        db    = mem[inst].bus_bytes();
        stray = 1'b0;
        foreach (b.beat_data[i]) begin
            longint unsigned ba;
            int              lo;
            int              hi;
            ba = b.beat_addr(i) & ~64'(db - 1);
            lo = -1;
            hi = -1;
            for (int j = 0; j < db; j++) begin
                if (b.beat_strb[i][j]) begin
                    if (lo < 0) lo = j;
                    hi = j;
                end
            end
            if (lo < 0) continue;
            r = regions[inst].find(ba + 64'(lo));
            if (r == null || !r.contains(ba + 64'(lo), ba + 64'(hi))) begin
                if (!stray)
                    omr_log::error("SB_STRAY_WRITE", $sformatf(
                                   "%s: %s memory written outside every buffer at 0x%0h..0x%0h: %s",
                                   name,
                                   inst,
                                   ba + 64'(lo),
                                   ba + 64'(hi),
                                   b.convert2string()
                                   ));
                stray = 1'b1;
                continue;
            end
            if (r.kind == "dest" && r.msg != null) begin
                if (b.done_cycle > r.msg.payload_done) r.msg.payload_done = b.done_cycle;
                if (r.msg.cqe_aw_cycle != 0 && b.done_cycle >= r.msg.cqe_aw_cycle)
                    omr_log::error("SB_CQE_ORDER", $sformatf(
                                   "%s: payload write answered at cycle %0d after the receive CQE write was issued at cycle %0d: %s",
                                   name,
                                   b.done_cycle,
                                   r.msg.cqe_aw_cycle,
                                   r.msg.convert2string()
                                   ));
            end
            if (r.kind == "cq") begin
                for (int j = lo; j <= hi; j++)
                if (b.beat_strb[i][j]) cq_bytes[ba+64'(j)] = b.beat_data[i][8*j+:8];
            end
        end
        // receive CQEs in this burst: issued only after their payload writes were answered
        foreach (cq_bytes[a]) begin
            bit     [255:0] v;
            bit             full;
            omr_cqe         c;
            string          rk;
            if ((a & 64'd31) != 0) continue;
            full = 1'b1;
            for (int j = 0; j < 32; j++) begin
                if (!cq_bytes.exists(a + 64'(j))) begin
                    full = 1'b0;
                    break;
                end
                v[8*j+:8] = cq_bytes[a+64'(j)];
            end
            if (!full) continue;
            c = new();
            c.unpack(v);
            rk = $sformatf("%s.%0d.%0d", inst, c.qpn, c.wqe_idx);
            if (!c.is_recv()) begin
                // a Read's send CQE: after every placement write of the Read is answered
                if (c.opcode != `OMR_CQE_OP_READ || !read_by_idx.exists(rk)) continue;
                read_by_idx[rk].cqe_aw_cycle = b.addr_cycle;
                if (read_by_idx[rk].payload_done >= b.addr_cycle)
                    omr_log::error("SB_CQE_ORDER", $sformatf(
                                   "%s: Read CQE write issued at cycle %0d, placement write answered at cycle %0d: %s",
                                   name,
                                   b.addr_cycle,
                                   read_by_idx[rk].payload_done,
                                   read_by_idx[rk].convert2string()
                                   ));
                continue;
            end
            if (!recv_by_idx.exists(rk)) continue;
            recv_by_idx[rk].cqe_aw_cycle = b.addr_cycle;
            if (recv_by_idx[rk].payload_done >= b.addr_cycle)
                omr_log::error("SB_CQE_ORDER", $sformatf(
                               "%s: receive CQE write issued at cycle %0d, payload write answered at cycle %0d: %s",
                               name,
                               b.addr_cycle,
                               recv_by_idx[rk].payload_done,
                               recv_by_idx[rk].convert2string()
                               ));
        end
    endfunction

    // ----- Destination memory -----
    function void check_dest(omr_ref_msg m, bit strict, string when);
        omr_mem_access mm;
        int            bad;
        int            first_bad;
        int            unwritten;
        mm        = mem[m.dest_inst()];
        bad       = 0;
        unwritten = 0;
        first_bad = -1;
        if (m.is_send() && m.rwqe == null) begin
            // no receive WQE bound: nothing may be placed, and there is nowhere to look
            m.mem_checked = 1'b1;
            return;
        end
        foreach (m.payload[i]) begin
            longint unsigned a;
            a = m.dest_of(i);
            if (a == '1 || !mm.is_written(a)) begin
                if (strict || a == '1) begin
                    unwritten++;
                    if (first_bad < 0) first_bad = i;
                end
            end else if (mm.read_byte(a) != m.payload[i]) begin
                bad++;
                if (first_bad < 0) first_bad = i;
            end
        end
        if (bad != 0 || unwritten != 0)
            omr_log::error("SB_MEM", $sformatf(
                           "%s: %s: destination %0d bytes wrong, %0d never written (first at offset %0d: 0x%02h, expected 0x%02h) %s",
                           name,
                           when,
                           bad,
                           unwritten,
                           first_bad,
                           mm.read_byte(
                               m.dest_of(first_bad)
                           ),
                           m.payload[first_bad],
                           m.convert2string()
                           ));
        if (m.is_send() || m.is_read()) begin
            // each receive SGE (a Read's own SGEs): the bytes past the message and the guard
            // bytes stay unwritten
            int unsigned used;
            omr_fw_wqe   sw;
            used = 0;
            sw   = m.is_read() ? m.wqe : m.rwqe;
            foreach (sw.sge_len[k]) begin
                longint unsigned a0;
                int unsigned     l;
                int unsigned     placed;
                l  = sw.sge_len[k];
                a0 = sw.sge_addr[k];
                if (l == 0) continue;
                placed = (m.payload.size() - used < l) ? m.payload.size() - used : l;
                used += placed;
                for (int unsigned b = placed; b < l; b++)
                if (mm.is_written(a0 + 64'(b))) begin
                    omr_log::error("SB_GUARD", $sformatf(
                                   "%s: %s: receive SGE %0d byte %0d written past the message (%0d bytes placed there): %s",
                                   name,
                                   when,
                                   k,
                                   b,
                                   placed,
                                   m.convert2string()
                                   ));
                    break;
                end
                for (int unsigned g = 1; g <= m.guard; g++)
                if (mm.is_written(a0 - 64'(g)) || mm.is_written(a0 + 64'(l) + 64'(g - 1))) begin
                    omr_log::error("SB_GUARD", $sformatf(
                                   "%s: %s: guard byte written around receive SGE %0d of %s",
                                   name,
                                   when,
                                   k,
                                   m.convert2string()
                                   ));
                    break;
                end
            end
            m.mem_checked = 1'b1;
            return;
        end
        for (int unsigned g = 1; g <= m.guard; g++) begin
            if (mm.is_written(
                    m.dst_addr - 64'(g)
                ) || mm.is_written(
                    m.dst_addr + 64'(m.payload.size()) + 64'(g - 1)
                )) begin
                omr_log::error("SB_GUARD", $sformatf(
                               "%s: %s: guard byte written around the destination of %s",
                               name,
                               when,
                               m.convert2string()
                               ));
                break;
            end
        end
        m.mem_checked = 1'b1;
    endfunction

    virtual task run();
        foreach (deliv_mbx[i]) begin
            automatic string inst = i;
            fork
                forever begin
                    omr_eth_frame f;
                    deliv_mbx[inst].get(f);
                    if (resp_model != null) resp_model.on_frame(inst, f);
                end
            join_none
        end
        foreach (frame_mbx[i]) begin
            automatic string inst = i;
            fork
                forever begin
                    omr_eth_frame f;
                    frame_mbx[inst].get(f);
                    on_frame(inst, f);
                end
                forever begin
                    omr_cqe c;
                    cqe_mbx[inst].get(c);
                    on_cqe(c);
                end
                forever begin
                    omr_axi_burst b;
                    wr_mbx[inst].get(b);
                    on_write(inst, b);
                end
            join_none
        end
    endtask

    function void final_checks();
        int unsigned n_missing;
        n_missing = 0;
        foreach (msgs[i]) begin
            omr_ref_msg m;
            m = msgs[i];
            if (!m.may_be_lost && !m.complete()) begin
                n_missing++;
                if (n_missing <= 10)
                    omr_log::error("SB_MISSING", $sformatf(
                                   "%s: incomplete at end of test: %0d of %0d packets, %0d of %0d Read responses, send CQE %s, receive CQE %s: %s",
                                   name,
                                   m.pkts_seen,
                                   m.pkts.size(),
                                   m.resp_seen,
                                   m.resp_pkts.size(),
                                   (m.send_cqe == null) ? "none expected" : (m.send_cqe_seen ? "seen" : "MISSING"),
                                   (m.recv_cqe == null) ? "none expected" : (m.recv_cqe_seen ? "seen" : "MISSING"),
                                   m.convert2string()
                                   ));
            end
            check_dest(m, !m.may_be_lost && !m.dest_lenient, "at end of test");
            if (m.cqe_aw_cycle != 0 && m.payload_done >= m.cqe_aw_cycle)
                omr_log::error("SB_CQE_ORDER", $sformatf(
                               "%s: receive CQE write issued at cycle %0d before payload write response at cycle %0d: %s",
                               name,
                               m.cqe_aw_cycle,
                               m.payload_done,
                               m.convert2string()
                               ));
        end
        if (n_missing != 0)
            omr_log::error("SB_MISSING", $sformatf(
                           "%s: %0d messages incomplete at end of test", name, n_missing));
        check_responses();
    endfunction

    static function bit resp_match(omr_ref_resp::resp_t e, omr_ref_resp::resp_t o);
        if (e.psn != o.psn) return 1'b0;
        if (e.synd[7:5] == `OMR_SYND_KIND_RNR) return o.synd[7:5] == `OMR_SYND_KIND_RNR;
        return e.synd == o.synd;
    endfunction

    // The model's required responses of each predicted QP appear in order among its ACK frames;
    // every NAK and RNR NAK observed is one of them.
    function void check_responses();
        int unsigned n_qp;
        int unsigned n_req;
        if (resp_model == null) return;
        n_qp  = 0;
        n_req = 0;
        foreach (resp_model.qps[k]) begin
            omr_ref_resp::resp_t exp  [$];
            omr_ref_resp::resp_t obs  [$];
            int unsigned         j;
            string               inst;
            int unsigned         qpn;
            inst = resp_model.qps[k].inst;
            qpn  = resp_model.qps[k].qpn;
            if (!predicted(inst, qpn) || ignore.exists(inst)) continue;
            exp = resp_model.exp_resp[k];
            if (obs_resp.exists(k)) obs = obs_resp[k];
            n_qp++;
            n_req += exp.size();
            j = 0;
            foreach (obs[i]) begin
                if (j < exp.size() && resp_match(exp[j], obs[i])) begin
                    j++;
                end else if (obs[i].synd[7:5] != `OMR_SYND_KIND_ACK) begin
                    omr_log::error("SB_RESP", $sformatf(
                                   "%s: responder QP %s sent syndrome 0x%02h PSN 0x%06h (its ACK frame %0d), not predicted; next predicted: %s",
                                   name,
                                   k,
                                   obs[i].synd,
                                   obs[i].psn,
                                   i,
                                   (j < exp.size()) ? $sformatf(
                                       "0x%02h PSN 0x%06h (%s)", exp[j].synd, exp[j].psn, exp[j].why
                                   ) : "none"
                                   ));
                    return;
                end
            end
            if (j != exp.size())
                omr_log::error("SB_RESP", $sformatf(
                               "%s: responder QP %s: predicted response %0d of %0d, syndrome 0x%02h PSN 0x%06h (%s), not among its %0d ACK frames",
                               name,
                               k,
                               j,
                               exp.size(),
                               exp[j].synd,
                               exp[j].psn,
                               exp[j].why,
                               obs.size()
                               ));
        end
        omr_log::info(
            "SB", $sformatf(
            "%s: responses of %0d predicted QPs checked, %0d required responses", name, n_qp, n_req
            ));
    endfunction

    // The responder's event counters of one instance against the model's counts (values read
    // after the traffic settled, counted since bring-up).
    function void check_resp_counters(string inst, longint unsigned in_order, longint unsigned dup,
                                      longint unsigned oos, longint unsigned nak,
                                      longint unsigned rnr);
        string d;
        if (resp_model == null || ignore.exists(inst)) return;
        if (abandoned.size() != 0 || !resp_model.counters_predicted.exists(
                inst
            ) || !resp_model.counters_predicted[inst]) begin
            omr_log::info("SB", $sformatf(
                          "%s: %s responder counters not compared (%s)",
                          name,
                          inst,
                          (abandoned.size() != 0) ? "QPs abandoned" : "QPs not predicted"
                          ));
            return;
        end
        d = "";
        if (in_order != resp_model.n_in_order[inst])
            d = {d, $sformatf(" in order %0d/%0d", in_order, resp_model.n_in_order[inst])};
        if (dup != resp_model.n_dup[inst])
            d = {d, $sformatf(" duplicate %0d/%0d", dup, resp_model.n_dup[inst])};
        if (oos != resp_model.n_oos[inst])
            d = {d, $sformatf(" out of sequence %0d/%0d", oos, resp_model.n_oos[inst])};
        if (nak != resp_model.n_nak[inst])
            d = {d, $sformatf(" NAK %0d/%0d", nak, resp_model.n_nak[inst])};
        if (rnr != resp_model.n_rnr[inst])
            d = {d, $sformatf(" RNR NAK %0d/%0d", rnr, resp_model.n_rnr[inst])};
        if (d != "")
            omr_log::error("SB_RESP_COUNT", $sformatf(
                           "%s: %s responder counters observed/predicted:%s (%s)",
                           name,
                           inst,
                           d,
                           resp_model.summary(
                               inst
                           )
                           ));
        else
            omr_log::info("SB", $sformatf(
                          "%s: responder counters as predicted: %s", name, resp_model.summary(inst)
                          ));
    endfunction

    // The RX drop counters of one instance (by reason, 1 .. 13) against the model's drops.
    function void check_rx_drops(string inst, longint unsigned by_reason[int]);
        string           d;
        longint unsigned total;
        if (resp_model == null || ignore.exists(inst)) return;
        if (abandoned.size() != 0) return;
        d     = "";
        total = 0;
        foreach (by_reason[r]) begin
            total += by_reason[r];
            if (r == `OMR_DROP_MAC_ERR || r == `OMR_DROP_UDP_CSUM || r == `OMR_DROP_QP_STATE ||
                r == `OMR_DROP_QPN) begin
                if (by_reason[r] != resp_model.drops_expected(inst, r))
                    d = {
                        d,
                        $sformatf(
                            " reason %0d: %0d/%0d",
                            r,
                            by_reason[r],
                            resp_model.drops_expected(
                                inst, r
                            )
                        )
                    };
            end
        end
        if (total != resp_model.drops_expected_total(inst))
            d = {d, $sformatf(" total %0d/%0d", total, resp_model.drops_expected_total(inst))};
        if (d != "")
            omr_log::error("SB_RX_DROP", $sformatf(
                           "%s: %s RX drop counters observed/predicted from the link's history:%s",
                           name,
                           inst,
                           d
                           ));
    endfunction

    virtual function void report();
        string s;
        s = $sformatf(
            "%s: %0d messages, %0d frames (%0d requests, %0d ACK/NAK, %0d Read responses, %0d of them sent again), %0d READ_REQs resent (%0d shortened), %0d CQEs, %0d write bursts, %0d lenient matches",
            name,
            msgs.size(),
            n_frames,
            n_req_frames,
            n_ack_frames,
            n_resp_frames,
            n_resp_again,
            n_read_resent,
            n_read_short,
            n_cqes,
            n_write_bursts,
            n_lenient
        );
        omr_log::info("SB", s);
        foreach (n_kind[k])
        omr_log::info("SB", $sformatf("%s: syndrome 0x%02h: %0d frames", name, k, n_kind[k]));
        final_checks();
        super.report();
    endfunction
endclass
