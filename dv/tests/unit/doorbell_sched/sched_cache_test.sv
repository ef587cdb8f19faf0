// sched_cache_test: the class cache of omr_doorbell_sched (scheduler document, "Class cache",
// "Rules per event", "Bypass" and "Interfaces": a context read only for a lookup that misses,
// a QP notice invalidates). One case per run, +test=cache_<case>:
//   hit      - a cached IDLE QP rung while others wait (frozen) is queued in its cached class with
//              no read; a cached QP in an idle scheduler is bypassed with its cached class, no
//              read; hits among lookups in flight: reads for the misses only, and every QP
//              enters its list in doorbell order; a wake of a cached PARKED QP: no read; a QP
//              notice for a PARKED QP does not use the cache (a read while others wait, the
//              bypass with class 0 in an idle scheduler);
//   miss     - after the init walk every QP misses (one read each, in its class); the turn done
//              fills (no read next time); a lookup result fills (it replaces the QP of another
//              tag in its entry, which then misses); a miss in an idle scheduler is bypassed
//              with class 0 and no read, and its turn done fills; a reset clears every entry;
//   conflict - QPs of one entry (equal low QPN bits, other tags) at the first, the last and a
//              random entry, the highest tag among them: each turn done or lookup result
//              replaces the other, each QP is read again after it was replaced and is always
//              queued in its own class; a QP of another entry keeps its class; a QP notice
//              invalidates the entry whatever QP it holds, a notice of another entry does not;
//   change   - firmware's class write with its notice: an IDLE cached QP is read again (or
//              bypassed with class 0) and served in the new class; a turn that read word 0
//              before the write fills the old class, the QP is queued once more in it (also a
//              turn that re-queues), and after the first turn that starts after the write only
//              the new class is served; a lookup that read before the write: served once in the
//              old class, then the new; a PARKED QP whose class is written is queued by its
//              notice with a read, in the new class;
//   drr      - 16 QPs per class, quanta 4:8:12:24, classes cached wrong then written with their
//              notices; every turn ends DRAINED and the QP is rung again at once, so every
//              queueing is by lookup (hits, and at boot-25g misses of QPs sharing entries); the
//              classes of pairs of QPs swapped now and then under traffic. Every hand-out's class
//              is checked by the model (the class change rule's bound), the packet shares
//              against quantum / sum of quanta within DRR_TOL.
// Reads are counted at m_ctx_req with their QPNs; each directed step lets every event end before
// the next one starts, so the expected reads of a step are exact. Under traffic (every case) a
// read of a QP whose entry its own turn done filled, with no notice, no fill by another QP of
// the entry and no lookup response of one since (nor within CC_MARGIN cycles before that turn
// done), fails the run (SCHED_CC_READ).
class sched_cache_test extends sched_test;
    localparam longint unsigned CC_MARGIN = 64;  // cycles an event may wait before it takes effect

    string tcase;
    int unsigned none[$];  // an empty list of QPs
    int unsigned req_log[$];  // QPN of every class lookup read
    // per entry: the QP whose turn done filled it, with nothing since that may replace it
    bit mh_valid[];
    int unsigned mh_qpn[];
    longint unsigned mh_cycle[];
    longint unsigned idx_evt[];  // last notice or lookup response of another QP of the entry
    bit ring_again;  // cache_drr: ring every QP after its turn done
    int unsigned done_q[$];
    int unsigned n_cc_steps;
    int unsigned n_ring;

    function new(virtual omr_clk_if ci, virtual tb_sched_if vif, int unsigned num_qp,
                 int unsigned db_depth, int unsigned cc_entries, string tcase);
        super.new(ci, vif, num_qp, db_depth, cc_entries, {"sched_", tcase});
        this.tcase    = tcase;
        mh_valid      = new[cc_entries];
        mh_qpn        = new[cc_entries];
        mh_cycle      = new[cc_entries];
        idx_evt       = new[cc_entries];
        seg.log_turns = 1'b1;
        ring_again    = 1'b0;
        n_cc_steps    = 0;
        n_ring        = 0;
        foreach (mh_valid[i]) begin
            mh_valid[i] = 1'b0;
            idx_evt[i]  = 0;
        end
    endfunction

    protected function int unsigned cidx(int unsigned q);
        return q % cc_entries;
    endfunction

    // An event that may change entry e: the QP cached there is no longer known to be
    protected function void idx_event(int unsigned e);
        idx_evt[e]  = cycle;
        mh_valid[e] = 1'b0;
    endfunction

    protected virtual function void observe();
        if (vif.rst) begin
            foreach (mh_valid[i]) mh_valid[i] = 1'b0;
            seg.turn_log.delete();
            return;
        end
        // turn done taken in the last cycle (logged by the segmenter model): it fills its
        // entry, replacing any other QP; the fill is known to stand unless a notice or a
        // lookup response of the entry came within CC_MARGIN cycles before (it may take effect
        // after the turn done)
        while (seg.turn_log.size() != 0) begin
            sched_seg::turn_t t;
            int unsigned      e;
            t           = seg.turn_log.pop_front();
            e           = cidx(t.qpn);
            mh_valid[e] = idx_evt[e] + CC_MARGIN < t.taken;
            mh_qpn[e]   = t.qpn;
            mh_cycle[e] = t.taken;
            if (ring_again) done_q.push_back(t.qpn);
        end
        if (vif.qp_valid && vif.qp_ready) idx_event(cidx(int'(vif.qp_qpn)));
        if (vif.ctx_rsp_valid) begin
            int unsigned e;
            e = cidx(int'(vif.ctx_rsp_qpn));
            if (mh_qpn[e] != int'(vif.ctx_rsp_qpn)) idx_event(e);
        end
        if (vif.ctx_req_valid) begin
            int unsigned q;
            int unsigned e;
            q = int'(vif.ctx_req_qpn);
            e = cidx(q);
            req_log.push_back(q);
            if (mh_valid[e] && mh_qpn[e] == q) begin
                omr_log::error("SCHED_CC_READ", $sformatf(
                               {
                                   "class lookup read of QP %0d at cycle %0d: its turn done at ",
                                   "cycle %0d filled entry %0d, nothing replaced it since"
                               },
                               q,
                               cycle,
                               mh_cycle[e],
                               e
                               ));
            end
        end
    endfunction

    // ----- Helpers -----
    // Distinct QPs of distinct entries, none of an entry in `busy` (the entries are added)
    protected function void pick_fresh(int unsigned n, ref bit busy[int unsigned],
                                       ref int unsigned qs[$]);
        qs.delete();
        while (qs.size() < n) begin
            int unsigned q;
            q = rng.range(0, num_qp - 1);
            if (busy.exists(cidx(q))) continue;
            busy[cidx(q)] = 1'b1;
            qs.push_back(q);
        end
    endfunction

    protected function bit [15:0] next_pi(int unsigned q);
        return 16'(model.qp(q).latest + 16'd1);
    endfunction

    protected task freeze_on();
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
    endtask

    protected task freeze_off();
        vif.freeze <= 1'b0;
    endtask

    protected task set_lk_lat(int unsigned lo, int unsigned hi);
        vif.lk_lat_min = lo;
        vif.lk_lat_max = hi;
    endtask

    // The reads since mark must be exactly those of the QPs in exp (any order)
    protected function void expect_reads(int unsigned mark, int unsigned exp[$], string what);
        int unsigned got  [$];
        int unsigned want [$];
        string       gs;
        string       ws;
        bit          same;
        for (int unsigned i = mark; i < req_log.size(); i++) got.push_back(req_log[i]);
        want = exp;
        got.sort();
        want.sort();
        same = got.size() == want.size();
        foreach (got[i]) if (same && got[i] != want[i]) same = 1'b0;
        gs = "";
        ws = "";
        foreach (got[i]) gs = {gs, $sformatf(" %0d", got[i])};
        foreach (want[i]) ws = {ws, $sformatf(" %0d", want[i])};
        n_cc_steps++;
        if (!same) begin
            omr_log::error("SCHED_CC_READS", $sformatf(
                           "%s: class lookup reads of QPs [%s ], expected [%s ]", what, gs, ws));
        end else omr_log::info("SCHED_CC", $sformatf("%s: reads [%s ] as expected", what, gs));
    endfunction

    // The next n hand-outs are the QPs qs, each once, at its latest producer index and in class
    // cls[i]; in the order of qs too if in_order
    protected task expect_set(int unsigned qs[$], bit [1:0] cls[$], bit in_order, string what);
        bit seen[int unsigned];
        for (int k = 0; k < qs.size(); k++) begin
            int unsigned    n;
            sched_seg::ho_t h;
            int             at;
            n = 0;
            while (seg.ho_log.size() == 0 && n < 200) begin
                @(posedge clk_vif.clk);
                n++;
            end
            if (seg.ho_log.size() == 0) begin
                omr_log::error("SCHED_NO_HANDOUT", $sformatf(
                               "%s: %0d of %0d hand-outs came", what, k, qs.size()));
                return;
            end
            h  = seg.ho_log.pop_front();
            at = -1;
            foreach (qs[i]) if (qs[i] == h.qpn) at = i;
            if (at < 0 || seen.exists(h.qpn) || (in_order && at != k)) begin
                string why;
                if (at < 0) why = "not expected";
                else if (seen.exists(h.qpn)) why = "twice";
                else why = $sformatf("expected QP %0d first", qs[k]);
                omr_log::error("SCHED_HANDOUT", $sformatf(
                               "%s: hand-out %0d is QP %0d (%s)", what, k, h.qpn, why));
                continue;
            end
            seen[h.qpn] = 1'b1;
            if (h.pi != model.qp(h.qpn).latest || h.cls != cls[at]) begin
                omr_log::error("SCHED_HANDOUT", $sformatf(
                               "%s: QP %0d handed out at index %0d class %0d, expected %0d class %0d",
                               what,
                               h.qpn,
                               h.pi,
                               h.cls,
                               model.qp(
                                   h.qpn
                               ).latest,
                               cls[at]
                               ));
            end
        end
    endtask

    protected task expect_one(int unsigned q, bit [1:0] cls, string what);
        expect_ho(q, model.qp(q).latest, int'(cls), 200, what);
    endtask

    // Make an IDLE QP's class cached: one turn through the bypass (idle scheduler), whose turn
    // done fills its entry with the context's class
    protected task warm(int unsigned q);
        db(q, next_pi(q));
        expect_ho(q, model.qp(q).latest, -1, 60, $sformatf("warm QP %0d", q));
        finish(q);
        repeat (8) @(posedge clk_vif.clk);
    endtask

    // Doorbells of qs while frozen; after `settle` cycles the reads must be those of rd; then
    // unfrozen, the QPs are handed out in their classes cls (in order if in_order) and end
    // their turns (turn done in the order of qs)
    protected task frozen_round(int unsigned qs[$], bit [1:0] cls[$], int unsigned rd[$],
                                bit in_order, int unsigned settle, string what);
        int unsigned mark;
        freeze_on();
        mark = req_log.size();
        foreach (qs[i]) db(qs[i], next_pi(qs[i]));
        repeat (settle) @(posedge clk_vif.clk);
        expect_reads(mark, rd, what);
        freeze_off();
        expect_set(qs, cls, in_order, what);
        foreach (qs[i]) finish(qs[i]);
        repeat (8) @(posedge clk_vif.clk);
    endtask

    // ----- Cases -----
    protected task case_hit();
        bit                busy [int unsigned];
        int unsigned       h    [$];
        int unsigned       m    [$];
        int unsigned       h2   [$];
        int unsigned       mark;
        int unsigned       q;
        bit          [1:0] hc   [$];
        pick_fresh(4, busy, h);
        hc = {2'd1, 2'd2, 2'd3, 2'd0};
        foreach (h[i]) qpcfg(h[i], hc[i]);
        foreach (h[i]) warm(h[i]);
        frozen_round(h, hc, none, 1'b0, 30, "hit: cached IDLE QPs rung while frozen");
        foreach (h[i]) begin
            mark = req_log.size();
            db(h[i], next_pi(h[i]));
            expect_one(h[i], hc[i], "hit: bypass of a cached QP carries its cached class");
            expect_reads(mark, none, "hit: bypass of a cached QP");
            finish(h[i]);
        end
        // hits among lookups in flight: reads of the misses only, list order = doorbell order
        pick_fresh(2, busy, m);
        pick_fresh(2, busy, h2);
        foreach (m[i]) qpcfg(m[i], 2'd2);
        foreach (h2[i]) begin
            qpcfg(h2[i], 2'd2);
            warm(h2[i]);
        end
        set_lk_lat(60, 60);
        frozen_round({m[0], h2[0], m[1], h2[1]}, {2'd2, 2'd2, 2'd2, 2'd2}, {m[0], m[1]}, 1'b1, 120,
                     "hit: hits among lookups in flight");
        set_lk_lat(3, 10);
        // a wake of a cached PARKED QP
        q = h[0];
        db(q, next_pi(q));
        expect_one(q, hc[0], "hit: bypass before parking");
        turn(q, model.qp(q).latest, 1, `OMR_TURN_WINDOW);
        expect_none(40, "hit: parked");
        freeze_on();
        mark = req_log.size();
        wake(q);
        repeat (30) @(posedge clk_vif.clk);
        expect_reads(mark, none, "hit: wake of a cached PARKED QP");
        freeze_off();
        expect_one(q, hc[0], "hit: wake of a cached PARKED QP, its cached class");
        finish(q);
        // a QP notice for a PARKED QP does not use the cache: a read while frozen ...
        q = h[1];
        db(q, next_pi(q));
        expect_one(q, hc[1], "hit: bypass before parking");
        turn(q, model.qp(q).latest, 1, `OMR_TURN_WINDOW);
        expect_none(40, "hit: parked");
        freeze_on();
        mark = req_log.size();
        drv.notice(q);
        wait_drv();
        repeat (30) @(posedge clk_vif.clk);
        expect_reads(mark, {q}, "hit: QP notice of a cached PARKED QP, frozen");
        freeze_off();
        expect_one(q, hc[1], "hit: QP notice of a PARKED QP, class read");
        finish(q);
        // ... the bypass with class 0 in an idle scheduler; its turn done fills again
        q = h[2];
        db(q, next_pi(q));
        expect_one(q, hc[2], "hit: bypass before parking");
        turn(q, model.qp(q).latest, 1, `OMR_TURN_WINDOW);
        expect_none(40, "hit: parked");
        mark = req_log.size();
        drv.notice(q);
        wait_drv();
        expect_one(q, 2'd0, "hit: QP notice of a PARKED QP, idle scheduler: bypass with class 0");
        expect_reads(mark, none, "hit: QP notice of a PARKED QP, idle scheduler");
        finish(q);
        frozen_round({q}, {hc[2]}, none, 1'b0, 30, "hit: filled by the turn after the notice");
    endtask

    // A QP of entry cidx(q) with another tag, not in `not_q`
    protected function int unsigned other_tag(int unsigned q, int unsigned not_q[$]);
        int unsigned tags;
        int unsigned x;
        bit          clash;
        tags = num_qp / cc_entries;
        do begin
            x     = cidx(q) + cc_entries * rng.range(0, tags - 1);
            clash = x == q;
            foreach (not_q[i]) if (not_q[i] == x) clash = 1'b1;
        end while (clash);
        return x;
    endfunction

    protected task case_miss();
        bit                busy [int unsigned];
        int unsigned       q    [$];
        bit          [1:0] c    [$];
        int unsigned       x;
        bit          [1:0] cx;
        int unsigned       mark;
        pick_fresh(6, busy, q);
        foreach (q[i]) c.push_back(2'(i));
        x  = other_tag(q[0], q);
        cx = 2'(c[0] + 2'd1);
        qpcfg(x, cx);
        foreach (q[i]) qpcfg(q[i], c[i]);
        frozen_round(q, c, q, 1'b0, 40, "miss: nothing cached after the init walk");
        frozen_round(q, c, none, 1'b0, 40, "miss: filled by the turn done");
        // a lookup result fills: x's result replaces q[0] in their entry
        freeze_on();
        mark = req_log.size();
        db(x, next_pi(x));
        repeat (40) @(posedge clk_vif.clk);
        expect_reads(mark, {x}, "miss: QP of another tag in a filled entry");
        db(q[0], next_pi(q[0]));
        repeat (40) @(posedge clk_vif.clk);
        expect_reads(mark, {x, q[0]}, "miss: replaced by the lookup result of another tag");
        freeze_off();
        expect_set({x, q[0]}, {cx, c[0]}, 1'b0, "miss: lookup results in their classes");
        finish(x);
        finish(q[0]);
        repeat (8) @(posedge clk_vif.clk);
        // a miss in an idle scheduler: the bypass with class 0, no read; its turn done fills
        mark = req_log.size();
        db(x, next_pi(x));
        expect_one(x, 2'd0, "miss: bypass of a QP not cached carries class 0");
        expect_reads(mark, none, "miss: bypass of a QP not cached");
        finish(x);
        frozen_round({x}, {cx}, none, 1'b0, 30, "miss: filled by the bypassed turn's turn done");
        // a reset clears every entry
        frozen_round(q, c, {q[0]}, 1'b0, 40, "miss: before the reset");
        clk_vif.pulse_reset(4);
        @(posedge clk_vif.clk);
        while (vif.rst) @(posedge clk_vif.clk);
        model.reset();
        drv.flush();
        seg.flush();
        while (!vif.init_done) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
        foreach (q[i]) model.on_cfg(q[i], c[i], cycle);  // the context outlives the reset
        model.on_cfg(x, cx, cycle);
        frozen_round(q, c, q, 1'b0, 40, "miss: nothing cached after a reset");
        frozen_round(q, c, none, 1'b0, 40, "miss: filled again after the reset");
    endtask

    protected task case_conflict();
        bit          busy [int unsigned];
        int unsigned base [$];
        int unsigned u    [$];
        int unsigned tags;
        tags               = num_qp / cc_entries;
        // entries 0, CC-1 and a random one; a QP of yet another entry beside them
        busy[0]            = 1'b1;
        busy[cc_entries-1] = 1'b1;
        base               = {0, cc_entries - 1};
        begin
            int unsigned r[$];
            pick_fresh(1, busy, r);
            base.push_back(cidx(r[0]));
        end
        pick_fresh(1, busy, u);
        qpcfg(u[0], 2'd1);
        foreach (base[g]) begin
            int unsigned a;
            int unsigned b;
            int unsigned d;
            int unsigned mark;
            string       gn;
            gn = $sformatf("conflict (entry %0d)", base[g]);
            // three tags of the entry, the highest tag in the second group
            if (g == 1) begin
                b = base[g] + cc_entries * (tags - 1);
                a = other_tag(b, none);
            end else begin
                a = base[g] + cc_entries * rng.range(0, tags - 1);
                b = other_tag(a, none);
            end
            d = other_tag(a, {b});
            qpcfg(a, 2'd1);
            qpcfg(b, 2'd2);
            qpcfg(d, 2'd3);
            warm(u[0]);
            warm(a);
            warm(b);
            // b's turn done replaced a; a's lookup result then replaces b; u keeps its class
            freeze_on();
            mark = req_log.size();
            db(a, next_pi(a));
            repeat (40) @(posedge clk_vif.clk);
            db(b, next_pi(b));
            db(u[0], next_pi(u[0]));
            repeat (40) @(posedge clk_vif.clk);
            expect_reads(mark, {a, b}, {gn, ": each replaced by the other"});
            freeze_off();
            expect_set({a, b, u[0]}, {2'd1, 2'd2, 2'd1}, 1'b0, {gn, ": each in its class"});
            finish(b);
            finish(a);
            finish(u[0]);
            repeat (8) @(posedge clk_vif.clk);
            // the last turn done (a's) holds the entry
            freeze_on();
            mark = req_log.size();
            db(a, next_pi(a));
            repeat (30) @(posedge clk_vif.clk);
            expect_reads(mark, none, {gn, ": the last turn done's QP hits"});
            db(b, next_pi(b));
            repeat (40) @(posedge clk_vif.clk);
            expect_reads(mark, {b}, {gn, ": the other misses"});
            freeze_off();
            expect_set({a, b}, {2'd1, 2'd2}, 1'b0, {gn, ": hit and miss in their classes"});
            finish(a);
            finish(b);
            repeat (8) @(posedge clk_vif.clk);
            // three QPs of the entry in a row: each lookup result replaces the one before
            freeze_on();
            mark = req_log.size();
            db(d, next_pi(d));
            repeat (40) @(posedge clk_vif.clk);
            db(a, next_pi(a));
            repeat (40) @(posedge clk_vif.clk);
            db(b, next_pi(b));
            repeat (40) @(posedge clk_vif.clk);
            expect_reads(mark, {d, a, b}, {gn, ": three tags in a row"});
            freeze_off();
            expect_set({d, a, b}, {2'd3, 2'd1, 2'd2}, 1'b0, {gn, ": three tags in their classes"});
            finish(d);
            finish(b);
            finish(a);
            repeat (8) @(posedge clk_vif.clk);
            // a QP notice of b (IDLE, not cached) invalidates the entry a holds
            drv.notice(b);
            wait_drv();
            repeat (8) @(posedge clk_vif.clk);
            frozen_round({a}, {2'd1}, {a}, 1'b0, 40, {gn, ": notice of another tag invalidates"});
            // a QP notice of another entry does not
            drv.notice(u[0]);
            wait_drv();
            repeat (8) @(posedge clk_vif.clk);
            frozen_round({a}, {2'd1}, none, 1'b0, 30, {gn, ": notice of another entry"});
        end
    endtask

    protected task case_change();
        bit          busy [int unsigned];
        int unsigned q    [$];
        int unsigned mark;
        pick_fresh(5, busy, q);
        // an IDLE cached QP: read again after the write, then cached in the new class
        qpcfg(q[0], 2'd1);
        warm(q[0]);
        qpcfg(q[0], 2'd3);
        frozen_round({q[0]}, {2'd3}, {q[0]}, 1'b0, 30, "change: IDLE cached QP, frozen");
        frozen_round({q[0]}, {2'd3}, none, 1'b0, 30, "change: the new class cached");
        // the same in an idle scheduler: bypassed with class 0, its turn done caches the new class
        qpcfg(q[0], 2'd2);
        mark = req_log.size();
        db(q[0], next_pi(q[0]));
        expect_one(q[0], 2'd0, "change: IDLE cached QP, idle scheduler: bypass with class 0");
        expect_reads(mark, none, "change: IDLE cached QP, idle scheduler");
        finish(q[0]);
        frozen_round({q[0]}, {2'd2}, none, 1'b0, 30, "change: cached by the bypassed turn");
        // a write during a turn that read word 0 before it: the turn done caches the old class,
        // the QP is queued once more in it; the turn after it reads the new class
        qpcfg(q[1], 2'd1);
        warm(q[1]);
        db(q[1], next_pi(q[1]));
        expect_one(q[1], 2'd1, "change: turn before the write");
        qpcfg(q[1], 2'd2);
        repeat (8) @(posedge clk_vif.clk);
        turn(q[1], model.qp(q[1]).latest, 1, `OMR_TURN_DRAINED, 1);
        repeat (8) @(posedge clk_vif.clk);
        frozen_round({q[1]}, {2'd1}, none, 1'b0, 30,
                     "change: the old class filled by a turn that read it before the write");
        frozen_round({q[1]}, {2'd2}, none, 1'b0, 30,
                     "change: new class after the first turn that started after the write");
        // the same with turns that re-queue (TOKENS): in the turn's class each time
        qpcfg(q[2], 2'd0);
        warm(q[2]);
        db(q[2], next_pi(q[2]));
        expect_one(q[2], 2'd0, "change: turn before the write (re-queue)");
        qpcfg(q[2], 2'd3);
        repeat (8) @(posedge clk_vif.clk);
        turn(q[2], model.qp(q[2]).latest, 1, `OMR_TURN_TOKENS, 0);
        expect_one(q[2], 2'd0, "change: re-queued in the class its turn read before the write");
        turn(q[2], model.qp(q[2]).latest, 1, `OMR_TURN_TOKENS);
        expect_one(q[2], 2'd3, "change: re-queued in the new class by the next turn");
        finish(q[2]);
        frozen_round({q[2]}, {2'd3}, none, 1'b0, 30, "change: new class cached (re-queue)");
        // a lookup that read word 0 before the write: served once in the old class
        qpcfg(q[3], 2'd1);
        set_lk_lat(80, 80);
        freeze_on();
        mark = req_log.size();
        db(q[3], next_pi(q[3]));
        repeat (10) @(posedge clk_vif.clk);
        expect_reads(mark, {q[3]}, "change: lookup before the write");
        qpcfg(q[3], 2'd2);
        repeat (100) @(posedge clk_vif.clk);
        freeze_off();
        expect_one(q[3], 2'd1, "change: queued by a lookup that read before the write");
        set_lk_lat(3, 10);
        finish(q[3]);
        frozen_round({q[3]}, {2'd2}, none, 1'b0, 30, "change: new class after its next turn");
        // a PARKED QP whose class is written: its notice queues it with a read, in the new class
        qpcfg(q[4], 2'd1);
        warm(q[4]);
        db(q[4], next_pi(q[4]));
        expect_one(q[4], 2'd1, "change: turn before parking");
        turn(q[4], model.qp(q[4]).latest, 1, `OMR_TURN_WINDOW);
        expect_none(40, "change: parked");
        freeze_on();
        mark = req_log.size();
        qpcfg(q[4], 2'd3);
        repeat (30) @(posedge clk_vif.clk);
        expect_reads(mark, {q[4]}, "change: notice of a PARKED QP");
        freeze_off();
        expect_one(q[4], 2'd3, "change: PARKED QP queued by its notice in the new class");
        finish(q[4]);
        frozen_round({q[4]}, {2'd3}, none, 1'b0, 30, "change: new class cached (parked)");
    endtask

    protected task case_drr(int unsigned warm_turns, int unsigned turns);
        bit              busy    [int unsigned];
        int unsigned     qs      [$];
        longint unsigned p0      [4];
        longint unsigned p1      [4];
        longint unsigned tot;
        real             qsum;
        int unsigned     t0;
        int unsigned     r0;
        int unsigned     ring0;
        int unsigned     n_swap;
        bit              running;
        // enclosure-100g: 64 QPs of distinct entries; boot-25g: all 64 QPs, 8 to an entry
        if (cc_entries >= 64) pick_fresh(64, busy, qs);
        else for (int unsigned q = 0; q < 64; q++) qs.push_back(q);
        set_quanta(16'd4, 16'd8, 16'd12, 16'd24);
        // cached in the wrong classes, then written with their notices
        foreach (qs[i]) qpcfg(qs[i], 2'(3 - i % 4));
        foreach (qs[i]) warm(qs[i]);
        foreach (qs[i]) qpcfg(qs[i], 2'(i % 4));
        model.check_class = 1'b1;
        freeze_on();
        foreach (qs[i]) db(qs[i], next_pi(qs[i]));
        repeat (100) @(posedge clk_vif.clk);
        seg.mode    = sched_seg::CYCLE;
        seg.lat_min = 2;
        seg.lat_max = 8;
        ring_again  = 1'b1;
        running     = 1'b1;
        n_swap      = 0;
        freeze_off();
        t0 = seg.n_turn;
        fork
            // ring each QP again after its turn done; swap the classes of two QPs now and then
            while (running) begin
                @(posedge clk_vif.clk);
                while (done_q.size() != 0) begin
                    int unsigned q;
                    q = done_q.pop_front();
                    drv.db(q, next_pi(q));
                    n_ring++;
                end
                if (rng.percent(1) && drv.cfg_q.size() == 0) begin
                    int unsigned i;
                    int unsigned j;
                    i = rng.range(0, qs.size() - 1);
                    j = rng.range(0, qs.size() - 1);
                    if (model.qp(qs[i]).cls != model.qp(qs[j]).cls) begin
                        bit [1:0] ci;
                        ci = model.qp(qs[i]).cls;
                        drv.cfg(qs[i], model.qp(qs[j]).cls);
                        drv.cfg(qs[j], ci);
                        n_swap++;
                    end
                end
            end
        join_none
        while (seg.n_turn < t0 + warm_turns) @(posedge clk_vif.clk);
        foreach (p0[c]) p0[c] = model.pkts_by_class[c];
        t0    = seg.n_turn;
        r0    = req_log.size();
        ring0 = n_ring;
        while (seg.n_turn < t0 + turns) @(posedge clk_vif.clk);
        foreach (p1[c]) p1[c] = model.pkts_by_class[c] - p0[c];
        r0         = req_log.size() - r0;
        ring0      = n_ring - ring0;
        ring_again = 1'b0;
        running    = 1'b0;
        done_q.delete();
        seg.mode = sched_seg::DRAIN;
        wait_quiet(100, 20000, "cache drr drain");
        seg.ho_log.delete();
        model.check_class = 1'b0;
        $display("MEASURE sched_cc_reads %0d class lookup reads for %0d doorbells (%0d swaps)", r0,
                 ring0, n_swap);
        tot  = p1[0] + p1[1] + p1[2] + p1[3];
        qsum = real'(quanta[0] + quanta[1] + quanta[2] + quanta[3]);
        for (int c = 0; c < 4; c++) begin
            real   got;
            real   want;
            string verdict;
            got     = real'(p1[c]) / real'(tot);
            want    = real'(quanta[c]) / qsum;
            verdict = (got - want <= DRR_TOL && want - got <= DRR_TOL) ? "met" : "MISSED";
            $display("%s", $sformatf(
                               {"MEASURE sched_cc_drr_share class %0d quantum %0d: %0.4f of %0d ",
                                "packets, DRR %0.4f, tolerance %0.2f : %s"}, c, quanta[c], got,
                                   tot, want, DRR_TOL, verdict));
            if (got - want > DRR_TOL || want - got > DRR_TOL) begin
                omr_log::error("SCHED_DRR", $sformatf(
                               "class %0d share %0.4f, DRR formula %0.4f (tolerance %0.2f)",
                               c,
                               got,
                               want,
                               DRR_TOL
                               ));
            end
        end
        seg.mode    = sched_seg::MANUAL;
        seg.lat_min = 2;
        seg.lat_max = 10;
        set_quanta(16'd8, 16'd8, 16'd8, 16'd8);
    endtask

    virtual task body();
        fork
            tick();
        join_none
        vif.enable  <= 1'b1;
        vif.freeze  <= 1'b0;
        vif.quantum <= {4{16'd8}};
        wait_init();
        case (tcase)
            "cache_hit": case_hit();
            "cache_miss": case_miss();
            "cache_conflict": case_conflict();
            "cache_change": case_change();
            "cache_drr": case_drr(200, 3000);
            default: omr_log::error("SCHED_CC_CASE", $sformatf("unknown case +test=%s", tcase));
        endcase
        expect_none(100, {tcase, ": idle at the end"});
    endtask

    virtual function void final_check();
        int unsigned walk;
        int unsigned walks;
        walk  = num_qp / 8;
        walks = (tcase == "cache_miss") ? 2 : 1;
        foreach (init_walks[i]) begin
            $display("MEASURE sched_init_walk %0d cycles (specified NUM_QP / 8 = %0d, walk %0d)",
                     init_walks[i], walk, i);
            if (init_walks[i] < walk || init_walks[i] > walk + 2) begin
                omr_log::error(
                    "SCHED_INIT", $sformatf(
                    "init walk %0d cycles, specified %0d (tolerance +2)", init_walks[i], walk));
            end
        end
        if (init_walks.size() != walks) begin
            omr_log::error("SCHED_INIT", $sformatf(
                           "%0d init walks seen, expected %0d", init_walks.size(), walks));
        end
        if (tcase != "cache_drr" && n_cc_steps == 0)
            omr_log::error("SCHED_CC_CASE", "no read count was checked");
        $display("MEASURE sched_cc %s: %0d read checks, %0d class lookup reads in all", tcase,
                 n_cc_steps, req_log.size());
        if (n_evt[0] != model.n_db || n_evt[2] != model.n_ho || n_evt[4] != model.n_turn) begin
            omr_log::error("SCHED_EVT", $sformatf(
                           {
                               "counter events differ from the accepted handshakes (doorbell %0d/",
                               "%0d, hand-out %0d/%0d, turn %0d/%0d)"
                           },
                           n_evt[0],
                           model.n_db,
                           n_evt[2],
                           model.n_ho,
                           n_evt[4],
                           model.n_turn
                           ));
        end
    endfunction
endclass
