// ack_qp: one QP of the ACK handling test: its context line (the store of the context cache
// model), its send queue ring, the WQEs posted (from the oldest not yet completed), and the
// stimulus state of the requester (PSNs sent) and of the peer (boundary acknowledged, messages
// completed). Context field positions are those of the Data structures document (QP context) as
// revised for the ACK handling (words 9, 11, 15), written here from the document.
class ack_qp;
    int unsigned qpn;
    bit [1023:0] line;
    bit [47:0] sq_base;
    int unsigned sq_log;
    ack_wqe wqes[$];  // posted, not yet completed in the model's view (oldest first)
    ack_wqe all_wqes[$];
    bit [15:0] post_idx;  // SQ index of the next WQE to post
    bit [23:0] sent_psn;  // next PSN to send (next_psn)
    bit [23:0] ssn;  // SSN of the next WQE
    bit [23:0] peer_ub;  // the peer's boundary (first PSN not acknowledged)
    bit errored;  // moved to the error state by the test (after a qperr)
    bit [7:0] err_status;
    int unsigned n_posted;
    int unsigned n_rsp;
    int unsigned n_fire;
    int unsigned n_flush;

    // ----- Context fields -----
    function bit [63:0] w(int i);
        return line[64*i+:64];
    endfunction

    function bit [2:0] state();
        return line[2:0];
    endfunction
    function bit [2:0] mtu_code();
        return line[14:12];
    endfunction
    // The MTU as the segmenter uses it: 128 << code clamped to 256 .. MAX_MTU
    static int unsigned max_mtu = 4096;
    function int unsigned mtu();
        return clamp_mtu(line[14:12]);
    endfunction
    static function int unsigned clamp_mtu(bit [2:0] code);
        int unsigned m;
        m = 128 << code;
        if (m < 256) m = 256;
        if (m > max_mtu) m = max_mtu;
        return m;
    endfunction
    function bit [2:0] retry_limit();
        return line[42:40];
    endfunction
    function bit [2:0] rnr_limit();
        return line[46:44];
    endfunction
    function bit [4:0] timeout_code();
        return line[52:48];
    endfunction
    function bit [15:0] scq();
        return line[319:304];
    endfunction
    function bit [23:0] next_psn();
        return line[407:384];
    endfunction
    function bit [23:0] una_psn();
        return line[599:576];
    endfunction
    function bit [23:0] una_wqe_psn();
        return line[623:600];
    endfunction
    function bit [15:0] sq_done();
        return line[639:624];
    endfunction
    function bit [15:0] sq_pi();
        return line[735:720];
    endfunction
    function bit [23:0] msn_done();
        return line[983:960];
    endfunction

    function new(int unsigned qpn, omr_rng rng, bit [2:0] state, bit near_wrap);
        bit [23:0] psn;
        bit [15:0] idx;
        this.qpn = qpn;
        for (int i = 0; i < 16; i++) line[64*i+:64] = rng.next64();
        line[2:0]        = state;
        line[14:12]      = 3'(rng.range(1, 4));  // MTU 256 to 2,048
        line[42:40]      = 3'(rng.range(0, 7));
        line[46:44]      = 3'(rng.range(0, 7));
        line[52:48]      = 5'(rng.range(1, 31));
        sq_log           = rng.range(5, 7);
        sq_base          = {16'h0, 8'(qpn >> 6), 8'(qpn), 2'(rng.range(0, 3)), 14'd0};
        line[191+48:192] = sq_base;
        line[243:240]    = 4'(sq_log);
        psn              = near_wrap ? 24'(24'hFFFFFF - 24'(rng.range(0, 30))) : 24'(rng.next32());
        idx              = near_wrap ? 16'(16'hFFFF - 16'(rng.range(0, 12))) : 16'(rng.next32());
        // word 6: next_psn (the rest of the word is the segmenter's)
        line[407:384]    = psn;
        // word 8: replay_seen equal to replay_seq (0), as the QP is created
        line[561:560]    = 2'd0;
        // word 9: una_psn = una_wqe_psn = next_psn, sq_done
        line[599:576]    = psn;
        line[623:600]    = psn;
        line[639:624]    = idx;
        // word 11: sq_pi
        line[735:720]    = idx;
        // word 15: msn_done, counts zero; retx_count now and then near saturation (nak_count is
        // not: a saturated count would hide merged NAKs from the words the model matches)
        line[1023:960]   = '0;
        line[983:960]    = near_wrap ? 24'(24'hFFFFFF - 24'(rng.range(0, 4))) : 24'd0;
        if (rng.percent(20)) line[1007:992] = 16'hFFFF - 16'(rng.range(0, 2));
        post_idx = idx;
        sent_psn = psn;
        ssn      = line[983:960];
        peer_ub  = psn;
        errored  = 1'b0;
        n_posted = 0;
        n_rsp    = 0;
        n_fire   = 0;
        n_flush  = 0;
    endfunction

    function bit [63:0] seg_addr(bit [15:0] i);
        return 64'(sq_base) + 64'(64 * (int'(i) % (1 << sq_log)));
    endfunction

    function int unsigned ring_used();
        return int'(16'(post_idx - sq_done()));
    endfunction

    // The peer's MSN for boundary b: WQEs whose span ends at or before b, counted from the
    // oldest posted WQE not yet completed (whose SSN is msn_done)
    function bit [23:0] msn_for(bit [23:0] b);
        bit [23:0] m;
        m = msn_done();
        foreach (wqes[i]) begin
            if (ack_model::psn_at_or_before(wqes[i].end_psn(), b)) m = wqes[i].ssn + 24'd1;
            else break;
        end
        return m;
    endfunction
endclass
