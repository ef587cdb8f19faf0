// ack_qp: one QP of the ACK handling test: its context line (the store of the context cache
// model), the stimulus state of its requester and peer, and the reference model state.
// Stimulus: WQEs are planned with their PSNs; every packet but the last counts as sent at once,
// the last only after the WQE's sent record was accepted (Architecture, sent-record ordering);
// context next_psn is raised to the WQE's end before any of its packets counts as sent, so a
// legal ACK is never limited by it. Model: the records held, the responses accepted and not yet
// attributed to a job, the line of the last context read answered (the snapshot the unit's
// current job works on), and an order-independent summary (ind_*) of what all responses
// together must leave in the context.
class ack_qp;
    int unsigned qpn;
    bit rts;
    bit [1023:0] line;
    // Context fields at the start
    bit [23:0] una_init;
    bit [15:0] sqd_init;
    bit [31:0] nak_init;
    // Stimulus
    bit [23:0] plan_psn;  // PSN of the next packet to plan
    bit [23:0] sent_psn;  // first PSN not yet sent
    bit [15:0] plan_idx;  // SQ index of the next WQE
    ack_rec cur;  // WQE whose last packet waits for its record
    bit cur_queued;  // its record is queued on the sent stream
    bit [23:0] peer_ub;  // latest boundary the peer has acknowledged
    bit [23:0] init_psn;  // PSN before the first packet (the initial una_psn)
    // Model
    ack_rec all_recs[$];  // every record accepted, in order
    ack_rec recs[$];  // records not yet released by a matched job
    ack_rec sig_q[$];  // signaled records whose CQE was not yet seen
    ack_rsp pend[$];  // accepted responses not yet attributed to a job
    int unsigned n_opt;  // the first ones may have been merged into the last matched job
    bit [1023:0] snap;
    bit snap_valid;
    bit [23:0] max_ub_acc;
    int unsigned n_rsp;  // ACK/NAK/RNR responses accepted
    int unsigned n_reads;  // context reads (one per job)
    int unsigned n_rel;  // records released (matched jobs)
    int unsigned n_rel_sig;
    int unsigned n_cqe;
    int unsigned n_drop;
    // Order-independent summary
    bit [23:0] ind_una;
    int unsigned ind_rel;  // records of all_recs released
    int unsigned ind_nak;

    function new(int unsigned qpn, bit rts, omr_rng rng);
        bit [63:0] w;
        this.qpn   = qpn;
        this.rts   = rts;
        line       = '0;
        // word 0: state, the rest of the configuration random
        w          = rng.next64();
        w[2:0]     = rts ? `OMR_QPS_RTS : ((rng.range(0, 1) == 0) ? `OMR_QPS_INIT : `OMR_QPS_ERROR);
        line[63:0] = w;
        for (int i = 1; i < 16; i++) begin
            if (i != 0) line[64*i+:64] = rng.next64();
        end
        // PSNs and SQ indices near their wrap, or anywhere
        if (rng.percent(70)) init_psn = 24'(24'hFFFFFF - 24'(rng.range(0, 40)));
        else init_psn = 24'(rng.next32());
        if (rng.percent(70)) plan_idx = 16'(16'hFFFF - 16'(rng.range(0, 20)));
        else plan_idx = 16'(rng.next32());
        line[`OMR_CTX_NPSN_LSB+:24]    = init_psn;
        line[`OMR_CTX_UNA_PSN_LSB+:24] = init_psn;
        line[`OMR_CTX_SQ_DONE_LSB+:16] = plan_idx;
        if (rng.percent(30)) line[`OMR_CTX_NAK_COUNT_LSB+:32] = 32'hFFFF_FFFF - rng.range(0, 5);
        una_init   = init_psn;
        sqd_init   = plan_idx;
        nak_init   = line[`OMR_CTX_NAK_COUNT_LSB+:32];
        plan_psn   = init_psn;
        sent_psn   = init_psn;
        peer_ub    = init_psn;
        cur        = null;
        cur_queued = 1'b0;
        snap_valid = 1'b0;
        n_opt      = 0;
        max_ub_acc = init_psn;
        n_rsp      = 0;
        n_reads    = 0;
        n_rel      = 0;
        n_rel_sig  = 0;
        n_cqe      = 0;
        n_drop     = 0;
        ind_una    = init_psn;
        ind_rel    = 0;
        ind_nak    = 0;
    endfunction

    // PSN a is at or before PSN b (Transport, PSN arithmetic: half range)
    static function bit at_or_before(bit [23:0] a, bit [23:0] b);
        bit [23:0] d;
        d = b - a;
        return !d[23];
    endfunction

    static function bit [23:0] later(bit [23:0] a, bit [23:0] b);
        return at_or_before(a, b) ? b : a;
    endfunction

    function bit [23:0] una();
        return line[`OMR_CTX_UNA_PSN_LSB+:24];
    endfunction

    function bit [15:0] sq_done();
        return line[`OMR_CTX_SQ_DONE_LSB+:16];
    endfunction

    function bit [31:0] nak_count();
        return line[`OMR_CTX_NAK_COUNT_LSB+:32];
    endfunction

    function bit [15:0] scq();
        return line[`OMR_CTX_SCQ_LSB+:16];
    endfunction

    // Packets planned but not all acknowledged by the peer
    function int unsigned unacked();
        return int'(24'(sent_psn - peer_ub));
    endfunction

    // Plan a new WQE of npkts packets; its packets but the last count as sent
    function ack_rec plan(int unsigned npkts, int unsigned nseg, bit signaled, bit [7:0] opcode,
                          bit [63:0] wr_id, bit [31:0] byte_len);
        ack_rec r;
        r                           = new();
        r.qpn                       = qpn;
        r.first_psn                 = plan_psn;
        r.last_psn                  = 24'(plan_psn + 24'(npkts - 1));
        r.wqe_idx                   = plan_idx;
        r.nseg                      = 3'(nseg);
        r.signaled                  = signaled;
        r.opcode                    = opcode;
        r.wr_id                     = wr_id;
        r.byte_len                  = byte_len;
        plan_psn                    = r.end_psn();
        plan_idx                    = r.next_idx();
        // the segmenter's next_psn covers the WQE before any packet of it is acknowledged
        line[`OMR_CTX_NPSN_LSB+:24] = plan_psn;
        sent_psn                    = r.last_psn;
        cur                         = r;
        cur_queued                  = 1'b0;
        return r;
    endfunction

    // The record of the current WQE was accepted: its last packet is sent
    function void record_accepted(ack_rec r, longint unsigned cycle);
        r.accept_cycle = cycle;
        all_recs.push_back(r);
        recs.push_back(r);
        if (r.signaled) sig_q.push_back(r);
        if (cur == r) begin
            sent_psn   = r.end_psn();
            cur        = null;
            cur_queued = 1'b0;
        end
    endfunction

    // A response was accepted: update the order-independent summary
    function void response_accepted(ack_rsp r);
        bit [23:0] ub;
        bit [23:0] lim;
        pend.push_back(r);
        n_rsp++;
        if (!rts) return;
        ub = r.ub();
        if (r.is_nak()) ind_nak++;
        max_ub_acc = later(max_ub_acc, ub);
        if (!at_or_before(ind_una, ub)) return;
        lim = line[`OMR_CTX_NPSN_LSB+:24];
        while (ind_rel < all_recs.size() && at_or_before(
            all_recs[ind_rel].end_psn(), ub
        )) begin
            lim = later(lim, all_recs[ind_rel].end_psn());
            ind_rel++;
        end
        ind_una = at_or_before(ub, lim) ? ub : lim;
    endfunction
endclass
