// ack_test: unit test of omr_ack_handler (Requester ACK handling; Architecture, streams rxrsp,
// tmr_fire, flush, scqe, wake, tmr_cmd, qperr, context client port, DMA read client). The test
// plays the segmenter and the register file (WQEs of 1 to 5 segments written into each QP's
// send queue in DRAM, random opcodes, lengths of 0 to 4 MTUs, signaling; next_psn and sq_pi
// raised in the context at once), the peer (cumulative, partial, duplicate and stale ACKs with
// their MSN, sequence NAKs, RNR NAKs, remote error NAKs, headers the unit drops), the timer
// (fires of both kinds, stale ones too), the completion unit's error path (on each qperr: the
// QP's state set to error in the context and a flush with the cause; later doorbells flushed
// with status 3), the context cache (ack_ctx) and the DMA engine (ack_mem), all with random
// latency and ready. PSNs start just below 2^24 and SQ indices below 2^16 on most QPs.
// ack_model checks every output. +test=
//   random - mixed traffic over many QPs (two not in ready-to-send), fires, retries and RNR
//            waits, errors and flushes; then everything acknowledged: every WQE completed;
//   merge  - few QPs, slow context reads, dense cumulative ACKs: fails unless a job held two
//            or more events;
//   retry  - sequence NAKs and timeouts without progress until the retry limit: qperr 6,
//            flush; fails unless reached;
//   pending - timeouts only (no NAKs), the segmenter taking a replay at only +take_pct of its
//            kick wakes: a timeout with the last replay not yet taken (replay_seen in word 8)
//            must only kick again; fails unless such a timeout and a retry exhaustion occur;
//   rnr    - RNR NAKs and RNR-wait fires; limits 0 to 7 (7 infinite): qperr 7 and RNR waits
//            past 8 on an infinite QP; fails unless both reached;
//   remote - remote error NAKs (invalid request, remote access, remote operational): qperr 9,
//            4, 5 and flushes with that cause; fails unless all three reached;
//   flush  - QPs with WQEs posted moved to the error state and flushed (first CQE with the
//            cause, the rest WR_FLUSH), then a later doorbell flushed again;
//   race   - an ACK and a timer fire of one QP presented in the same cycle (and fires
//            merged into ACK jobs): fails unless reached;
//   axierr - an AXI error on a WQE re-read: qperr 8, then flush;
//   chk_read - a timer check that arrives while an ACK job of its QP has read the context
//            (read held +chk_lat cycles, 200 unless set) and after the segmenter's later write
//            of next_psn (word 6; its arm dropped, the QP linked): the check's decision must see
//            those packets (Requester ACK handling, "Timer", "A check's context read"): tmr_st
//            running and a link command, not a stop; the next check of that link is a timeout
//            with a replay (Retransmit timer wheel: a check stops the timer only when the window
//            is empty); fails otherwise;
//   msn    - ACKs with a wrong MSN now and then: evt bit 5 counts at least the writing jobs
//            whose MSN check fails and at most the responses with a wrong MSN (0 in every
//            other test), nothing else changes;
//   wrap   - every QP starts within 30 PSNs of 2^24 and 12 SQ segments of 2^16;
//   notice - QP notices (Architecture, "QP notice"): after traffic on 16 QPs, an ACK covering
//            every WQE of QP A, a sequence NAK of QP B, a flush of QP C (error state) and an
//            ACK of QP D are taken with their context reads held (the flush once the three
//            events hold their jobs: one slot stays free for a flush); then notices with the reset
//            state (A, C) and the init state (B) and with ready-to-send (D) are given and the
//            reads answered: A, B and C must write nothing and send no CQE, wake, timer command
//            or QP error (their jobs ended), D's job completes as without the notice; then the
//            same four jobs on four other QPs with notices that end nothing: the error state
//            (the ACK and the flush: the ACK releases its WQEs, the flush completes every WQE),
//            an undefined state 4 to 7 (the NAK) and ready-to-send; traffic on the other QPs
//            then needs every job slot again (none leaked) and completes;
//   tput   - one one-packet WQE per QP, context hits (8 cycles), 20-cycle DRAM, all readys
//            high, one ACK per WQE back to back: prints MEASURE ack_rate against at most 5
//            cycles per ACK (the specification's 64-byte Write rate: one packet, one ACK, every
//            5 cycles) and fails when missed.
// Knobs: +qps, +rsps, +lat_min, +lat_max, +ctx_ready_pct, +mem_lat_min, +mem_lat_max,
// +mem_ready_pct, +beat_pct, +cqe_pct, +wake_pct, +tmr_pct, +err_pct, +fire_pct, +take_pct
// (kick wakes at which the test, playing the segmenter, takes the replay), +debug.
class ack_test extends omr_test;
    virtual tb_ack_if vif;
    int unsigned num_qp;
    int unsigned data_w;
    int unsigned njobs;
    string mode;
    ack_model model;
    ack_ctx ctx;
    ack_mem mem;
    ack_ports ports;
    ack_qp all[$];
    ack_qp live[$];  // in ready-to-send and not errored
    longint unsigned cycle;
    int unsigned quiet;
    // Generator settings
    bit plan_on;
    int unsigned plan_pct;
    int unsigned rsp_pct;
    int unsigned rsps_left;
    int unsigned fire_pct;
    int unsigned nak_pct;
    int unsigned rnr_pct;
    int unsigned remote_pct;
    int unsigned other_pct;
    int unsigned msn_bad_pct;
    int unsigned max_out;  // PSNs outstanding per QP
    int unsigned nq;
    bit near_wrap_all;
    // Error path: QPs to flush once quiet
    int unsigned flush_todo[$];
    bit [7:0] flush_status[int unsigned];
    int unsigned n_seen_qperr;
    int unsigned n_flush_sent;
    int unsigned n_msn_wrong;  // responses sent with a wrong MSN

    function new(virtual omr_clk_if ci, virtual tb_ack_if vif, int unsigned num_qp,
                 int unsigned data_w, int unsigned njobs, int unsigned read_segs);
        super.new("ack_test", ci, 3000000);
        this.vif    = vif;
        this.num_qp = num_qp;
        this.data_w = data_w;
        this.njobs  = njobs;
        mode        = "random";
        void'($value$plusargs("test=%s", mode));
        if ($test$plusargs("debug")) omr_log::verbosity = 2;
        env              = new("env");
        model            = new("model");
        // the ACK handling's TMR_LINK_K at its defaults: 8 at enclosure-100g, 4 at boot-25g
        model.tmr_link_k = (num_qp > 64) ? 8 : 4;
        ctx              = new("ctx", vif, model, njobs);
        mem              = new("mem", vif, data_w, njobs, read_segs);
        ports            = new("ports", vif, model);
        env.add_child(model);
        env.add_child(ctx);
        env.add_child(mem);
        env.add_child(ports);
        cycle         = 0;
        quiet         = 0;
        plan_on       = 1'b0;
        plan_pct      = 30;
        rsp_pct       = 40;
        rsps_left     = 0;
        fire_pct      = 3;
        nak_pct       = 8;
        rnr_pct       = 4;
        remote_pct    = 0;
        other_pct     = 3;
        msn_bad_pct   = 0;
        max_out       = 24;
        n_seen_qperr  = 0;
        n_flush_sent  = 0;
        n_msn_wrong   = 0;
        near_wrap_all = mode == "wrap";
        nq            = (num_qp > 64) ? 200 : 60;
        void'($value$plusargs("qps=%d", nq));
        if (nq > num_qp) nq = num_qp;
        void'($value$plusargs("lat_min=%d", ctx.lat_min));
        void'($value$plusargs("lat_max=%d", ctx.lat_max));
        void'($value$plusargs("ctx_ready_pct=%d", ctx.ready_pct));
        void'($value$plusargs("mem_lat_min=%d", mem.lat_min));
        void'($value$plusargs("mem_lat_max=%d", mem.lat_max));
        void'($value$plusargs("mem_ready_pct=%d", mem.ready_pct));
        void'($value$plusargs("beat_pct=%d", mem.beat_pct));
        void'($value$plusargs("cqe_pct=%d", ports.cqe_pct));
        void'($value$plusargs("wake_pct=%d", ports.wake_pct));
        void'($value$plusargs("tmr_pct=%d", ports.tmr_pct));
        void'($value$plusargs("err_pct=%d", ports.err_pct));
        void'($value$plusargs("fire_pct=%d", fire_pct));
        void'($value$plusargs("take_pct=%d", ports.take_pct));
    endfunction

    // QPs on distinct QPNs spread over the range, the first and last QPN among them; the last
    // n_down are not in ready-to-send
    protected function void build_qps(int unsigned n, int unsigned n_down);
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned       q;
            ack_qp             p;
            bit          [2:0] st;
            q = (i == n - 1) ? num_qp - 1 : i * (num_qp / n);
            st = (i >= n - n_down) ? ((i % 2 == 0) ? `OMR_QPS_INIT : `OMR_QPS_RESET) : `OMR_QPS_RTS;
            p = new(q, rng, st, near_wrap_all || rng.percent(60));
            all.push_back(p);
            if (st == `OMR_QPS_RTS) live.push_back(p);
            model.qps[q] = p;
            mem.qps[q]   = p;
        end
    endfunction

    // ----- Per-cycle loop -----
    protected task clock_loop();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            ctx.cycle   = cycle;
            mem.cycle   = cycle;
            ports.cycle = cycle;
            ctx.sample();
            mem.sample();
            ports.sample();
            if (vif.ctx_req_valid || vif.ctx_rsp_valid || vif.cqe_valid || vif.wake_valid ||
                vif.tmr_valid || vif.qperr_valid || vif.drop_valid || vif.hdr_valid ||
                vif.rd_req_valid || vif.rd_data_valid || !ctx.idle() || !mem.idle() ||
                !ports.idle())
                quiet = 0;
            else quiet++;
            if (!vif.rst) step();
            ctx.drive();
            mem.drive();
            ports.drive();
        end
    endtask

    protected function void step();
        if (plan_on && rng.percent(plan_pct) && live.size() != 0) post(pick(), 4);
        if (rsps_left != 0 && ports.rsp_q.size() < 3 && rng.percent(
                rsp_pct
            ) && live.size() != 0) begin
            ports.rsp_q.push_back(make_rsp(pick()));
            rsps_left--;
        end
        if (rsps_left != 0 && ports.fire_q.size() < 2 && rng.percent(
                fire_pct
            ) && live.size() != 0) begin
            ack_qp p;
            p = pick();
            ports.fire_q.push_back(
                ack_evt::make(p.qpn, rng.percent(70) ? ack_evt::E_FIRE_TO : ack_evt::E_FIRE_RNR));
        end
        error_path();
    endfunction

    // The completion unit's error path: a qperr moves the QP to the error state (word 0) at
    // once; its flush is sent when the QP's outputs are all seen and every port is quiet
    protected function void error_path();
        for (int i = live.size() - 1; i >= 0; i--) begin
            ack_qp p;
            p = live[i];
            if (p.errored) begin
                live.delete(i);
            end
        end
        if (flush_todo.size() != 0) begin
            int unsigned q;
            q = flush_todo[0];
            // sent when every earlier event of the QP has been taken and its job done (ports
            // quiet), so the flush job's context read follows theirs
            if (!model.busy(q) && ports.idle() && quiet > 100) begin
                ack_evt e;
                void'(flush_todo.pop_front());
                e        = ack_evt::make(q, ack_evt::E_FLUSH);
                e.status = flush_status[q];
                ports.flush_q.push_back(e);
                n_flush_sent++;
            end
        end
    endfunction

    // Called by the test when a qperr for p has been taken (qperr_watch)
    protected function void to_error(ack_qp p, bit [7:0] status);
        if (p.errored) return;
        p.errored    = 1'b1;
        p.err_status = status;
        // inputs for the QP not yet presented are withdrawn (the peer and timer go quiet)
        for (int i = ports.rsp_q.size() - 1; i >= 0; i--)
        if (ports.rsp_q[i].qpn == p.qpn && !ports.pair_next) ports.rsp_q.delete(i);
        for (int i = ports.fire_q.size() - 1; i >= 0; i--)
        if (ports.fire_q[i].qpn == p.qpn && !ports.pair_next) ports.fire_q.delete(i);
        p.line[2:0]         = `OMR_QPS_ERROR;
        flush_status[p.qpn] = status;
        flush_todo.push_back(p.qpn);
    endfunction

    protected task qperr_watch();
        forever begin
            @(posedge clk_vif.clk);
            if (!vif.rst && vif.qperr_valid && vif.qperr_ready) begin
                int unsigned q;
                q = int'(vif.qperr_qpn);
                if (model.qps.exists(q)) to_error(model.qps[q], vif.qperr_status);
            end
        end
    endtask

    protected function ack_qp pick();
        return live[rng.range(0, live.size()-1)];
    endfunction

    // Post one WQE for p (the segmenter sends it at once: next_psn and sq_pi raised)
    protected function void post(ack_qp p, int unsigned max_span);
        ack_wqe      w;
        int unsigned mtu;
        int unsigned r;
        if (p.errored && mode != "flush") return;
        if (int'(24'(p.sent_psn - p.una_psn())) + int'(max_span) > int'(max_out)) return;
        w      = new();
        mtu    = p.mtu();
        w.idx  = p.post_idx;
        r      = rng.range(0, 99);
        w.nseg = (r < 60) ? 1 : (r < 85) ? 2 : (r < 95) ? 3 : 5;
        if (p.ring_used() + w.nseg + 2 >= (1 << p.sq_log)) return;
        w.nseg_field = 8'(w.nseg);
        if (w.nseg == 1 && rng.percent(5)) w.nseg_field = 8'd0;  // taken as 1
        w.opcode   = 8'(rng.range(0, 4));
        w.signaled = rng.percent(65);
        r          = rng.range(0, 99);
        if (r < 10) w.length = 0;
        else if (r < 50) w.length = 32'(rng.range(1, mtu));
        else if (r < 60) w.length = 32'(mtu * rng.range(1, int'(max_span)));
        else w.length = 32'(rng.range(1, mtu * max_span));
        w.wr_id = rng.next64();
        w.psn0  = p.sent_psn;
        w.span  = (w.length == 0) ? 24'd1 : 24'((w.length + mtu - 1) / mtu);
        w.ssn   = p.ssn;
        mem.write_seg(p.seg_addr(w.idx), w.ctrl_seg(rng));
        for (int s = 1; s < w.nseg; s++) begin
            bit [511:0] x;
            for (int k = 0; k < 8; k++) x[64*k+:64] = rng.next64();
            mem.write_seg(p.seg_addr(16'(w.idx + s)), x);
        end
        p.wqes.push_back(w);
        p.all_wqes.push_back(w);
        p.post_idx = 16'(p.post_idx + w.nseg);
        p.sent_psn = w.end_psn();
        p.ssn      = 24'(p.ssn + 1);
        p.n_posted++;
        // word 6 next_psn (segmenter) and word 11 sq_pi (register file)
        p.line[407:384] = p.sent_psn;
        p.line[735:720] = p.post_idx;
    endfunction

    // A response from p's peer
    protected function ack_evt make_rsp(ack_qp p);
        int unsigned        r;
        int unsigned        span;
        bit          [23:0] b;
        ack_evt             e;
        r    = rng.range(0, 99);
        span = int'(24'(p.sent_psn - p.peer_ub));
        p.n_rsp++;
        if (r < other_pct) begin
            e = ack_evt::make(p.qpn, ack_evt::E_OTHER, 24'(rng.next32()));
            if (rng.percent(50)) begin
                e.opcode = 8'(8'h11 + rng.range(0, 3));
                e.synd   = 8'd0;
                e.status = 8'(rng.range(0, 2));  // payload beats
            end else begin
                bit [2:0] kinds[5] = '{3'b010, 3'b100, 3'b101, 3'b110, 3'b111};
                e.synd = {kinds[rng.range(0, 4)], 5'(rng.range(0, 31))};
            end
            return e;
        end
        // boundary: new packets acknowledged (most), the same, or stale
        if (r < 70 && span != 0) b = 24'(p.peer_ub + 24'(rng.range(1, span)));
        else if (r < 85 || !rng.percent(50)) b = p.peer_ub;
        else b = 24'(p.peer_ub - 24'(rng.range(1, 20)));
        if (ack_model::psn_before(p.peer_ub, b)) p.peer_ub = b;
        r = rng.range(0, 99);
        if (r < remote_pct)
            e = ack_evt::make(p.qpn, ack_evt::E_NAK, b, p.msn_for(b), 5'(rng.range(1, 3)));
        else if (r < remote_pct + nak_pct)
            e = ack_evt::make(
                p.qpn,
                ack_evt::E_NAK,
                b,
                p.msn_for(
                    b
                ),
                rng.percent(
                    85
                ) ? 5'd0 : 5'(rng.range(
                    4, 31))
            );
        else if (r < remote_pct + nak_pct + rnr_pct)
            e = ack_evt::make(p.qpn, ack_evt::E_RNR, b, p.msn_for(b), 5'(rng.range(0, 31)));
        else e = ack_evt::make(p.qpn, ack_evt::E_ACK, 24'(b - 24'd1), p.msn_for(b));
        if (rng.percent(msn_bad_pct)) begin
            e.msn = 24'(e.msn + 24'(rng.range(1, 3)));
            n_msn_wrong++;
        end
        return e;
    endfunction

    // ----- Phases -----
    protected task wait_reset();
        do @(posedge clk_vif.clk); while (!vif.rst);
        while (vif.rst) @(posedge clk_vif.clk);
        repeat (4) @(posedge clk_vif.clk);
    endtask

    protected task run_rsps(int unsigned n);
        rsps_left = n;
        while (rsps_left != 0) @(posedge clk_vif.clk);
    endtask

    // Until nothing moved at any port for 400 cycles and every flush is sent
    protected task drain();
        int unsigned c;
        int unsigned w;
        int unsigned t;
        int unsigned e;
        c              = ports.cqe_pct;
        w              = ports.wake_pct;
        t              = ports.tmr_pct;
        e              = ports.err_pct;
        ports.cqe_pct  = 100;
        ports.wake_pct = 100;
        ports.tmr_pct  = 100;
        ports.err_pct  = 100;
        do begin
            @(posedge clk_vif.clk);
            if (quiet == 20000 && flush_todo.size() != 0) begin
                int unsigned q;
                q = flush_todo.pop_front();
                omr_log::error(
                    "ACK_OWED", $sformatf(
                    "QP %0d: 20,000 quiet cycles with outputs still owed (%s)", q, model.owed(q)));
            end
        end while (quiet < 400 || flush_todo.size() != 0);
        ports.cqe_pct  = c;
        ports.wake_pct = w;
        ports.tmr_pct  = t;
        ports.err_pct  = e;
    endtask

    // Every live QP's packets acknowledged; then the last check that all WQEs completed
    protected task ack_all();
        plan_on = 1'b0;
        drain();
        foreach (live[i]) begin
            ack_qp p;
            p = live[i];
            if (p.errored) continue;
            ports.rsp_q.push_back(
                ack_evt::make(p.qpn, ack_evt::E_ACK, 24'(p.sent_psn - 24'd1), p.msn_for(p.sent_psn)
                ));
            p.peer_ub = p.sent_psn;
        end
        drain();
    endtask

    virtual task body();
        vif.hdr_valid     <= 1'b0;
        vif.fire_valid    <= 1'b0;
        vif.flush_valid   <= 1'b0;
        vif.data_valid    <= 1'b0;
        vif.rd_data_valid <= 1'b0;
        vif.ctx_rsp_valid <= 1'b0;
        fork
            clock_loop();
            qperr_watch();
        join_none
        case (mode)
            "tput": body_tput();
            "merge": body_merge();
            "retry": body_retry(1'b0);
            "pending": body_retry(1'b1);
            "rnr": body_rnr();
            "remote": body_remote();
            "flush": body_flush();
            "race": body_race();
            "axierr": body_axierr();
            "chk_read": body_chk_read();
            "msn": body_msn();
            "notice": body_notice();
            default: body_random();
        endcase
    endtask

    protected task body_random();
        int unsigned n;
        n = 3000;
        void'($value$plusargs("rsps=%d", n));
        build_qps(nq, 2);
        wait_reset();
        plan_on = 1'b1;
        run_rsps(n);
        ack_all();
    endtask

    // QP notices while jobs of their QPs wait for their context reads: an ACK covering every WQE
    // of a, a sequence NAK of b, a flush of c (error state) and an ACK of d, their context reads
    // held; then a notice of state st[i] to the i-th of them, 20 cycles apart (as firmware's QP
    // commands are), and the reads answered. A QP whose notice is reset or init leaves the
    // traffic (its jobs ended); the others go back to it. 0 when the case was not reached.
    protected task notice_round(ack_qp a, ack_qp b, ack_qp c, ack_qp d, bit [2:0] st[4],
                                output bit reached);
        ack_qp       held     [$];
        ack_evt      e;
        int unsigned t;
        bit          all_read;
        held = '{a, b, c, d};
        foreach (held[i]) begin
            post(held[i], 3);
            post(held[i], 3);
        end
        // the held QPs leave the random traffic while their reads are held
        for (int i = live.size() - 1; i >= 0; i--)
            if (live[i] == a || live[i] == b || live[i] == c || live[i] == d) live.delete(i);
        foreach (held[i]) ctx.hold[held[i].qpn] = 1'b1;
        ports.rsp_q.push_back(
            ack_evt::make(a.qpn, ack_evt::E_ACK, 24'(a.sent_psn - 24'd1), a.msn_for(a.sent_psn)));
        a.peer_ub = a.sent_psn;
        ports.rsp_q.push_back(ack_evt::make(
                              b.qpn, ack_evt::E_NAK, b.peer_ub, b.msn_for(b.peer_ub), 5'd0));
        ports.rsp_q.push_back(
            ack_evt::make(d.qpn, ack_evt::E_ACK, 24'(d.sent_psn - 24'd1), d.msn_for(d.sent_psn)));
        d.peer_ub = d.sent_psn;
        // the flush only once the three event jobs hold their slots: an event takes a slot only
        // while another stays free for a flush (Requester ACK handling, jobs), so a flush taken
        // first would leave one of the events without a slot at boot-25g (4 slots)
        all_read  = 1'b0;
        for (t = 0; t < 8000 && !all_read; t++) begin
            @(posedge clk_vif.clk);
            if (!c.errored && ctx.reading(a.qpn) && ctx.reading(b.qpn) && ctx.reading(d.qpn)) begin
                c.errored    = 1'b1;
                c.err_status = `OMR_CQS_LOC_DMA_ERR;
                c.line[2:0]  = `OMR_QPS_ERROR;
                e            = ack_evt::make(c.qpn, ack_evt::E_FLUSH);
                e.status     = `OMR_CQS_LOC_DMA_ERR;
                ports.flush_q.push_back(e);
            end
            all_read = c.errored;
            foreach (held[i]) if (!ctx.reading(held[i].qpn)) all_read = 1'b0;
        end
        reached = all_read;
        if (!all_read) begin
            omr_log::error("ACK_NOTICE", $sformatf(
                           "case not reached: the context reads of QPs %0d %0d %0d %0d not all %s",
                           a.qpn,
                           b.qpn,
                           c.qpn,
                           d.qpn,
                           "issued in 8,000 cycles"
                           ));
            ctx.hold.delete();
            return;
        end
        foreach (held[i]) begin
            ports.notice_q.push_back('{held[i].qpn, st[i]});
            repeat (20) @(posedge clk_vif.clk);
        end
        ctx.hold.delete();
        drain();
        // a QP whose notice ends nothing completed as without it
        foreach (held[i]) begin
            if (st[i] == `OMR_QPS_RESET || st[i] == `OMR_QPS_INIT) continue;
            if ((held[i] == a || held[i] == d) && (held[i].wqes.size() != 0 || model.busy(
                    held[i].qpn
                )))
                omr_log::error("ACK_NOTICE", $sformatf(
                               "QP %0d: %0d WQEs not released after its ACK and a notice of %s %0d",
                               held[i].qpn,
                               held[i].wqes.size(),
                               "state",
                               st[i]
                               ));
            if (held[i] == c && (c.sq_done() != c.post_idx || model.busy(c.qpn)))
                omr_log::error("ACK_NOTICE", $sformatf(
                               "QP %0d: flush left sq_done %04h of %04h after a notice of %s %0d",
                               c.qpn,
                               c.sq_done(),
                               c.post_idx,
                               "state",
                               st[i]
                               ));
            if (held[i] != c) live.push_back(held[i]);
        end
    endtask

    // Two rounds of notice_round: notices of the reset and init states (their jobs end) and one
    // of ready-to-send, then notices of the error state (the ACK and the flush) and of an
    // undefined state (the NAK) and ready-to-send, which end nothing; traffic on the other QPs
    // then needs every job slot again (none leaked) and completes
    protected task body_notice();
        bit       reached;
        bit [2:0] st      [4];
        build_qps((nq < 16) ? nq : 16, 0);
        wait_reset();
        plan_on = 1'b1;
        run_rsps(150);
        plan_on = 1'b0;
        drain();
        if (live.size() < 8) begin
            omr_log::error("ACK_NOTICE", $sformatf("%0d QPs left in ready-to-send", live.size()));
            return;
        end
        st = '{`OMR_QPS_RESET, `OMR_QPS_INIT, `OMR_QPS_RESET, `OMR_QPS_RTS};
        notice_round(live[0], live[1], live[2], live[3], st, reached);
        if (!reached) return;
        plan_on = 1'b1;
        run_rsps(100);
        plan_on = 1'b0;
        drain();
        if (live.size() < 5) begin
            omr_log::error("ACK_NOTICE", $sformatf("%0d QPs left in ready-to-send", live.size()));
            return;
        end
        st = '{`OMR_QPS_ERROR, 3'(rng.range(4, 7)), `OMR_QPS_ERROR, `OMR_QPS_RTS};
        notice_round(live[0], live[1], live[2], live[3], st, reached);
        if (!reached) return;
        plan_on = 1'b1;
        run_rsps(300);
        ack_all();
        omr_log::info("ACK_NOTICE", $sformatf(
                      {
                          "%0d notices (%0d ending, %0d ending nothing), %0d ended jobs' events ",
                          "never taken, %0d drop pulses of them"
                      },
                      ports.n_notices,
                      model.n_notices_end,
                      model.n_notices_keep,
                      model.n_ended_evs,
                      model.n_ended_drops
                      ));
        if (model.n_notices_end != 3 || model.n_notices_keep != 5 || model.n_ended_evs < 3)
            omr_log::error("ACK_NOTICE", $sformatf(
                           "case not reached: %0d ending notices, %0d ending nothing, %0d %s",
                           model.n_notices_end,
                           model.n_notices_keep,
                           model.n_ended_evs,
                           "events ended (3, 5 and 3 expected)"
                           ));
    endtask

    protected task body_msn();
        msn_bad_pct = 10;
        body_random();
    endtask

    protected task body_merge();
        int unsigned n;
        n = 2000;
        void'($value$plusargs("rsps=%d", n));
        build_qps((nq < 6) ? nq : 6, 0);
        wait_reset();
        plan_pct      = 80;
        rsp_pct       = 90;
        fire_pct      = 2;
        ports.gap_pct = 0;
        plan_on       = 1'b1;
        run_rsps(n);
        ack_all();
    endtask

    // Sequence NAKs and timeouts without progress until the retry limit (fires_only: timeouts
    // only, over more rounds)
    protected task body_retry(bit fires_only);
        build_qps((nq < 16) ? nq : 16, 0);
        foreach (all[i]) all[i].line[42:40] = 3'(i % 4);  // retry limits 0 to 3
        wait_reset();
        foreach (all[i]) post(all[i], 3);
        drain();
        for (int k = 0; k < (fires_only ? 24 : 6); k++) begin
            foreach (all[i]) begin
                ack_qp p;
                p = all[i];
                if (p.errored) continue;
                if (!fires_only && rng.percent(50)) begin
                    ports.rsp_q.push_back(
                        ack_evt::make(p.qpn, ack_evt::E_NAK, p.peer_ub, p.msn_for(p.peer_ub), 5'd0
                        ));
                end else begin
                    ports.fire_q.push_back(ack_evt::make(p.qpn, ack_evt::E_FIRE_TO));
                end
            end
            drain();
        end
        ack_all();
    endtask

    protected task body_rnr();
        build_qps((nq < 16) ? nq : 16, 0);
        foreach (all[i]) all[i].line[46:44] = 3'((i % 2 == 0) ? 7 : i % 4);
        wait_reset();
        foreach (all[i]) post(all[i], 3);
        drain();
        for (int k = 0; k < 10; k++) begin
            foreach (all[i]) begin
                ack_qp p;
                p = all[i];
                if (p.errored) continue;
                ports.rsp_q.push_back(
                    ack_evt::make(
                    p.qpn, ack_evt::E_RNR, p.peer_ub, p.msn_for(p.peer_ub), 5'(rng.range(0, 31))));
            end
            drain();
            foreach (all[i]) begin
                if (!all[i].errored && rng.percent(60)) begin
                    ports.fire_q.push_back(ack_evt::make(all[i].qpn, ack_evt::E_FIRE_RNR));
                end
            end
            drain();
        end
        ack_all();
    endtask

    protected task body_remote();
        int unsigned n;
        n = 1500;
        void'($value$plusargs("rsps=%d", n));
        build_qps(nq, 0);
        wait_reset();
        remote_pct = 2;
        plan_on    = 1'b1;
        run_rsps(n);
        ack_all();
    endtask

    // Error state and flush with WQEs posted, then a later doorbell flushed again
    protected task body_flush();
        build_qps((nq < 24) ? nq : 24, 0);
        wait_reset();
        foreach (all[i]) begin
            repeat (rng.range(0, 4)) post(all[i], 4);
        end
        rsps_left = 0;
        for (int i = 0; i < 40; i++) begin
            ack_qp p;
            p = all[rng.range(0, all.size()-1)];
            ports.rsp_q.push_back(make_rsp(p));
        end
        drain();
        foreach (all[i]) begin
            if (i % 2 == 0) to_error(all[i], 8'(1 + rng.range(0, 8)));
        end
        drain();
        // later doorbells of the errored QPs (the segmenter reports qperr 3; its flush follows)
        foreach (all[i]) begin
            if (all[i].errored) begin
                repeat (rng.range(1, 3)) post(all[i], 4);
                flush_status[all[i].qpn] = `OMR_CQS_WR_FLUSH_ERR;
                flush_todo.push_back(all[i].qpn);
            end
        end
        drain();
        ack_all();
    endtask

    // An ACK and a fire of one QP presented in the same cycle
    protected task body_race();
        build_qps((nq < 12) ? nq : 12, 0);
        wait_reset();
        for (int k = 0; k < 60; k++) begin
            ack_qp p;
            p = all[rng.range(0, all.size()-1)];
            if (p.errored) continue;
            post(p, 2);
            repeat (rng.range(20, 60)) @(posedge clk_vif.clk);
            while (!ports.idle()) @(posedge clk_vif.clk);
            ports.rsp_q.push_back(make_rsp(p));
            ports.fire_q.push_back(
                ack_evt::make(p.qpn, rng.percent(80) ? ack_evt::E_FIRE_TO : ack_evt::E_FIRE_RNR));
            ports.pair_next = 1'b1;
            if (rng.percent(30)) begin
                ports.rsp_q.push_back(make_rsp(p));
            end
        end
        ack_all();
    endtask

    protected task body_axierr();
        build_qps((nq < 12) ? nq : 12, 0);
        wait_reset();
        foreach (all[i]) repeat (2) post(all[i], 3);
        drain();
        for (int i = 0; i < all.size(); i += 3) begin
            ack_qp p;
            p                 = all[i];
            mem.force_err_qpn = int'(p.qpn);
            model.rd_err(p.qpn);
            ports.rsp_q.push_back(
                ack_evt::make(p.qpn, ack_evt::E_ACK, 24'(p.sent_psn - 24'd1), p.msn_for(p.sent_psn)
                ));
            p.peer_ub = p.sent_psn;
            drain();
        end
        ack_all();
    endtask

    // Wait for the next context read of QP q accepted by the context port
    protected task wait_ctx_read(int unsigned q);
        do
            @(posedge clk_vif.clk);
        while (!(vif.ctx_req_valid && vif.ctx_req_ready && !vif.ctx_req_write &&
                 int'(vif.ctx_req_qpn) == q));
    endtask

    // A timer check must decide from a context read issued after it arrived. The QP has one WQE
    // outstanding; an ACK of all of it takes a job whose context read is held; while it is held
    // the segmenter's turn sends a second WQE (word 6 next_psn written) and ends with an arm the
    // wheel drops (the QP is linked); the wheel's visit then hands the QP here as a check. The
    // second WQE's packets are outstanding, so the check must leave the timer running and link
    // the QP (not stop it), and the check at the end of that link must find the timeout and
    // decide a replay.
    protected task body_chk_read();
        ack_qp              p;
        bit          [23:0] n0;
        bit          [23:0] n1;
        int unsigned        tmr0;
        int unsigned        rpl0;
        bit          [ 1:0] rseq0;
        ctx.lat_min = 200;
        void'($value$plusargs("chk_lat=%d", ctx.lat_min));
        ctx.lat_max   = ctx.lat_min;
        ctx.slow_pct  = 0;
        ctx.ready_pct = 100;
        ports.gap_pct = 0;
        build_qps(2, 0);
        p             = all[0];
        // retry limit 3, timeout code 3: k = 2, not long at either configuration
        p.line[42:40] = 3'd3;
        p.line[52:48] = 5'd3;
        wait_reset();
        post(p, 2);
        n0 = p.sent_psn;
        ports.rsp_q.push_back(ack_evt::make(p.qpn, ack_evt::E_ACK, 24'(n0 - 24'd1), p.msn_for(n0)));
        p.peer_ub = n0;
        wait_ctx_read(p.qpn);
        // the segmenter's turn: word 6 written while the ACK job's read is held
        repeat (8) @(posedge clk_vif.clk);
        do post(p, 2); while (p.sent_psn == n0);
        n1 = p.sent_psn;
        // the wheel's visit (the turn's arm was dropped: the QP was linked)
        repeat (8) @(posedge clk_vif.clk);
        tmr0 = model.n_tmr;
        ports.fire_q.push_back(ack_evt::make(p.qpn, ack_evt::E_FIRE_TO));
        drain();
        if (p.una_psn() != n0 || p.next_psn() != n1 || p.line[1017:1016] != 2'd1 ||
            model.n_tmr == tmr0) begin
            omr_log::error("ACK_CHK_STOPPED", $sformatf(
                           {
                               "QP %0d: after the check, una_psn %06h and next_psn %06h (expected ",
                               "%06h and %06h: PSNs outstanding), timer state %0d (expected 1 ",
                               "running), %0d link commands (expected 1): the check decided from ",
                               "a context read issued before it arrived"
                           },
                           p.qpn,
                           p.una_psn(),
                           p.next_psn(),
                           n0,
                           n1,
                           p.line[1017:1016],
                           model.n_tmr - tmr0
                           ));
        end else begin
            omr_log::info("TEST", $sformatf(
                          "QP %0d: the check kept the timer running with %06h..%06h outstanding",
                          p.qpn,
                          n0,
                          24'(n1 - 24'd1)
                          ));
            // the check at the end of that link: a timeout, a replay from una_psn
            rpl0  = model.n_replays;
            rseq0 = p.line[991:990];
            ports.fire_q.push_back(ack_evt::make(p.qpn, ack_evt::E_FIRE_TO));
            drain();
            if (model.n_replays != rpl0 + 1 || p.line[991:990] != 2'(rseq0 + 1)) begin
                omr_log::error("ACK_CHK_NO_REPLAY", $sformatf(
                               {
                                   "QP %0d: the check after the link decided %0d replays ",
                                   "(replay_seq %0d, was %0d): expected one timeout and replay"
                               },
                               p.qpn,
                               model.n_replays - rpl0,
                               p.line[991:990],
                               rseq0
                               ));
            end
        end
        ack_all();
    endtask

    protected task body_tput();
        int unsigned n;
        real         rate;
        ack_qp       ps   [$];
        build_qps((num_qp > 64) ? 256 : 63, 0);
        ctx.lat_min    = 8;
        ctx.lat_max    = 8;
        ctx.slow_pct   = 0;
        ctx.ready_pct  = 100;
        mem.lat_min    = 20;
        mem.lat_max    = 20;
        mem.ready_pct  = 100;
        mem.beat_pct   = 100;
        ports.gap_pct  = 0;
        ports.cqe_pct  = 100;
        ports.wake_pct = 100;
        ports.tmr_pct  = 100;
        ports.err_pct  = 100;
        wait_reset();
        foreach (all[i]) begin
            ack_wqe w;
            all[i].line[14:12] = 3'd1;  // a 64-byte Write is one packet
            post(all[i], 1);
        end
        repeat (20) @(posedge clk_vif.clk);
        foreach (all[i]) begin
            ack_qp p;
            p = all[i];
            ports.rsp_q.push_back(
                ack_evt::make(p.qpn, ack_evt::E_ACK, 24'(p.sent_psn - 24'd1), p.msn_for(p.sent_psn)
                ));
            p.peer_ub = p.sent_psn;
        end
        n = all.size();
        drain();
        rate = real'(ctx.last_wr_cycle - ports.first_rsp_cycle) / real'(n);
        void'(measure_target(
            "ack_rate",
            rate,
            "cycles",
            "<=",
            5.0,
            model.n_writes,
            n,
            "cycles per ACK across QPs, first ACK accepted to last write-back"
        ));
    endtask

    virtual function void final_check();
        int unsigned not_done;
        model.final_check();
        not_done = 0;
        foreach (all[i]) begin
            ack_qp p;
            p = all[i];
            if (p.line[2:0] != `OMR_QPS_RTS && !p.errored) continue;
            // a QP whose jobs a notice ended completes nothing more
            if (model.ended.exists(p.qpn)) continue;
            // everything posted completed: released (live) or flushed (errored)
            if (p.sq_done() != p.post_idx) begin
                not_done++;
                if (not_done <= 5) begin
                    omr_log::error("ACK_END", $sformatf(
                                   {
                                       "QP %0d%s: sq_done %04h, %0d WQEs posted up to %04h; ",
                                       "una_psn %06h, sent %06h"
                                   },
                                   p.qpn,
                                   p.errored ? " (errored)" : "",
                                   p.sq_done(),
                                   p.n_posted,
                                   p.post_idx,
                                   p.una_psn(),
                                   p.sent_psn
                                   ));
                end
            end else if (!p.errored && p.una_psn() != p.sent_psn) begin
                omr_log::error(
                    "ACK_END", $sformatf(
                    "QP %0d: una_psn %06h, all sent up to %06h", p.qpn, p.una_psn(), p.sent_psn));
            end
        end
        // MSN check: none with correct MSNs; with wrong ones at least the writing jobs the model
        // found, at most one per response sent with a wrong MSN (jobs that write nothing check
        // too, and which response sets a merged job's boundary depends on timing)
        if (ports.evt_count[5] < model.n_msn_bad || ports.evt_count[5] > n_msn_wrong) begin
            omr_log::error("ACK_EVT_MSN", $sformatf(
                           {
                               "evt 5 (MSN check failed) counted %0d: writing jobs with a wrong ",
                               "MSN %0d, responses with a wrong MSN %0d"
                           },
                           ports.evt_count[5],
                           model.n_msn_bad,
                           n_msn_wrong
                           ));
        end
        if (ports.evt_count[6] != model.n_replays) begin
            omr_log::error("ACK_EVT_REPLAY", $sformatf(
                           "evt 6 (replay) counted %0d, the model's replays %0d",
                           ports.evt_count[6],
                           model.n_replays
                           ));
        end
        // jobs a QP notice ended may be recorded as drops (at most one per event they held)
        if (ports.evt_count[3] < model.n_drop_total ||
            ports.evt_count[3] > model.n_drop_total + model.n_ended_evs) begin
            omr_log::error("ACK_EVT_DROP", $sformatf(
                           "evt 3 counted %0d, %0d drop reports (and %0d events of ended jobs)",
                           ports.evt_count[3],
                           model.n_drop_total,
                           model.n_ended_evs
                           ));
        end
        if (ports.evt_count[4] != model.n_released + model.n_flushed) begin
            omr_log::error("ACK_EVT_REL", $sformatf(
                           "evt 4 counted %0d, %0d released + %0d flushed",
                           ports.evt_count[4],
                           model.n_released,
                           model.n_flushed
                           ));
        end
        omr_log::info("TEST", $sformatf(
                      {
                          "%0d writes (%0d jobs of several events, %0d with a response and a ",
                          "fire), %0d WQEs released, %0d flushed, %0d CQEs, %0d wakes (%0d kick), ",
                          "%0d timer ",
                          "commands (%0d RNR waits), %0d qperr (6: %0d retry, 7: %0d RNR), %0d ",
                          "replays (%0d timeouts with the replay pending), %0d capped, ",
                          "%0d una_psn wraps, %0d MSN mismatches, %0d drops, ",
                          "%0d flushes, %0d re-reads (%0d segments, %0d with err), %0d paired ",
                          "ACK+fire, input held %0d/%0d cycles"
                      },
                      model.n_writes,
                      model.n_jobs_multi,
                      model.n_jobs_fire_ack,
                      model.n_released,
                      model.n_flushed,
                      model.n_cqes,
                      model.n_wakes,
                      model.n_kicks,
                      model.n_tmr,
                      model.n_rnr_wait,
                      model.n_qperr,
                      model.n_retry_exh,
                      model.n_rnr_exh,
                      model.n_replays,
                      model.n_tpend,
                      model.n_capped,
                      model.n_wrap,
                      model.n_msn_bad,
                      model.n_drop_total,
                      n_flush_sent,
                      mem.n_req,
                      mem.n_segs,
                      mem.n_err_req,
                      ports.n_pairs,
                      ports.n_hdr_held,
                      ports.n_fire_held
                      ));
        case (mode)
            "merge":
            if (model.n_jobs_multi == 0)
                omr_log::error("ACK_NOT_REACHED", "no job held two or more events");
            "retry":
            if (model.n_retry_exh == 0 || model.n_replays == 0)
                omr_log::error("ACK_NOT_REACHED", "no retry exhaustion or no replay");
            "pending":
            if (model.n_retry_exh == 0 || model.n_tpend == 0)
                omr_log::error("ACK_NOT_REACHED",
                               "no retry exhaustion or no timeout with the replay pending");
            "rnr":
            if (model.n_rnr_exh == 0 || model.n_rnr_wait < 8)
                omr_log::error("ACK_NOT_REACHED", "no RNR exhaustion or few RNR waits");
            "remote":
            if (!model.qperr_by_status.exists(
                    9
                ) || !model.qperr_by_status.exists(
                    4
                ) || !model.qperr_by_status.exists(
                    5
                ))
                omr_log::error("ACK_NOT_REACHED", "not every remote NAK's QP error reached");
            "flush":
            if (model.n_flushed == 0 || n_flush_sent == 0)
                omr_log::error("ACK_NOT_REACHED", "no WQE flushed");
            "race":
            if (ports.n_pairs == 0 || model.n_jobs_fire_ack == 0)
                omr_log::error("ACK_NOT_REACHED", "no ACK and fire together, or never merged");
            "axierr":
            if (!model.qperr_by_status.exists(8))
                omr_log::error("ACK_NOT_REACHED", "no qperr 8 after a re-read error");
            "msn": if (model.n_msn_bad == 0) omr_log::error("ACK_NOT_REACHED", "no MSN mismatch");
            "wrap", "random":
            if (model.n_wrap == 0 || model.n_released == 0 || model.n_replays == 0)
                omr_log::error("ACK_NOT_REACHED", "no una_psn wrap, release or replay");
            default: ;
        endcase
    endfunction
endclass
