// resp_qp: one QP of the responder unit test: its context configuration (state, retransmission
// mode, peer address bundle, receive CQ, RQ producer index), the reference state of the
// responder's words (expected PSN, MSN, RQ consumer index, pending-ACK count, NAK-sent flag,
// selective-repeat bitmap, open message, refused flag, and whether a scatter write of the QP
// failed) kept by resp_model, and the
// requester-side packet generator state (the packet each PSN stands for, the next new PSN, the
// message being generated: every packet of a message carries its whole length).
class resp_qp extends omr_component;
    int unsigned qpn;
    // Configuration (context words 0, 1, 2, 5, 11)
    bit [2:0] state;
    bit sr;  // selective repeat
    bit vlan_en;
    bit [15:0] vlan_tci;
    bit [4:0] min_rnr;
    bit [47:0] dmac;
    bit [15:0] sport;
    bit [31:0] dip;
    bit [23:0] rqpn;
    bit [5:0] dscp;
    bit [15:0] rcq;
    bit [15:0] rq_pi;
    // Reference responder state
    bit [23:0] epsn;
    bit [23:0] rmsn;
    bit [15:0] rq_ci;
    int unsigned ack_pend;
    bit nak_sent;
    bit [127:0] bitmap;
    bit [1:0] msg_state;  // OMR_MSG_*
    bit [31:0] recv_off;  // payload bytes of the open message
    bit refused;
    bit rsp_err;  // a scatter write failed: the QP's packets are dropped until it is re-created
    bit rnr_episode;  // the NAK episode open since the last NAK was started by an RNR NAK
    // Generator
    resp_pkt by_psn[int unsigned];
    bit [23:0] next_new;  // first PSN never generated
    bit [23:0] np;  // next PSN the requester sends
    bit in_msg;
    longint unsigned msg_base;
    int unsigned msg_off;
    int unsigned msg_len;  // length of the message being generated
    int unsigned mid_left;  // middle packets still to generate
    int unsigned last_len;  // payload of its last packet
    int unsigned mtu;  // 256, 1024 or 4096; context word 0 carries its code
    longint unsigned region;
    int unsigned ack_last_pct;  // ack-request bit on last and only packets
    int unsigned ack_other_pct;  // on first and middle packets

    function new(string name, int unsigned qpn, longint unsigned region);
        super.new(name);
        this.qpn      = qpn;
        this.region   = region;
        state         = `OMR_QPS_RTS;
        sr            = rng.percent(50);
        vlan_en       = rng.percent(30);
        vlan_tci      = 16'(rng.next32());
        min_rnr       = 5'(rng.next32());
        dmac          = 48'(rng.next64());
        sport         = rng.percent(30) ? 16'd0 : 16'(rng.next32());
        dip           = rng.next32();
        rqpn          = 24'(rng.next32());
        dscp          = 6'(rng.next32());
        rcq           = 16'(rng.next32());
        rq_ci         = 16'(rng.next32());
        rq_pi         = 16'(rq_ci + 16'(rng.range(50, 1000)));
        // Initial PSNs anywhere, often just below the 24-bit wrap
        epsn          = rng.percent(40) ? 24'(24'hffffff - rng.range(0, 40)) : 24'(rng.next32());
        rmsn          = 24'(rng.next32());
        ack_pend      = 0;
        nak_sent      = 1'b0;
        bitmap        = '0;
        msg_state     = `OMR_MSG_NONE;
        recv_off      = 0;
        refused       = 1'b0;
        rsp_err       = 1'b0;
        rnr_episode   = 1'b0;
        next_new      = epsn;
        np            = epsn;
        in_msg        = 1'b0;
        mtu           = 256;
        ack_last_pct  = 100;
        ack_other_pct = 10;
        msg_base      = region;
    endfunction

    // Firmware re-creates the QP (data structures document, QP context: words 6 to 15 zero
    // except the initial PSN, then receive WQEs posted by the RQ doorbell); the configuration
    // words stay. The requester side starts again from the new PSN with no message open.
    function void recreate();
        epsn        = rng.percent(40) ? 24'(24'hffffff - rng.range(0, 40)) : 24'(rng.next32());
        rmsn        = 24'd0;
        rq_ci       = 16'd0;
        rq_pi       = 16'(rng.range(50, 1000));
        ack_pend    = 0;
        nak_sent    = 1'b0;
        bitmap      = '0;
        msg_state   = `OMR_MSG_NONE;
        recv_off    = 0;
        refused     = 1'b0;
        rsp_err     = 1'b0;
        rnr_episode = 1'b0;
        by_psn.delete();
        next_new = epsn;
        np       = epsn;
        in_msg   = 1'b0;
        mid_left = 0;
        msg_off  = 0;
    endfunction

    // MTU code of context word 0: MTU = 128 << code (data structures document, word 0)
    function bit [2:0] mtu_code();
        case (mtu)
            256: return 3'd1;
            512: return 3'd2;
            1024: return 3'd3;
            2048: return 3'd4;
            4096: return 3'd5;
            default: omr_log::error("RESP_MTU", $sformatf("QP %0d: MTU %0d has no code", qpn, mtu));
        endcase
        return 3'd0;
    endfunction

    // The context line as firmware set it up (reset words zero except the responder's own)
    function bit [1023:0] line();
        bit [1023:0] l;
        l                            = '0;
        l[`OMR_CTX_STATE_LSB+:3]     = state;
        l[`OMR_CTX_RETX_MODE_LSB]    = sr;
        l[`OMR_CTX_VLAN_EN_LSB]      = vlan_en;
        l[`OMR_CTX_MTU_LSB+:3]       = mtu_code();
        l[`OMR_CTX_VLAN_TCI_LSB+:16] = vlan_tci;
        l[`OMR_CTX_MIN_RNR_LSB+:5]   = min_rnr;
        l[`OMR_CTX_DMAC_LSB+:48]     = dmac;
        l[`OMR_CTX_SPORT_LSB+:16]    = sport;
        l[`OMR_CTX_DIP_LSB+:32]      = dip;
        l[`OMR_CTX_RQPN_LSB+:24]     = rqpn;
        l[`OMR_CTX_DSCP_LSB+:6]      = dscp;
        l[`OMR_CTX_RCQ_LSB+:16]      = rcq;
        l[`OMR_CTX_EPSN_LSB+:24]     = epsn;
        l[`OMR_CTX_RMSN_LSB+:24]     = rmsn;
        l[`OMR_CTX_RQ_CI_LSB+:16]    = rq_ci;
        l[`OMR_CTX_RQ_PI_LSB+:16]    = rq_pi;
        // words 6 to 9 and 15 belong to other units: filler they would hold
        l[`OMR_CTX_NPSN_LSB+:64]     = rng.next64();
        l[`OMR_CTX_UNA_PSN_LSB+:24]  = 24'(rng.next32());
        return l;
    endfunction

    // The packet a PSN stands for, built in PSN order: messages of one to six packets (an only
    // packet, or a first, zero to four middle packets and a last), first and middle packets one
    // MTU, last and only packets 0..MTU bytes, a quarter of the last packets with immediate data,
    // the ack-request bit on last packets and now and then. The message length is drawn with
    // its first packet and carried by every packet (transport document, transport header).
    function resp_pkt pkt(bit [23:0] psn);
        while (!by_psn.exists(
            int'(psn)
        )) begin
            resp_pkt p;
            p     = new();
            p.qpn = qpn;
            p.psn = next_new;
            p.key = rng.next32();
            p.imm = rng.next32();
            if (!in_msg) begin
                msg_base = region + 64'(rng.range(0, 1 << 20));
                msg_off  = 0;
                last_len = rng.percent(10) ? 0 : rng.range(1, mtu);
                if (rng.range(0, 99) < 45) begin
                    p.opcode      = rng.percent(25) ? `OMR_OP_WRITE_ONLY_IMM : `OMR_OP_WRITE_ONLY;
                    msg_len       = last_len;
                    p.payload_len = last_len;
                end else begin
                    p.opcode = `OMR_OP_WRITE_FIRST;
                    in_msg   = 1'b1;
                    mid_left = 0;
                    while (mid_left < 4 && rng.percent(60)) mid_left++;
                    msg_len       = (mid_left + 1) * mtu + last_len;
                    p.payload_len = mtu;
                end
            end else if (mid_left != 0) begin
                p.opcode      = `OMR_OP_WRITE_MIDDLE;
                p.payload_len = mtu;
                mid_left--;
            end else begin
                p.opcode      = rng.percent(25) ? `OMR_OP_WRITE_LAST_IMM : `OMR_OP_WRITE_LAST;
                p.payload_len = last_len;
                in_msg        = 1'b0;
            end
            p.raddr = msg_base + 64'(msg_off);
            msg_off += p.payload_len;
            p.msg_len = 32'(msg_len);
            p.ack_req = p.ends_msg() ? rng.percent(ack_last_pct) : rng.percent(ack_other_pct);
            p.msn     = 24'(rng.next32());
            p.payload = new[p.payload_len];
            foreach (p.payload[i]) p.payload[i] = rng.next8();
            by_psn[int'(next_new)] = p;
            next_new++;
        end
        return by_psn[int'(psn)];
    endfunction
endclass
