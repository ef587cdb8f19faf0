// ack_model: reference model and scoreboard of the requester ACK handling, written from its
// specification (Requester ACK handling: events and jobs, job processing, flush walk,
// decision, send CQEs, ACK and timer fire of one QP, the cap at next_psn, MSN check), never
// from the RTL.
// A job's outcome (outcome()) is a function of the context line it read and of the events it
// holds: the boundary is the later of its responses' (una_psn without one), capped at
// next_psn; the release walk takes the WQEs from sq_done whose PSN span (1 for a length of 0,
// else ceil(length / MTU)) ends at or before it; the decision table gives the counts, the timer
// command, the wake (kick on a replay) and the QP error. Which events a job holds depends on
// timing (merges), so each context write is matched against the outcome of the QP's pending
// events split as the specification allows: a prefix of events each of which changes nothing
// (jobs that write nothing), then the job's events (largest set first), applied to the line
// the QP's last context read returned. Checked: every write (words 9 and 15, every bit; the
// mask in ack_ctx), every send CQE (fields, per-QP order, exactly once), every timer command
// and QP error (in order per QP, each after its write), the wakes (each write-back's wake seen
// after it, merged wakes with kick ORed, none spurious), the drop pulses, and at the end that
// the events never attributed change nothing.
// QP notices (Architecture, "QP notice"; Common cells, omr_qp_notice): a notice whose state is
// reset or init (the QP's life ended) ends every job of its QP, so the QP's events not yet
// taken by a write are never taken: from the notice on the QP must see no context write, send
// CQE, wake, timer command or QP error (notice(); a test gives such a notice only while nothing
// of the QP's jobs has been issued, and sends the QP no event after it). Drop pulses of an
// ended QP are counted (n_ended_drops), not judged. A notice of any other state (ready-to-send,
// error, an undefined code) changes nothing: a QP that firmware moves to the error state keeps
// its completions and its flush.
class ack_model extends omr_component;
    typedef struct {
        longint unsigned cycle;
        bit kick;
    } wake_ob_t;
    typedef struct {
        longint unsigned cycle;
        bit [1:0] op;
        bit [4:0] code;
        bit [31:0] rnr_codes;  // op 2: the RNR timer codes of the job's RNR NAKs
    } tmr_ob_t;
    typedef struct {
        longint unsigned cycle;
        bit [7:0] status;
    } err_ob_t;

    ack_qp qps[int unsigned];
    ack_evt pend[int unsigned][$];  // every event of the QP, in acceptance order
    int unsigned alts[int unsigned][$];  // where the events not yet taken may start (merges)
    protected int unsigned sols[$];
    protected int unsigned sbase;
    bit [1023:0] rline[int unsigned][$];  // lines read since the QP's last write (one per job)
    protected int unsigned budget;
    protected ack_evt sP[$];
    protected bit [1023:0] sR[$];
    protected ack_qp sp;
    protected bit serr;
    protected bit [63:0] s9;
    protected bit [63:0] s15;
    protected ack_out sbest;
    protected int sba;
    protected int sbb;
    bit axi_err[int unsigned];  // a re-read of the QP carried err, its job not yet written
    ack_out::cqe_t obs_cqe[int unsigned][$];
    ack_out::cqe_t exp_cqe[int unsigned][$];
    wake_ob_t wake_ob[int unsigned][$];
    tmr_ob_t tmr_ob[int unsigned][$];
    err_ob_t err_ob[int unsigned][$];
    int unsigned drops[int unsigned];
    int unsigned rsps_down[int unsigned];  // responses accepted for QPs never in RTS
    bit ended[int unsigned];  // QPs whose jobs a QP notice ended
    int unsigned n_ended_evs;  // events of those jobs, never taken
    int unsigned n_ended_drops;  // drop pulses of an ended QP
    int unsigned n_notices_end;  // notices that ended jobs
    int unsigned n_notices_keep;  // notices that end nothing (a state not reset or init)
    longint unsigned cycle;
    // The timer wheel's tick position and the cycle it last stepped; the wheel's longest link
    longint tmr_now;
    longint unsigned tmr_now_step;
    int unsigned tmr_link_k;
    // Diagnostic knobs (used by no listed run): accept the RTL's reading where it differs from
    // the document, to look past a known difference (+diag_flush_una, +diag_wake_prog)
    bit diag_flush_una;
    bit diag_wake_prog;
    // Statistics
    int unsigned n_writes;
    int unsigned n_jobs_multi;  // writes matched by a job of two or more events
    int unsigned n_jobs_fire_ack;  // ... holding a response and a timer fire
    int unsigned n_released;
    int unsigned n_flushed;
    int unsigned n_cqes;
    int unsigned n_wakes;
    int unsigned n_kicks;
    int unsigned n_tmr;
    int unsigned n_qperr;
    int unsigned n_replays;
    int unsigned n_tpend;  // timeouts found with the last replay not yet taken
    int unsigned n_capped;
    int unsigned n_wrap;  // writes whose una_psn wrapped past 2^24
    int unsigned n_msn_bad;  // jobs whose MSN check must fail
    int unsigned n_retry_exh;
    int unsigned n_rnr_exh;
    int unsigned n_rnr_wait;
    int unsigned n_drop_total;
    int unsigned qperr_by_status[int unsigned];

    function new(string name);
        super.new(name);
        n_writes        = 0;
        n_jobs_multi    = 0;
        n_jobs_fire_ack = 0;
        n_released      = 0;
        n_flushed       = 0;
        n_cqes          = 0;
        n_wakes         = 0;
        n_kicks         = 0;
        n_tmr           = 0;
        n_qperr         = 0;
        n_replays       = 0;
        n_tpend         = 0;
        n_capped        = 0;
        n_wrap          = 0;
        n_msn_bad       = 0;
        n_retry_exh     = 0;
        n_rnr_exh       = 0;
        n_rnr_wait      = 0;
        n_drop_total    = 0;
        cycle           = 0;
        tmr_now         = 0;
        tmr_now_step    = 0;
        tmr_link_k      = 4;
        diag_flush_una  = $test$plusargs("diag_flush_una");
        diag_wake_prog  = $test$plusargs("diag_wake_prog");
    endfunction

    // ----- PSN order (Transport, PSN arithmetic) -----
    static function bit psn_before(bit [23:0] a, bit [23:0] b);
        bit [23:0] d;
        d = 24'(b - a);
        return d != 0 && d < 24'h800000;
    endfunction

    static function bit psn_at_or_before(bit [23:0] a, bit [23:0] b);
        return a == b || psn_before(a, b);
    endfunction

    function ack_qp qp(int unsigned q);
        if (!qps.exists(q)) begin
            omr_log::error("ACK_QPN", $sformatf("QP %0d is not one of the test's", q));
            return null;
        end
        return qps[q];
    endfunction

    // Round group: bits k+1:k of the tick position (bits 1:0 for k 31, no timer)
    static function bit [1:0] stamp(longint t, int unsigned k);
        bit [31:0] tt;
        tt = 32'(t);
        if (k >= 31) return tt[1:0];
        return 2'(tt >> k);
    endfunction

    // ----- The specification's job outcome -----
    function ack_out outcome(ack_qp p, bit [1023:0] L, ack_evt evs[$], bit err,
                             bit kind_prio = 1'b0);
        ack_out                o;
        bit                    has_rsp;
        bit             [23:0] b;
        bit             [23:0] rmsn;
        int unsigned           nnak;
        bit                    nak_seen;
        ack_evt::kind_e        nak_kind;
        bit             [ 4:0] nak_code;
        bit                    f_to;
        bit                    f_rnr;
        bit             [23:0] una;
        bit             [23:0] nxt;
        bit             [23:0] ubx;
        bit             [23:0] uw;
        bit             [15:0] sqd;
        bit             [23:0] msn;
        bit             [ 2:0] retry;
        bit             [ 2:0] rnr;
        bit             [ 1:0] rseq;
        bit             [11:0] retx;
        bit             [11:0] naks;
        bit             [ 1:0] tst;
        bit                    tkind;
        bit             [ 1:0] tgrp;
        bit             [ 2:0] trnr;
        bit                    chk;
        bit             [ 4:0] k_tmo;
        bit             [ 4:0] k0;
        bit             [ 4:0] k1;
        bit                    due;
        bit                    rnr_wait;
        bit                    touch;
        bit                    tkind1;
        bit             [ 2:0] trnr1;
        bit                    relink;
        bit             [ 1:0] tst1;
        bit             [ 1:0] tgrp1;
        bit                    prog;
        bit                    out;
        bit                    act;
        bit                    rpend;
        bit                    tmo;
        int unsigned           mtu;
        o     = new();
        una   = L[599:576];
        uw    = L[623:600];
        sqd   = L[639:624];
        nxt   = L[407:384];
        msn   = L[983:960];
        retry = L[986:984];
        rnr   = L[989:987];
        rseq  = L[991:990];
        // the segmenter's replay_seen (word 8): the last replay decision is not yet taken
        rpend = L[561:560] != L[991:990];
        retx  = L[1003:992];
        naks  = L[1015:1004];
        tst   = L[1017:1016];
        tkind = L[1018];
        tgrp  = L[1020:1019];
        trnr  = L[1023:1021];
        k_tmo = 5'(L[52:48] - 5'd1);
        mtu   = ack_qp::clamp_mtu(L[14:12]);
        // a flush job (alone in its job)
        if (evs.size() == 1 && evs[0].kind == ack_evt::E_FLUSH) begin
            bit [15:0] pi;
            bit        first;
            pi    = L[735:720];
            first = 1'b1;
            while (sqd != pi) begin
                ack_wqe w;
                w = find_wqe(p, sqd);
                if (w == null) begin
                    o.why = $sformatf("flush: no WQE posted at %04h", sqd);
                    break;
                end
                o.cqes.push_back(cqe_of(L, w, first ? evs[0].status : 8'd3));
                first = 1'b0;
                sqd   = 16'(sqd + ((w.nseg_field == 0) ? 1 : w.nseg_field));
                msn   = 24'(msn + 1);
                o.n_rel++;
            end
            o.write = 1'b1;
            o.w9    = {sqd, uw, una};
            if (diag_flush_una) begin
                // the RTL's reading: una_wqe_psn follows the flushed WQEs (diagnostic only)
                bit [23:0] u2;
                u2 = uw;
                foreach (o.cqes[i]) begin
                    ack_wqe w2;
                    w2 = find_wqe(p, o.cqes[i].wqe_idx);
                    u2 = 24'(u2 + ((w2.length == 0) ? 1 : (w2.length + mtu - 1) / mtu));
                end
                o.w9 = {sqd, u2, una};
            end
            // a flush stops the timer: state idle, the other timer fields kept, no command
            o.w15 = {trnr, tgrp, tkind, 2'd0, naks, retx, rseq, rnr, retry, msn};
            o.why = "flush";
            return o;
        end
        // aggregate of the job's events
        has_rsp  = 1'b0;
        b        = una;
        rmsn     = 24'd0;
        nnak     = 0;
        nak_seen = 1'b0;
        nak_kind = ack_evt::E_ACK;
        nak_code = 5'd0;
        f_to     = 1'b0;
        f_rnr    = 1'b0;
        foreach (evs[i]) begin
            ack_evt e;
            e = evs[i];
            if (e.is_rsp()) begin
                o.n_rsp++;
                if (!has_rsp || psn_before(b, e.ub())) begin
                    b    = e.ub();
                    rmsn = e.msn;
                end
                has_rsp = 1'b1;
                if (e.kind != ack_evt::E_ACK) begin
                    nnak++;
                    // the job's NAK kind: the last NAK's, or (kind_prio) the one first in the
                    // decision table (remote error, RNR, sequence): the document says only
                    // that a NAK "sets the job's NAK kind"
                    if (!nak_seen || !kind_prio || nak_rank(
                            e
                        ) <= nak_rank_of(
                            nak_kind, nak_code
                        )) begin
                        nak_kind = e.kind;
                        nak_code = e.code;
                    end
                    nak_seen = 1'b1;
                end
            end else if (e.kind == ack_evt::E_FIRE_TO) begin
                f_to = 1'b1;
            end else if (e.kind == ack_evt::E_FIRE_RNR) begin
                f_rnr = 1'b1;
            end
        end
        if (L[2:0] != `OMR_QPS_RTS) begin
            o.drop = 1'b1;
            o.why  = "not in ready-to-send";
            return o;
        end
        // capped boundary and release walk
        ubx = psn_at_or_before(b, nxt) ? b : nxt;
        if (ubx != b) o.why = "capped";
        if (!err) begin
            while (psn_before(
                uw, ubx
            )) begin
                ack_wqe        w;
                bit     [23:0] span;
                w = find_wqe(p, sqd);
                if (w == null) begin
                    o.why = $sformatf("no WQE posted at %04h", sqd);
                    break;
                end
                span = (w.length == 0) ? 24'd1 : 24'((longint'(w.length) + mtu - 1) / mtu);
                if (!psn_at_or_before(24'(uw + span), ubx)) break;
                if (w.signaled) o.cqes.push_back(cqe_of(L, w, 8'd0));
                sqd = 16'(sqd + ((w.nseg_field == 0) ? 1 : w.nseg_field));
                uw  = 24'(uw + span);
                msn = 24'(msn + 1);
                o.n_rel++;
            end
        end
        prog = psn_before(una, ubx);
        out = (prog ? ubx : una) != nxt;
        // Timer check (Requester ACK handling, "Timer"): due from the state read, before the
        // job's own touch
        chk = f_to || f_rnr;
        k0 = tkind ? 5'(2 + trnr) : k_tmo;
        due  = chk && (tkind || L[52:48] != 5'd0) && tst != 2'd2 &&
            (k0 <= 5'(tmr_link_k) || (tst == 2'd1 && 2'(stamp(tmr_now, k0) - tgrp) >= 2'd2));
        // a long timer's age, or a stamp, read across a step of the tick position: the model
        // cannot tell the job's decision cycle from the write's, so the round group is open
        if (cycle - tmr_now_step < 128) o.w15_dc[60:59] = 2'b11;
        rnr_wait = 1'b0;
        tmo      = due && !tkind && !prog && out;
        if (prog) begin
            retry = 3'd0;
            rnr   = 3'd0;
        end
        naks = (32'(naks) + nnak > 32'hFFF) ? 12'hFFF : 12'(naks + nnak);
        act  = 1'b1;
        if (err) begin
            o.err_v      = 1'b1;
            o.err_status = 8'd8;
            o.una_alt_ok = 1'b1;
            o.una_alt    = una;
        end else if (nak_seen && nak_kind == ack_evt::E_NAK && nak_code >= 5'd1 &&
                     nak_code <= 5'd3) begin
            o.err_v      = 1'b1;
            o.err_status = (nak_code == 5'd1) ? 8'd9 : (nak_code == 5'd2) ? 8'd4 : 8'd5;
        end else if (nak_seen && nak_kind == ack_evt::E_RNR) begin
            rnr = (rnr == 3'd7) ? 3'd7 : 3'(rnr + 1);
            if (L[46:44] != 3'd7 && rnr > L[46:44]) begin
                o.err_v      = 1'b1;
                o.err_status = 8'd7;
                n_rnr_exh++;
            end else begin
                rnr_wait = 1'b1;
            end
        end else if (((nak_seen && nak_kind == ack_evt::E_NAK) || (tmo && !rpend)) && out) begin
            if (4'(retry) + 4'd1 > 4'(L[42:40])) begin
                // the count written on this path is not stated: not checked
                o.w15_dc[26:24] = 3'b111;
                o.err_v         = 1'b1;
                o.err_status    = 8'd6;
            end else begin
                retry       = 3'(retry + 1);
                rseq        = 2'(rseq + 1);
                retx        = (retx == 12'hFFF) ? retx : 12'(retx + 1);
                o.wake_v    = 1'b1;
                o.wake_kick = 1'b1;
                o.replay    = 1'b1;
            end
        end else if (due && tkind && !prog && out) begin
            rseq        = 2'(rseq + 1);
            retx        = (retx == 12'hFFF) ? retx : 12'(retx + 1);
            o.wake_v    = 1'b1;
            o.wake_kick = 1'b1;
            o.replay    = 1'b1;
        end else if (tmo) begin
            // a timeout before the segmenter took the last replay: counted later; the QP is
            // kicked again and its timer restarted
            o.wake_v    = 1'b1;
            o.wake_kick = 1'b1;
            o.tpend     = 1'b1;
        end else if (prog) begin
            o.wake_v = 1'b1;
        end else if (o.n_rel != 0) begin
            o.wake_v = 1'b1;
        end else begin
            act = 1'b0;
        end
        // Timer fields and the result of a check: an RNR wait, a replay or progress touches the
        // timer; a check links the QP again while packets are outstanding, the QP is not in
        // error and a timer is set; an RNR wait links it too
        touch      = rnr_wait || o.replay || o.tpend || prog;
        tkind1     = touch ? rnr_wait : tkind;
        trnr1      = rnr_wait ? nak_code[4:2] : trnr;
        k1         = tkind1 ? 5'(2 + trnr1) : k_tmo;
        relink     = chk && !o.err_v && out && (tkind1 || L[52:48] != 5'd0);
        tst1       = chk ? (relink ? 2'd1 : 2'd0) : (touch ? 2'd2 : tst);
        tgrp1      = (touch || (chk && tst == 2'd0)) ? stamp(tmr_now, k1) : tgrp;
        o.tmr_v    = relink || rnr_wait;
        o.tmr_code = k1;
        o.rnr_wait = rnr_wait;
        // a job with RNR NAKs of different codes: the document does not say whose code
        if (rnr_wait) o.w15_dc[63:61] = 3'b111;
        if (diag_wake_prog && !o.err_v && o.n_rel != 0) o.wake_v = 1'b1;
        o.write = act || nnak != 0 || o.n_rel != 0 || chk;
        o.w9    = {sqd, uw, prog ? ubx : una};
        o.w15   = {trnr1, tgrp1, tkind1, tst1, naks, retx, rseq, rnr, retry, msn};
        if (o.err_v && o.err_status == 8'd6) o.why = {o.why, " retry exhausted"};
        // MSN check: boundary from a response, not capped, at or after una_psn, no AXI error
        o.msn_bad = has_rsp && ubx == b && psn_at_or_before(una, b) && !err && msn != rmsn;
        return o;
    endfunction

    static function int nak_rank_of(ack_evt::kind_e k, bit [4:0] code);
        if (k == ack_evt::E_NAK && code >= 5'd1 && code <= 5'd3) return 0;
        if (k == ack_evt::E_RNR) return 1;
        return 2;
    endfunction

    static function int nak_rank(ack_evt e);
        return nak_rank_of(e.kind, e.code);
    endfunction

    protected function ack_wqe find_wqe(ack_qp p, bit [15:0] idx);
        foreach (p.wqes[i]) if (p.wqes[i].idx == idx) return p.wqes[i];
        return null;
    endfunction

    protected function ack_out::cqe_t cqe_of(bit [1023:0] L, ack_wqe w, bit [7:0] status);
        ack_out::cqe_t c;
        c.cqn      = L[319:304];
        c.wr_id    = w.wr_id;
        c.byte_len = w.length;
        c.op       = w.cqe_op();
        c.status   = status;
        c.wqe_idx  = w.idx;
        return c;
    endfunction

    // ----- Inputs -----
    // A QP notice presented in cycle c; state reset or init: the QP's jobs end
    function void notice(int unsigned q, bit [2:0] state, longint unsigned c);
        omr_log::debug("ACK", $sformatf("%0d qp %0d notice state %0d", c, q, state));
        if (state != `OMR_QPS_RESET && state != `OMR_QPS_INIT) begin
            n_notices_keep++;
            return;
        end
        n_notices_end++;
        if (pend.exists(q)) begin
            n_ended_evs += pend[q].size() - ((alts.exists(
                q
            ) && alts[q].size() != 0) ? alts[q][0] : 0);
            pend.delete(q);
        end
        if (alts.exists(q)) alts.delete(q);
        if (rline.exists(q)) rline.delete(q);
        ended[q] = 1'b1;
    endfunction

    // An output of a QP whose jobs a notice ended: an error
    protected function bit ended_out(int unsigned q, string what);
        if (!ended.exists(q)) return 1'b0;
        omr_log::error("ACK_NOTICE", $sformatf(
                       "QP %0d: %s after a QP notice ended its jobs", q, what));
        return 1'b1;
    endfunction

    function void event_accepted(ack_evt e);
        ack_qp p;
        p = qp(e.qpn);
        if (p == null) return;
        if (ended.exists(e.qpn)) begin
            omr_log::error("ACK_NOTICE", $sformatf(
                           "QP %0d: event %s after the notice (the test sends none)", e.qpn, e.str()
                           ));
            return;
        end
        e.cycle = cycle;
        if (e.kind == ack_evt::E_OTHER) return;
        if (e.is_rsp() && p.line[2:0] != `OMR_QPS_RTS && !p.errored) begin
            if (!rsps_down.exists(e.qpn)) rsps_down[e.qpn] = 0;
            rsps_down[e.qpn]++;
        end
        pend[e.qpn].push_back(e);
        omr_log::debug("ACK", $sformatf("%0d qp %0d event %s", cycle, e.qpn, e.str()));
    endfunction

    function void read_answered(int unsigned q, bit [1023:0] data, longint unsigned c);
        if (ended.exists(q)) return;
        rline[q].push_back(data);
        omr_log::debug(
            "ACK", $sformatf(
            "%0d qp %0d read answered: w9 %016h w15 %016h", c, q, data[64*9+:64], data[64*15+:64]));
    endfunction

    // Partition search: the jobs of reads i.. take the events from pos on; every job but the
    // last writes nothing on its line, the last gives the observed write. Smallest sets first:
    // an event left over that was in fact merged changes nothing later (a cumulative duplicate),
    // while one taken too early would leave a later read without its event.
    // Returns 1 when found (sbest, sba, sbb). all_nowrite: every job writes nothing and the
    // events are all taken (end of test).
    protected function bit search(int i, int pos, bit all_nowrite);
        int n;
        bit found;
        n     = sP.size();
        found = 1'b0;
        if (budget == 0) return 1'b0;
        if (!all_nowrite && i == sR.size() - 1) begin
            for (int b = pos + 1; b <= n; b++) begin
                ack_evt js[$];
                ack_out o;
                js = sP[pos:b-1];
                if (b - pos > 1 && has_flush(js)) continue;
                for (int kp = 1; kp >= 0; kp--) begin
                    if (budget == 0) break;
                    budget--;
                    o = outcome(sp, sR[i], js, serr, kp[0]);
                    if (o.fits(s9, s15) && cqes_consistent(sp.qpn, o)) begin
                        bit dup;
                        if (sbest == null) begin
                            sbest = o;
                            sba   = pos;
                            sbb   = b;
                        end
                        dup = 1'b0;
                        foreach (sols[k]) if (sols[k] == sbase + b) dup = 1'b1;
                        if (!dup && sols.size() < 64) sols.push_back(sbase + b);
                        found = 1'b1;
                        break;
                    end
                end
            end
            return found;
        end
        if (all_nowrite && i == sR.size()) return pos == n;
        // job i writes nothing: its events pos..e-1 (at least one)
        for (int e = pos + 1; e <= n; e++) begin
            ack_evt js[$];
            ack_out o;
            js = sP[pos:e-1];
            if (e - pos > 1 && has_flush(js)) continue;
            if (budget == 0) break;
            budget--;
            o = outcome(sp, sR[i], js, 1'b0);
            if (!o.write && search(i + 1, e, all_nowrite)) begin
                found = 1'b1;
                if (all_nowrite) return 1'b1;
            end
        end
        return found;
    endfunction

    protected function bit has_flush(ack_evt js[$]);
        foreach (js[i]) if (js[i].kind == ack_evt::E_FLUSH) return 1'b1;
        return 1'b0;
    endfunction

    function void rd_err(int unsigned q);
        axi_err[q] = 1'b1;
    endfunction

    // A context write accepted in this cycle (before it is applied to the line)
    function void write_accepted(int unsigned q, bit [63:0] o9, bit [63:0] o15, longint unsigned c);
        ack_qp  p;
        ack_evt P    [$];
        ack_out best;
        int     ba;
        int     bb;
        bit     err;
        best = null;
        ba   = -1;
        bb   = -1;
        p    = qp(q);
        if (p == null) return;
        if (ended_out(q, $sformatf("context write (word 9 %016h, word 15 %016h)", o9, o15))) return;
        n_writes++;
        if (!rline.exists(q) || rline[q].size() == 0) begin
            omr_log::error("ACK_WRITE", $sformatf("QP %0d written before any context read", q));
            return;
        end
        if (!alts.exists(q)) alts[q].push_back(0);
        err   = axi_err.exists(q) && axi_err[q];
        sR    = rline[q];
        sp    = p;
        serr  = err;
        s9    = o9;
        s15   = o15;
        sbest = null;
        sols.delete();
        foreach (alts[q][k]) begin
            int unsigned st;
            st    = alts[q][k];
            sbase = st;
            sP.delete();
            for (int i = st; i < pend[q].size(); i++) sP.push_back(pend[q][i]);
            if (sbest == null) P = sP;
            budget = 50000;
            void'(search(0, 0, 1'b0));
            if (sbest != null && best == null) begin
                best = sbest;
                P    = sP;
                ba   = sba;
                bb   = sbb;
            end
        end
        if (best == null) begin
            ack_out o;
            string  evs;
            evs = "";
            foreach (P[i]) if (i < 12) evs = {evs, "; ", P[i].str()};
            o = outcome(p, rline[q][$], P, err);
            omr_log::error("ACK_WRITE", $sformatf(
                           {
                               "QP %0d write w9 %016h w15 %016h matches no job of its %0d ",
                               "pending events over its %0d reads; last line read (w0 %016h ",
                               "w6 %016h w9 %016h w11 %016h w15 %016h); all events in one job: ",
                               "%s; events%s"
                           },
                           q,
                           o9,
                           o15,
                           P.size(),
                           rline[q].size(),
                           rline[q][$][63:0],
                           rline[q][$][64*6+:64],
                           rline[q][$][64*9+:64],
                           rline[q][$][64*11+:64],
                           rline[q][$][64*15+:64],
                           o.str(),
                           evs
                           ));
            rline[q].delete();
            return;
        end
        // the events not yet taken start at one of the solutions; the first solution's outputs
        // become obligations
        alts[q] = sols;
        if (bb - ba > 1) n_jobs_multi++;
        begin
            bit hr;
            bit hf;
            hr = 1'b0;
            hf = 1'b0;
            for (int i = ba; i < bb; i++) begin
                if (P[i].is_rsp()) hr = 1'b1;
                if (P[i].kind == ack_evt::E_FIRE_TO || P[i].kind == ack_evt::E_FIRE_RNR) hf = 1'b1;
            end
            if (hr && hf) n_jobs_fire_ack++;
        end
        if (err) axi_err[q] = 1'b0;
        if (best.why == "capped") n_capped++;
        if (o9[23:0] < rline[q][$][599:576]) n_wrap++;
        if (best.msn_bad) n_msn_bad++;
        if (best.replay) n_replays++;
        if (best.tpend) n_tpend++;
        if (best.rnr_wait) n_rnr_wait++;
        if (best.err_v && best.err_status == 8'd6) n_retry_exh++;
        if (P[ba].kind == ack_evt::E_FLUSH) n_flushed += best.n_rel;
        else n_released += best.n_rel;
        foreach (best.cqes[i]) exp_cqe[q].push_back(best.cqes[i]);
        match_cqes(q);
        if (best.wake_v) begin
            wake_ob_t w;
            w.cycle = c;
            w.kick  = best.wake_kick;
            wake_ob[q].push_back(w);
        end
        if (best.tmr_v) begin
            tmr_ob_t t;
            t.cycle     = c;
            t.op        = best.rnr_wait ? 2'd2 : 2'd0;
            t.code      = best.tmr_code;
            t.rnr_codes = '0;
            for (int i = ba; i < bb; i++)
            if (P[i].kind == ack_evt::E_RNR) t.rnr_codes[P[i].code] = 1'b1;
            tmr_ob[q].push_back(t);
        end
        if (best.err_v) begin
            err_ob_t e;
            e.cycle  = c;
            e.status = best.err_status;
            err_ob[q].push_back(e);
        end
        // the released WQEs leave the QP's list
        while (p.wqes.size() != 0 && 16'(p.wqes[0].idx - rline[q][$][639:624]) <
               16'(o9[63:48] - rline[q][$][639:624]))
        void'(p.wqes.pop_front());
        rline[q].delete();
        omr_log::debug(
            "ACK", $sformatf(
            "%0d qp %0d write %016h %016h: events %0d..%0d, %s", c, q, o9, o15, ba, bb, best.str()
            ));
    endfunction

    // The CQEs already seen for q (not yet matched) are a prefix of what o adds
    protected function bit cqes_consistent(int unsigned q, ack_out o);
        ack_out::cqe_t all[$];
        if (!obs_cqe.exists(q)) return 1'b1;
        if (exp_cqe.exists(q)) all = exp_cqe[q];
        foreach (o.cqes[i]) all.push_back(o.cqes[i]);
        if (obs_cqe[q].size() > all.size()) return 1'b0;
        foreach (obs_cqe[q][i]) if (obs_cqe[q][i] != all[i]) return 1'b0;
        return 1'b1;
    endfunction

    protected function void match_cqes(int unsigned q);
        while (obs_cqe.exists(
            q
        ) && exp_cqe.exists(
            q
        ) && obs_cqe[q].size() != 0 && exp_cqe[q].size() != 0) begin
            ack_out::cqe_t a;
            ack_out::cqe_t e;
            a = obs_cqe[q].pop_front();
            e = exp_cqe[q].pop_front();
            if (a != e) begin
                omr_log::error("ACK_CQE", $sformatf(
                               {
                                   "QP %0d CQE cqn %0d wr_id %016h len %0d op %0d status %0d ",
                                   "idx %04h, expected cqn %0d wr_id %016h len %0d op %0d ",
                                   "status %0d idx %04h"
                               },
                               q,
                               a.cqn,
                               a.wr_id,
                               a.byte_len,
                               a.op,
                               a.status,
                               a.wqe_idx,
                               e.cqn,
                               e.wr_id,
                               e.byte_len,
                               e.op,
                               e.status,
                               e.wqe_idx
                               ));
            end
        end
    endfunction

    // ----- Outputs -----
    function void cqe_seen(int unsigned q, ack_out::cqe_t c, bit [31:0] imm, bit [7:0] flags,
                           bit [15:0] wait_seq);
        if (ended_out(q, $sformatf("send CQE wr_id %016h status %0d", c.wr_id, c.status))) return;
        n_cqes++;
        if (imm != 0 || flags != 0 || wait_seq != 0) begin
            omr_log::error(
                "ACK_CQE", $sformatf(
                "QP %0d CQE imm %0h flags %0h wait_seq %0h: 0 expected", q, imm, flags, wait_seq));
        end
        obs_cqe[q].push_back(c);
        if (!exp_cqe.exists(q) || exp_cqe[q].size() == 0) begin
            // ahead of its write-back: it must be the oldest posted WQE not yet matched
            ack_qp p;
            p = qp(q);
            if (p != null && obs_cqe[q].size() > p.wqes.size()) begin
                omr_log::error("ACK_CQE", $sformatf(
                               "QP %0d: CQE for idx %04h, no WQE outstanding", q, c.wqe_idx));
            end
        end
        match_cqes(q);
    endfunction

    function void wake_seen(int unsigned q, bit kick, longint unsigned c);
        bit          want;
        bit          may;
        int unsigned n;
        if (ended_out(q, $sformatf("wake (kick %0d)", kick))) return;
        n_wakes++;
        if (kick) n_kicks++;
        want = 1'b0;
        may  = 1'b0;
        n    = 0;
        while (wake_ob.exists(
            q
        ) && wake_ob[q].size() != 0 && wake_ob[q][0].cycle < c) begin
            want |= wake_ob[q][0].kick;
            void'(wake_ob[q].pop_front());
            n++;
        end
        // a write accepted in the cycle its QP's only queued wake leaves may merge into it
        may = want;
        if (wake_ob.exists(q) && wake_ob[q].size() != 0 && wake_ob[q][0].cycle == c) begin
            may |= wake_ob[q][0].kick;
            if (n == 0 || kick != want) begin
                void'(wake_ob[q].pop_front());
                n++;
            end
        end
        if (n == 0) begin
            omr_log::error("ACK_WAKE", $sformatf("QP %0d: wake with no write-back before it", q));
        end else if (kick != want && kick != may) begin
            omr_log::error(
                "ACK_WAKE", $sformatf(
                "QP %0d: wake kick %0d, the %0d write-backs it covers want %0d", q, kick, n, want));
        end
    endfunction

    // A link command (op unused, code = k): k of an RNR wait from one of the job's RNR NAKs
    function void tmr_seen(int unsigned q, bit [1:0] op, bit [4:0] code, longint unsigned c);
        bit ok;
        if (ended_out(q, $sformatf("timer link command k %0d", code))) return;
        n_tmr++;
        if (!tmr_ob.exists(q) || tmr_ob[q].size() == 0 || tmr_ob[q][0].cycle >= c) begin
            omr_log::error("ACK_TMR", $sformatf(
                           "QP %0d: timer link command k %0d with no write-back before it", q, code
                           ));
            return;
        end
        ok = (tmr_ob[q][0].op != 2'd2) ? (tmr_ob[q][0].code == code) : 1'b0;
        if (tmr_ob[q][0].op == 2'd2)
            for (int r = 0; r < 32; r++)
            if (tmr_ob[q][0].rnr_codes[r] && code == 5'(2 + (r >> 2))) ok = 1'b1;
        if (!ok) begin
            omr_log::error("ACK_TMR", $sformatf(
                           "QP %0d: timer link command k %0d, expected k %0d%s",
                           q,
                           code,
                           tmr_ob[q][0].code,
                           (tmr_ob[q][0].op == 2'd2) ? " (an RNR wait)" : ""
                           ));
        end
        void'(tmr_ob[q].pop_front());
    endfunction

    function void qperr_seen(int unsigned q, bit [7:0] status, longint unsigned c);
        if (ended_out(q, $sformatf("QP error status %0d", status))) return;
        n_qperr++;
        if (!qperr_by_status.exists(status)) qperr_by_status[status] = 0;
        qperr_by_status[status]++;
        if (!err_ob.exists(q) || err_ob[q].size() == 0 || err_ob[q][0].cycle >= c) begin
            omr_log::error("ACK_QPERR", $sformatf(
                           "QP %0d: qperr status %0d with no write-back before it", q, status));
            return;
        end
        if (err_ob[q][0].status != status) begin
            omr_log::error("ACK_QPERR", $sformatf(
                           "QP %0d: qperr status %0d, expected %0d", q, status, err_ob[q][0].status
                           ));
        end
        void'(err_ob[q].pop_front());
    endfunction

    function void drop_seen(int unsigned q);
        if (ended.exists(q)) begin
            n_ended_drops++;
            return;
        end
        n_drop_total++;
        if (!drops.exists(q)) drops[q] = 0;
        drops[q]++;
    endfunction

    // Events of q not yet taken by a write (for the first place they may start)
    function int unsigned n_pending(int unsigned q);
        if (!pend.exists(q)) return 0;
        if (!alts.exists(q) || alts[q].size() == 0) return pend[q].size();
        return pend[q].size() - alts[q][0];
    endfunction

    function string owed(int unsigned q);
        return $sformatf(
            "%0d wakes, %0d timer commands, %0d QP errors, %0d CQEs expected, %0d seen unmatched",
            wake_ob.exists(
                q
            ) ? wake_ob[q].size() : 0,
            tmr_ob.exists(
                q
            ) ? tmr_ob[q].size() : 0,
            err_ob.exists(
                q
            ) ? err_ob[q].size() : 0,
            exp_cqe.exists(
                q
            ) ? exp_cqe[q].size() : 0,
            obs_cqe.exists(
                q
            ) ? obs_cqe[q].size() : 0
        );
    endfunction

    // Outputs still owed for q (the test waits for them before it moves a QP on)
    function bit busy(int unsigned q);
        return (wake_ob.exists(q) && wake_ob[q].size() != 0) ||
            (tmr_ob.exists(q) && tmr_ob[q].size() != 0) ||
            (err_ob.exists(q) && err_ob[q].size() != 0) ||
            (exp_cqe.exists(q) && exp_cqe[q].size() != 0) ||
            (obs_cqe.exists(q) && obs_cqe[q].size() != 0);
    endfunction

    // ----- End of test -----
    function void final_check();
        foreach (qps[q]) begin
            ack_qp p;
            p = qps[q];
            if (ended.exists(q)) continue;
            if (pend.exists(q)) begin
                // events after the last write: each changes nothing on the final line (taken
                // by jobs that wrote nothing, or merged into an earlier job), for one of the
                // places the events not yet taken may start
                bit          ok;
                string       bad;
                int unsigned st  [$];
                st = alts.exists(q) ? alts[q] : st;
                if (!alts.exists(q)) st.push_back(0);
                ok = 1'b0;
                foreach (st[k]) begin
                    bit good;
                    good = 1'b1;
                    for (int i = st[k]; i < pend[q].size() && good; i++) begin
                        ack_evt one[$];
                        ack_out o;
                        one.push_back(pend[q][i]);
                        o = outcome(p, p.line, one, 1'b0);
                        if (o.write) begin
                            good = 1'b0;
                            bad  = $sformatf("%s (it would write: %s)", pend[q][i].str(), o.str());
                        end
                    end
                    if (good) ok = 1'b1;
                end
                if (!ok) begin
                    omr_log::error("ACK_END", $sformatf("QP %0d: event %s never taken", q, bad));
                end
            end
            if (busy(q)) begin
                omr_log::error("ACK_END", $sformatf(
                               {
                                   "QP %0d: outputs owed at the end: %0d wakes, %0d timer ",
                                   "commands, %0d QP errors, %0d CQEs expected, %0d seen unmatched"
                               },
                               q,
                               wake_ob.exists(
                                   q
                               ) ? wake_ob[q].size() : 0,
                               tmr_ob.exists(
                                   q
                               ) ? tmr_ob[q].size() : 0,
                               err_ob.exists(
                                   q
                               ) ? err_ob[q].size() : 0,
                               exp_cqe.exists(
                                   q
                               ) ? exp_cqe[q].size() : 0,
                               obs_cqe.exists(
                                   q
                               ) ? obs_cqe[q].size() : 0
                               ));
            end
            if (rsps_down.exists(q) && (!drops.exists(q) || drops[q] != rsps_down[q])) begin
                omr_log::error("ACK_DROP", $sformatf(
                               "QP %0d (not in ready-to-send): %0d responses, %0d drop reports",
                               q,
                               rsps_down[q],
                               drops.exists(
                                   q
                               ) ? drops[q] : 0
                               ));
            end
            if (drops.exists(q) && !rsps_down.exists(q) && !p.errored) begin
                omr_log::error("ACK_DROP", $sformatf(
                               "QP %0d in ready-to-send: %0d drop reports", q, drops[q]));
            end
        end
    endfunction
endclass
