// omr_fw_qp: firmware's record of one QP of one omr_top instance: the attributes it writes into
// the 128-byte QP context (Data structures, "QP context"; bit positions from omr_defs.vh), the
// send and receive queue rings, and the ring positions it keeps: producer indices it rang and
// the indices up to which completions have freed ring space. peer is the QP at the other end of
// the connection.
class omr_fw_qp;
    string inst;  // "A" or "B": the instance that owns the QP
    int unsigned qpn;
    omr_fw_qp peer;
    // Word 0
    bit [2:0] state;
    bit [1:0] cls;
    bit retx_mode;
    bit vlan_en;
    bit [2:0] mtu_code;
    bit [15:0] vlan_tci;
    bit [7:0] burst;
    bit [2:0] retry_limit;
    bit [2:0] rnr_limit;
    bit [4:0] timeout;
    bit [4:0] min_rnr;
    // Words 1-2: peer address
    bit [47:0] dmac;
    bit [15:0] sport;
    bit [31:0] dip;
    bit [23:0] rqpn;
    bit [5:0] dscp;
    // Words 3-5: queues, CQs, protection domain, rate limiter
    longint unsigned sq_base;
    int unsigned sq_log;
    longint unsigned rq_base;
    int unsigned rq_log;
    bit [15:0] pd;
    int unsigned scq;
    int unsigned rcq;
    bit [15:0] rate;
    bit [15:0] bucket;
    // Initial PSNs: next_psn and una_psn of the requester, epsn of the responder
    bit [23:0] init_psn;
    bit [23:0] init_epsn;
    // Ring positions kept by firmware (segment indices modulo 2^16)
    bit [15:0] sq_pi;
    bit [15:0] sq_free;  // SQ segments before this index are completed
    bit [15:0] sq_sig_end;  // index after the last signaled WQE posted
    bit [15:0] rq_pi;
    bit [15:0] rq_free;
    int unsigned sq_nseg[int unsigned];  // nseg of the WQE at each SQ index
    int unsigned rq_nseg[int unsigned];
    int unsigned n_posted;
    int unsigned n_recv_posted;

    function new(string inst, int unsigned qpn);
        this.inst     = inst;
        this.qpn      = qpn;
        peer          = null;
        state         = `OMR_QPS_INIT;
        cls           = 0;
        retx_mode     = `OMR_RETX_GBN;
        vlan_en       = 1'b0;
        mtu_code      = `OMR_MTU_1024;
        vlan_tci      = '0;
        burst         = 8'd16;
        retry_limit   = 3'd7;
        rnr_limit     = 3'd7;
        timeout       = 5'd14;
        min_rnr       = 5'd1;
        dmac          = '0;
        sport         = '0;
        dip           = '0;
        rqpn          = '0;
        dscp          = '0;
        sq_base       = 0;
        sq_log        = 8;
        rq_base       = 0;
        rq_log        = 6;
        pd            = '0;
        scq           = 0;
        rcq           = 0;
        rate          = '0;
        bucket        = '0;
        init_psn      = '0;
        init_epsn     = '0;
        sq_pi         = '0;
        sq_free       = '0;
        sq_sig_end    = '0;
        rq_pi         = '0;
        rq_free       = '0;
        n_posted      = 0;
        n_recv_posted = 0;
    endfunction

    function int unsigned mtu_bytes();
        return 128 << mtu_code;
    endfunction

    function int unsigned sq_size();
        return 1 << sq_log;
    endfunction

    function int unsigned rq_size();
        return 1 << rq_log;
    endfunction

    // SQ segments not yet freed by completions
    function int unsigned sq_used();
        return int'(16'(sq_pi - sq_free));
    endfunction

    function int unsigned rq_used();
        return int'(16'(rq_pi - rq_free));
    endfunction

    function longint unsigned sq_seg_addr(bit [15:0] i);
        return sq_base + 64 * (longint'(i) & longint'(sq_size() - 1));
    endfunction

    function longint unsigned rq_seg_addr(bit [15:0] i);
        return rq_base + 64 * (longint'(i) & longint'(rq_size() - 1));
    endfunction

    // The context line firmware writes to create the QP, with word 0's state field set to st.
    function bit [`OMR_CTX_W-1:0] ctx_line(bit [2:0] st);
        bit [`OMR_CTX_W-1:0] c;
        c                               = '0;
        c[`OMR_CTX_STATE_LSB+:3]        = st;
        c[`OMR_CTX_CLASS_LSB+:2]        = cls;
        c[`OMR_CTX_RETX_MODE_LSB]       = retx_mode;
        c[`OMR_CTX_VLAN_EN_LSB]         = vlan_en;
        c[`OMR_CTX_MTU_LSB+:3]          = mtu_code;
        c[`OMR_CTX_VLAN_TCI_LSB+:16]    = vlan_tci;
        c[`OMR_CTX_BURST_LSB+:8]        = burst;
        c[`OMR_CTX_RETRY_LIMIT_LSB+:3]  = retry_limit;
        c[`OMR_CTX_RNR_LIMIT_LSB+:3]    = rnr_limit;
        c[`OMR_CTX_TIMEOUT_LSB+:5]      = timeout;
        c[`OMR_CTX_MIN_RNR_LSB+:5]      = min_rnr;
        c[`OMR_CTX_DMAC_LSB+:48]        = dmac;
        c[`OMR_CTX_SPORT_LSB+:16]       = sport;
        c[`OMR_CTX_DIP_LSB+:32]         = dip;
        c[`OMR_CTX_RQPN_LSB+:24]        = rqpn;
        c[`OMR_CTX_DSCP_LSB+:6]         = dscp;
        c[`OMR_CTX_SQ_BASE_LSB+:48]     = sq_base[47:0];
        c[`OMR_CTX_SQ_LOG_LSB+:4]       = 4'(sq_log);
        c[`OMR_CTX_RQ_LOG_LSB+:4]       = 4'(rq_log);
        c[`OMR_CTX_PD_LSB+:8]           = pd[7:0];
        c[`OMR_CTX_RQ_BASE_LSB+:48]     = rq_base[47:0];
        c[`OMR_CTX_SCQ_LSB+:16]         = 16'(scq);
        c[`OMR_CTX_RCQ_LSB+:16]         = 16'(rcq);
        c[`OMR_CTX_PD_HI_LSB+:8]        = pd[15:8];
        c[`OMR_CTX_RATE_LSB+:16]        = rate;
        c[`OMR_CTX_BUCKET_LSB+:16]      = bucket;
        c[`OMR_CTX_NPSN_LSB+:24]        = init_psn;
        c[`OMR_CTX_UNA_PSN_LSB+:24]     = init_psn;
        c[`OMR_CTX_UNA_WQE_PSN_LSB+:24] = init_psn;
        c[`OMR_CTX_EPSN_LSB+:24]        = init_epsn;
        return c;
    endfunction

    function string convert2string();
        return $sformatf(
            "QP %s.%0d -> %0d mtu=%0d cls=%0d %s psn=0x%06h epsn=0x%06h sq=%0h/%0d rq=%0h/%0d scq=%0d rcq=%0d",
            inst,
            qpn,
            rqpn,
            mtu_bytes(),
            cls,
            retx_mode ? "SR" : "GBN",
            init_psn,
            init_epsn,
            sq_base,
            sq_log,
            rq_base,
            rq_log,
            scq,
            rcq
        );
    endfunction
endclass
