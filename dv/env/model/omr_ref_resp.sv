// omr_ref_resp: the reference model of the responder's PSN check and of the RX checks that the
// link model's impairments reach, fed with every frame the link delivers to an instance, in
// delivery order (omr_link delivered()), so that its predictions follow the link's history of
// drops, duplicates, reorders and corruptions per QP. From the Transport document ("PSN
// arithmetic", "Acknowledgement", "Checks on receive") and the Responder document ("PSN check",
// "Acknowledgement and coalescing"):
// - a corrupted copy is dropped by the RX parser: reason MAC_ERR when the link set tuser, else
//   UDP_CSUM when the flipped bit lies past the UDP header (every such bit is under the UDP
//   checksum, which a one-bit flip always changes), else some reason (counted in total only);
// - a request for a QP not created here is dropped with reason QP_STATE;
// - with e the QP's expected PSN and d = (psn - e) mod 2^24: d = 0 and a Write opcode is in
//   order (e advances by one, under selective repeat also past the consecutive received PSNs
//   of the bitmap; the episode ends); a Write with immediate without a receive WQE gets an RNR
//   NAK at e instead; (e - psn) mod 2^24 in 1 .. 2^23 is a duplicate, answered at once by an
//   ACK with PSN e - 1; anything else is out of sequence: a sequence-error NAK with PSN e if no
//   NAK was sent in the episode, and under selective repeat, for 1 <= d <= 128 and a Write
//   without immediate, the PSN is recorded as received;
// - responses that must appear, in order, among the responder's ACK frames of the QP: the NAKs
//   and RNR NAKs above (no others), the duplicate ACKs, the ACK of every in-order packet with
//   the ack-request bit and of every in-order packet that filled a selective-repeat gap (PSN
//   e - 1 after the update). ACKs from the coalescing count and timer depend on timing and may
//   appear anywhere.
// Send packets (serve_send set, the receive-WQE path built) are sequenced like Write packets; a
// Send's first or only packet, like a Write with immediate's last or only packet, consumes a
// receive WQE, and gets an RNR NAK at e when none is left. With rnr_retry set (retransmission
// built) the RNR NAK starts a NAK episode like a sequence-error NAK (no sequence-error NAK for
// the packets behind it until e is received; they may arrive out of sequence without a link
// impairment) and the QP stays predicted; under selective repeat only Write packets without
// immediate are recorded in the bitmap.
// Read requests (serve_read set, Transport, "RDMA Read"): a READ_REQ at e is accepted (the
// read-request table never full in the tests that set it: a Read fence allows one Read per QP
// outstanding) and e advances by its response count n = max(1, ceil(L / MTU)) (under
// selective repeat the bitmap shifts by n); no response is required of it (its response
// frames are the scoreboard's). A READ_REQ before e is a duplicate Read: answered from the
// table, not acknowledged, so nothing is required. The responder's event counters for Reads are
// not specified: the instance's counters stop being compared once a Read arrives.
// Per instance it counts in-order, duplicate and out-of-sequence packets, NAKs (sequence and
// invalid request) and RNR NAKs as the responder's events 0, 1, 2, 4 and 5 count them, and the
// expected drops per reason. A QP stops being predicted after an event the model does not
// follow (an RNR NAK without rnr_retry, a Read request, a Send without serve_send); the
// instance's counters then stop being compared.
// impaired() tells whether the link reordered, dropped or corrupted any request frame of a QP:
// only such QPs may see out-of-sequence packets and sequence-error NAKs.
class omr_ref_resp;
    typedef struct {
        bit [7:0]  synd;
        bit [23:0] psn;
        string     why;
    } resp_t;

    typedef struct {
        string       inst;
        int unsigned qpn;
        bit [23:0]   epsn;
        bit          sr;
        bit          nak_sent;
        bit [127:0]  bitmap;
        int unsigned rq_posted;
        int unsigned rq_used;
        bit          predicted;
        bit          rnr_episode;
        int unsigned mtu;
    } qp_t;

    qp_t qps[string];
    resp_t exp_resp[string][$];  // per responder QP ("inst.qpn")
    bit impaired_qp[string];  // per responder QP: a request frame of it was impaired
    int unsigned n_in_order[string];
    int unsigned n_dup[string];
    int unsigned n_oos[string];
    int unsigned n_nak[string];
    int unsigned n_rnr[string];
    int unsigned n_drop[string][int];  // per receiving instance and drop reason
    int unsigned n_drop_any[string];  // drops whose reason is not predicted
    int unsigned n_frames[string];
    bit counters_predicted[string];
    int unsigned num_qp;
    bit serve_send;
    bit rnr_retry;
    bit serve_read;

    function new(int unsigned num_qp);
        this.num_qp = num_qp;
        serve_send  = 1'b0;
        rnr_retry   = 1'b0;
        serve_read  = 1'b0;
    endfunction

    static function string key(string inst, int unsigned qpn);
        return $sformatf("%s.%0d", inst, qpn);
    endfunction

    protected function void init_inst(string inst);
        if (n_frames.exists(inst)) return;
        n_frames[inst]           = 0;
        n_in_order[inst]         = 0;
        n_dup[inst]              = 0;
        n_oos[inst]              = 0;
        n_nak[inst]              = 0;
        n_rnr[inst]              = 0;
        n_drop_any[inst]         = 0;
        counters_predicted[inst] = 1'b1;
    endfunction

    // A QP was created (or created again): as a responder it expects its initial PSN.
    function void add_qp(omr_fw_qp q);
        qp_t   s;
        string k;
        init_inst(q.inst);
        k             = key(q.inst, q.qpn);
        s.inst        = q.inst;
        s.qpn         = q.qpn;
        s.epsn        = q.init_epsn;
        s.sr          = (q.retx_mode == `OMR_RETX_SR);
        s.nak_sent    = 1'b0;
        s.bitmap      = '0;
        s.rq_posted   = 0;
        s.rq_used     = 0;
        s.predicted   = 1'b1;
        s.rnr_episode = 1'b0;
        s.mtu         = 128 << q.mtu_code;
        qps[k]        = s;
        exp_resp[k].delete();
    endfunction

    // A receive WQE was posted (and its doorbell rung before any request that needs it).
    function void add_recv(omr_fw_qp q);
        string k;
        k = key(q.inst, q.qpn);
        if (qps.exists(k)) qps[k].rq_posted++;
    endfunction

    // The link reordered, dropped or corrupted a request frame for QP qpn of instance inst.
    function void mark_impaired(string inst, int unsigned qpn);
        impaired_qp[key(inst, qpn)] = 1'b1;
    endfunction

    function bit impaired(string inst, int unsigned qpn);
        return impaired_qp.exists(key(inst, qpn));
    endfunction

    // Whether the responses of QP (inst, qpn) are predicted
    function bit predicts(string inst, int unsigned qpn);
        string k;
        k = key(inst, qpn);
        return qps.exists(k) && qps[k].predicted;
    endfunction

    // Stop predicting QP k (a test gave it up: reset under traffic, a fault of its own)
    function void forget(string k, string why);
        if (qps.exists(k)) stop_predicting(k, why);
    endfunction

    protected function void stop_predicting(string k, string why);
        if (!qps[k].predicted) return;
        qps[k].predicted                = 1'b0;
        counters_predicted[qps[k].inst] = 1'b0;
        omr_log::info("MODEL_RESP", $sformatf("QP %s no longer predicted: %s", k, why));
    endfunction

    protected function void expect_drop(string inst, int reason);
        if (!n_drop[inst].exists(reason)) n_drop[inst][reason] = 0;
        n_drop[inst][reason]++;
    endfunction

    protected function void push_resp(string k, bit [7:0] synd, bit [23:0] psn, string why);
        resp_t r;
        r.synd = synd;
        r.psn  = psn;
        r.why  = why;
        exp_resp[k].push_back(r);
    endfunction

    static function bit is_write_op(bit [7:0] op);
        return op[7:3] == `OMR_OPC_WRITE;
    endfunction

    static function bit is_imm_op(bit [7:0] op);
        return op == `OMR_OP_WRITE_LAST_IMM || op == `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    static function bit is_send_op(bit [7:0] op);
        return op[7:3] == `OMR_OPC_SEND;
    endfunction

    // Placed out of sequence under selective repeat: a Write packet without immediate (the
    // responder discards out-of-sequence Send packets and Read requests)
    static function bit is_sr_placed_op(bit [7:0] op);
        return !is_imm_op(op) && !is_send_op(op) && op != `OMR_OP_READ_REQ;
    endfunction

    // The packet that takes a receive WQE: a Write with immediate's last or only packet, a
    // Send's first or only packet
    static function bit takes_rwqe(bit [7:0] op);
        return is_imm_op(op) || op == `OMR_OP_SEND_FIRST || op == `OMR_OP_SEND_ONLY ||
            op == `OMR_OP_SEND_ONLY_IMM;
    endfunction

    // One frame delivered to instance inst's RX.
    function void on_frame(string inst, omr_eth_frame f);
        omr_wire_pkt        w;
        string              k;
        qp_t                s;
        bit          [23:0] d;
        init_inst(inst);
        n_frames[inst]++;
        if (f.corrupted) begin
            int unsigned l2;
            l2 = (f.data.size() > 13 && {f.data[12], f.data[13]} == `OMR_ETHERTYPE_VLAN) ?
                `OMR_ETH_HDR_BYTES + `OMR_VLAN_TAG_BYTES : `OMR_ETH_HDR_BYTES;
            if (f.tuser) expect_drop(inst, `OMR_DROP_MAC_ERR);
            else if (f.corrupt_off >= int'(l2 + `OMR_IPV4_HDR_BYTES + `OMR_UDP_HDR_BYTES))
                expect_drop(inst, `OMR_DROP_UDP_CSUM);
            else n_drop_any[inst]++;
            return;
        end
        w = omr_wire_pkt::decode(f);
        if (!w.ok || !w.is_request()) return;
        if (w.dqpn >= num_qp) begin
            expect_drop(inst, `OMR_DROP_QPN);
            return;
        end
        k = key(inst, w.dqpn);
        if (!qps.exists(k)) begin
            expect_drop(inst, `OMR_DROP_QP_STATE);
            return;
        end
        s = qps[k];
        if (!s.predicted) return;
        d = w.psn - s.epsn;
        if (serve_read && w.opcode == `OMR_OP_READ_REQ) begin
            counters_predicted[inst] = 1'b0;
            if (d == 0) begin
                int unsigned n;
                n = (w.msg_len == 0) ? 1 : (int'(w.msg_len) + s.mtu - 1) / s.mtu;
                s.epsn += 24'(n);
                s.nak_sent    = 1'b0;
                s.rnr_episode = 1'b0;
                if (s.sr) s.bitmap = (n >= 128) ? '0 : (s.bitmap >> n);
                qps[k] = s;
                return;
            end else if (24'(s.epsn - w.psn) >= 24'd1 && 24'(s.epsn - w.psn) <= 24'h80_0000) begin
                return;  // a duplicate Read: answered from the read-request table
            end
        end
        if (d == 0) begin
            if (!is_write_op(w.opcode) && !(serve_send && is_send_op(w.opcode))) begin
                n_nak[inst]++;
                push_resp(k, {`OMR_SYND_KIND_NAK, `OMR_NAK_INV_REQ}, s.epsn,
                          "expected Send or Read");
                qps[k] = s;
                stop_predicting(k, "a Send or Read request");
                return;
            end
            if (takes_rwqe(w.opcode) && s.rq_used == s.rq_posted) begin
                n_rnr[inst]++;
                push_resp(k, {`OMR_SYND_KIND_RNR, 5'd0}, s.epsn, $sformatf(
                          "opcode 0x%02h PSN 0x%06h, no receive WQE", w.opcode, w.psn));
                if (rnr_retry) begin
                    s.nak_sent    = 1'b1;
                    s.rnr_episode = 1'b1;
                    qps[k]        = s;
                    return;
                end
                qps[k] = s;
                stop_predicting(k, "an RNR NAK");
                return;
            end
            if (takes_rwqe(w.opcode)) s.rq_used++;
            n_in_order[inst]++;
            s.nak_sent    = 1'b0;
            s.rnr_episode = 1'b0;
            s.epsn++;
            if (s.sr) begin
                int unsigned t;
                t = 0;
                while (t < 128 && s.bitmap[t]) t++;
                s.epsn += 24'(t);
                s.bitmap = (t >= 127) ? '0 : (s.bitmap >> (t + 1));
                if (t != 0) push_resp(k, 8'h00, s.epsn - 24'd1, "gap filled");
                else if (w.ack_req()) push_resp(k, 8'h00, s.epsn - 24'd1, "ack request");
            end else if (w.ack_req()) begin
                push_resp(k, 8'h00, s.epsn - 24'd1, "ack request");
            end
        end else if (24'(s.epsn - w.psn) >= 24'd1 && 24'(s.epsn - w.psn) <= 24'h80_0000) begin
            n_dup[inst]++;
            push_resp(k, 8'h00, s.epsn - 24'd1, $sformatf("duplicate PSN 0x%06h", w.psn));
        end else begin
            n_oos[inst]++;
            if (!s.nak_sent) begin
                n_nak[inst]++;
                s.nak_sent = 1'b1;
                push_resp(k, {`OMR_SYND_KIND_NAK, `OMR_NAK_PSN_SEQ}, s.epsn, $sformatf(
                          "out of sequence PSN 0x%06h", w.psn));
            end
            if (s.sr && d >= 24'd1 && d <= 24'd128 && is_sr_placed_op(w.opcode))
                s.bitmap[int'(d)-1] = 1'b1;
            if (!impaired(inst, w.dqpn) && !s.rnr_episode)
                omr_log::error("MODEL_RESP", $sformatf(
                               {
                                   "QP %s: out-of-sequence PSN 0x%06h (expected 0x%06h) delivered, ",
                                   "but the link impaired no request frame of it"
                               },
                               k,
                               w.psn,
                               s.epsn
                               ));
        end
        qps[k] = s;
    endfunction

    function int unsigned drops_expected(string inst, int reason);
        if (!n_drop.exists(inst) || !n_drop[inst].exists(reason)) return 0;
        return n_drop[inst][reason];
    endfunction

    function int unsigned drops_expected_total(string inst);
        int unsigned n;
        n = n_drop_any.exists(inst) ? n_drop_any[inst] : 0;
        if (n_drop.exists(inst)) foreach (n_drop[inst][r]) n += n_drop[inst][r];
        return n;
    endfunction

    function string summary(string inst);
        init_inst(inst);
        return $sformatf(
            {
                "%s: %0d frames delivered, %0d in order, %0d duplicate, %0d out of sequence, ",
                "%0d NAK, %0d RNR NAK, %0d drops"
            },
            inst,
            n_frames[inst],
            n_in_order[inst],
            n_dup[inst],
            n_oos[inst],
            n_nak[inst],
            n_rnr[inst],
            drops_expected_total(
                inst
            )
        );
    endfunction
endclass
