// sched_test: unit test of omr_doorbell_sched (scheduler document: QP states, rules per event,
// arbitration, hand-out, freeze and step, latency; architecture document: doorbell, turn done
// reasons, wake). The register-file side (sched_drv) and the segmenter (sched_seg) are models;
// every hand-out is checked by the reference model (sched_model). Each class write is followed
// by the QP's notice, as firmware's QP command sends it. Phases:
//   init     - the init walk: cycles from reset to init_done against NUM_QP / 8;
//   latency  - doorbell for an idle QP with every list empty to m_sched_valid, printed;
//   rules    - each turn-done reason, plain, with a doorbell during the turn and with a wake
//              during the turn: re-queued (handed out again), idle (nothing until the next
//              doorbell) or parked (a doorbell does not queue it, a wake does);
//   wake     - a wake for an idle QP and for a queued QP is ignored;
//   coalesce - several doorbells for a queued QP: one hand-out with the latest index;
//   order    - round-robin within a class, re-queue at the tail, class writes (in a turn:
//              next queueing in the new class; while queued: the old list's class);
//   freeze   - nothing handed out while frozen; one hand-out per step, in list order, also
//              with a hand-out offered before the freeze;
//   enable   - cfg_enable 0: doorbells and turn done still taken, nothing handed out;
//   drr      - four classes, unequal quanta, 8 QPs each always backlogged, turns of 1 to 8
//              packets: packet shares against quantum / sum of quanta, within DRR_TOL; list
//              order within each class;
//   zero     - a class with quantum 0 waits while another class has QPs ready, then is served;
//   random   - doorbells, wakes, class writes and every turn-done reason with back-pressure,
//              then a drain: every QP whose producer index moved was handed out with its
//              latest index (no doorbell lost);
//   reset    - a reset under random traffic, the init walk again, random traffic and drain.
// At the end the counter events (doorbells, hand-outs, turn done) are compared with the counts.
class sched_test extends omr_test;
    localparam real DRR_TOL = 0.02;  // absolute share tolerance (see phase_drr)
    localparam int unsigned LAT_TARGET = 4;  // doorbell to hand-out, cycles (stated figure)

    virtual tb_sched_if vif;
    int unsigned num_qp;
    int unsigned db_depth;
    int unsigned cc_entries;  // class cache entries (CLS_CACHE_ENTRIES)
    sched_model model;
    sched_drv drv;
    sched_seg seg;
    longint unsigned cycle;
    int unsigned n_evt[8];
    bit [15:0] quanta[4];
    int unsigned init_cnt;
    bit init_counting;
    int unsigned init_walks[$];
    int unsigned lat[$];
    int unsigned used[$];  // QPs used by the random phases
    bit stop_traffic;
    int unsigned n_ctx_req;  // class lookup reads at the context cache client port
    int unsigned n_ctx_rsp;

    function new(virtual omr_clk_if ci, virtual tb_sched_if vif, int unsigned num_qp,
                 int unsigned db_depth, int unsigned cc_entries, string name = "sched_test");
        super.new(name, ci, 2000000);
        this.vif        = vif;
        this.num_qp     = num_qp;
        this.db_depth   = db_depth;
        this.cc_entries = cc_entries;
        n_ctx_req       = 0;
        n_ctx_rsp       = 0;
        model           = new("model", num_qp, db_depth);
        drv             = new("drv", vif, model);
        seg             = new("seg", vif, model);
        cycle           = 0;
        init_cnt        = 0;
        init_counting   = 1'b0;
        foreach (n_evt[i]) n_evt[i] = 0;
        foreach (quanta[c]) quanta[c] = 16'd8;
    endfunction

    protected task tick();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            drv.cycle = cycle;
            seg.cycle = cycle;
            if (vif.rst) begin
                init_cnt      = 0;
                init_counting = 1'b1;
                foreach (n_evt[i]) n_evt[i] = 0;
                n_ctx_req = 0;
                n_ctx_rsp = 0;
                model.clear_counts();
            end else begin
                if (init_counting && !vif.init_done) init_cnt++;
                else if (init_counting) begin
                    init_counting = 1'b0;
                    init_walks.push_back(init_cnt);
                end
                for (int b = 0; b < 8; b++) if (vif.evt[b]) n_evt[b]++;
                if (vif.ctx_req_valid) n_ctx_req++;
                if (vif.ctx_rsp_valid) n_ctx_rsp++;
            end
            observe();
            drv.sample();
            seg.sample();
            drv.drive();
            seg.drive();
        end
    endtask

    // Called every cycle before the handshakes of the last cycle are passed on (a derived test
    // looks at the ports here)
    protected virtual function void observe();
    endfunction

    // ----- Helpers -----
    protected task set_quanta(bit [15:0] q0, bit [15:0] q1, bit [15:0] q2, bit [15:0] q3);
        quanta = '{q0, q1, q2, q3};
        vif.quantum <= {q3, q2, q1, q0};
        @(posedge clk_vif.clk);
    endtask

    protected task wait_drv();
        while (!drv.idle()) @(posedge clk_vif.clk);
    endtask

    protected task db(int unsigned q, bit [15:0] pi);
        drv.db(q, pi);
        wait_drv();
    endtask

    protected task wake(int unsigned q);
        drv.wake(q);
        wait_drv();
    endtask

    protected task qpcfg(int unsigned q, bit [1:0] cls);
        drv.cfg(q, cls);
        wait_drv();
    endtask

    protected task turn(int unsigned q, bit [15:0] sq_next, int unsigned pkts, bit [2:0] reason,
                        int force_cls = -1);
        seg.turn(q, sq_next, pkts, reason, force_cls);
        while (!seg.idle()) @(posedge clk_vif.clk);
    endtask

    // End a QP's turn with nothing left: it goes IDLE
    protected task finish(int unsigned q);
        turn(q, model.qp(q).latest, 1, `OMR_TURN_DRAINED);
    endtask

    // The next hand-out, within `max_wait` cycles: QP q with producer index pi (and class cls
    // unless negative)
    protected task expect_ho(int unsigned q, bit [15:0] pi, int cls, int unsigned max_wait,
                             string what);
        int unsigned n;
        n = 0;
        while (seg.ho_log.size() == 0 && n < max_wait) begin
            @(posedge clk_vif.clk);
            n++;
        end
        if (seg.ho_log.size() == 0) begin
            omr_log::error(
                "SCHED_NO_HANDOUT", $sformatf(
                "%s: QP %0d (index %0d) not handed out within %0d cycles", what, q, pi, max_wait));
            return;
        end
        begin
            sched_seg::ho_t h;
            h = seg.ho_log.pop_front();
            if (h.qpn != q || h.pi != pi || (cls >= 0 && h.cls != 2'(cls))) begin
                omr_log::error("SCHED_HANDOUT", $sformatf(
                               {
                                   "%s: handed out QP %0d index %0d class %0d, ",
                                   "expected QP %0d index %0d%s"
                               },
                               what,
                               h.qpn,
                               h.pi,
                               h.cls,
                               q,
                               pi,
                               (cls >= 0) ? $sformatf(
                                   " class %0d", cls
                               ) : ""
                               ));
            end
        end
    endtask

    // No hand-out for n cycles; any that came is reported and its turn ended
    protected task expect_none(int unsigned n, string what);
        repeat (n) @(posedge clk_vif.clk);
        while (seg.ho_log.size() != 0) begin
            sched_seg::ho_t h;
            h = seg.ho_log.pop_front();
            omr_log::error("SCHED_UNEXPECTED", $sformatf(
                           "%s: QP %0d handed out (index %0d) at cycle %0d, none expected",
                           what,
                           h.qpn,
                           h.pi,
                           h.taken
                           ));
            if (seg.mode == sched_seg::MANUAL) finish(h.qpn);
        end
    endtask

    // Distinct QPs, none used by the directed phase before in this set
    protected function void pick_qps(int unsigned n, ref int unsigned qs[$]);
        int unsigned seen[int unsigned];
        qs.delete();
        while (qs.size() < n) begin
            int unsigned q;
            q = rng.range(0, num_qp - 1);
            if (seen.exists(q)) continue;
            seen[q] = 1;
            qs.push_back(q);
        end
    endfunction

    protected task wait_quiet(int unsigned n, int unsigned limit, string what);
        int unsigned quiet;
        int unsigned k;
        int unsigned last_ho;
        int unsigned last_turn;
        quiet = 0;
        k     = 0;
        while (quiet < n) begin
            last_ho   = seg.n_ho;
            last_turn = seg.n_turn;
            @(posedge clk_vif.clk);
            k++;
            if (!drv.idle() || !seg.idle() || seg.n_ho != last_ho || seg.n_turn != last_turn)
                quiet = 0;
            else quiet++;
            if (k == limit) begin
                omr_log::error(
                    "SCHED_HANG", $sformatf(
                    "%s: not quiet after %0d cycles (%0d turns owed)", what, k, seg.in_turn.size()
                    ));
                return;
            end
        end
    endtask

    // ----- Phases -----
    protected task phase_latency(int unsigned n);
        int unsigned qs[$];
        pick_qps(n, qs);
        foreach (qs[i]) begin
            bit [15:0] pi;
            pi = 16'(rng.next32());
            repeat (10) @(posedge clk_vif.clk);
            db(qs[i], pi);
            // cycle 0 is the doorbell handshake; the figure is to the first cycle with valid
            for (int k = 0; k < 30 && seg.ho_log.size() == 0; k++) @(posedge clk_vif.clk);
            if (seg.ho_log.size() != 0)
                lat.push_back(int'(seg.ho_log[0].offer - drv.last_db_cycle));
            expect_ho(qs[i], pi, 0, 30, "latency");
            finish(qs[i]);
        end
    endtask

    // Outcome of a turn done under the rules: 0 idle, 1 re-queued, 2 parked
    protected function int unsigned outcome(bit [2:0] r, int unsigned v);
        case (r)
            `OMR_TURN_TOKENS, `OMR_TURN_RETRY: return 1;
            `OMR_TURN_WINDOW: return (v == 2) ? 1 : 2;
            `OMR_TURN_STOPPED: return 0;
            default: return (v == 1 || v == 3) ? 1 : 0;  // BURST, DRAINED: work remains
        endcase
    endfunction

    protected task phase_rules();
        string names   [6] = '{"BURST", "DRAINED", "TOKENS", "RETRY", "WINDOW", "STOPPED"};
        string variants[4] = '{"plain", "doorbell in turn", "wake in turn", "work left"};
        for (int r = 0; r < 6; r++) begin
            for (int v = 0; v < 4; v++) begin
                int unsigned        q;
                bit          [15:0] p1;
                bit          [15:0] s;
                string              what;
                int unsigned        o;
                // v 3: work remaining from sq_next alone (BURST only; DRAINED reaches the index)
                if (v == 3 && r != `OMR_TURN_BURST) continue;
                q    = rng.range(0, num_qp - 1);
                what = $sformatf("rule %s %s QP %0d", names[r], variants[v], q);
                p1   = 16'(rng.next32());
                db(q, p1);
                expect_ho(q, p1, -1, 30, what);
                if (v == 1) begin
                    db(q, 16'(p1 + 16'd3));
                    repeat (8) @(posedge clk_vif.clk);
                end
                if (v == 2) begin
                    wake(q);
                    repeat (8) @(posedge clk_vif.clk);
                end
                s = (v == 3) ? 16'(p1 - 16'd1) : p1;
                turn(q, s, 2, 3'(r));
                o = outcome(3'(r), v);
                if (o == 1) begin
                    expect_ho(q, model.qp(q).latest, -1, 30, {what, ": re-queued"});
                    finish(q);
                    expect_none(60, {what, ": idle after the last turn"});
                end else if (o == 0) begin
                    expect_none(100, {what, ": idle"});
                    db(q, 16'(model.qp(q).latest + 16'd1));
                    expect_ho(q, model.qp(q).latest, -1, 30, {what, ": next doorbell queues it"});
                    finish(q);
                    expect_none(60, {what, ": idle after the last turn"});
                end else begin
                    expect_none(100, {what, ": parked"});
                    db(q, 16'(model.qp(q).latest + 16'd2));
                    expect_none(100, {what, ": doorbell for the parked QP"});
                    wake(q);
                    expect_ho(q, model.qp(q).latest, -1, 30, {what, ": wake queues it"});
                    finish(q);
                    expect_none(60, {what, ": idle after the last turn"});
                end
            end
        end
    endtask

    protected task phase_wake();
        int unsigned qs[$];
        pick_qps(2, qs);
        // idle QP: the wake is ignored
        db(qs[0], 16'd5);
        expect_ho(qs[0], 16'd5, -1, 30, "wake idle: first turn");
        finish(qs[0]);
        repeat (10) @(posedge clk_vif.clk);
        wake(qs[0]);
        expect_none(100, "wake for an idle QP");
        // queued QP: the wake is ignored, one hand-out only, idle after its turn
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        db(qs[1], 16'd9);
        repeat (10) @(posedge clk_vif.clk);
        wake(qs[1]);
        repeat (10) @(posedge clk_vif.clk);
        vif.freeze <= 1'b0;
        expect_ho(qs[1], 16'd9, -1, 30, "wake queued");
        expect_none(60, "wake for a queued QP: handed out once");
        finish(qs[1]);
        expect_none(100, "wake for a queued QP: idle after its turn");
    endtask

    protected task phase_coalesce();
        int unsigned qs[$];
        pick_qps(1, qs);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        for (int i = 1; i <= 5; i++) db(qs[0], 16'(100 + 7 * i));
        repeat (20) @(posedge clk_vif.clk);
        vif.freeze <= 1'b0;
        expect_ho(qs[0], 16'd135, -1, 30, "coalescing: the latest index");
        expect_none(60, "coalescing: one hand-out");
        finish(qs[0]);
        expect_none(60, "coalescing: idle after its turn");
    endtask

    protected task phase_order();
        int unsigned qs[$];
        pick_qps(4, qs);
        for (int i = 0; i < 3; i++) qpcfg(qs[i], 2'd2);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        for (int i = 0; i < 3; i++) db(qs[i], 16'(10 + i));
        repeat (20) @(posedge clk_vif.clk);
        vif.freeze <= 1'b0;
        for (int i = 0; i < 3; i++) expect_ho(qs[i], 16'(10 + i), 2, 30, "order: list order");
        // a class write in a turn: the next queueing is in the new class
        qpcfg(qs[0], 2'd3);
        for (int i = 0; i < 3; i++) turn(qs[i], 16'(10 + i), 1, `OMR_TURN_TOKENS);
        for (int i = 0; i < 3; i++) begin
            expect_ho(qs[i], 16'(10 + i), (i == 0) ? 3 : 2, 30, "order: re-queued at the tail");
        end
        for (int i = 0; i < 3; i++) finish(qs[i]);
        // a class write while queued: the hand-out carries the class of the list it came from
        qpcfg(qs[3], 2'd1);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        db(qs[3], 16'd77);
        repeat (10) @(posedge clk_vif.clk);
        qpcfg(qs[3], 2'd0);
        repeat (10) @(posedge clk_vif.clk);
        vif.freeze <= 1'b0;
        expect_ho(qs[3], 16'd77, 1, 30, "order: class write while queued");
        turn(qs[3], 16'd76, 1, `OMR_TURN_BURST);
        expect_ho(qs[3], 16'd77, 0, 30, "order: next queueing in the new class");
        finish(qs[3]);
        expect_none(60, "order: all idle");
        foreach (qs[i]) qpcfg(qs[i], 2'd0);
    endtask

    protected task phase_freeze();
        int unsigned qs[$];
        pick_qps(6, qs);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        foreach (qs[i]) db(qs[i], 16'(200 + i));
        expect_none(200, "freeze: nothing handed out");
        foreach (qs[i]) begin
            drv.step();
            expect_ho(qs[i], 16'(200 + i), 0, 30, "freeze: one hand-out per step");
            expect_none(60, "freeze: exactly one per step");
        end
        vif.freeze <= 1'b0;
        foreach (qs[i]) finish(qs[i]);
        expect_none(60, "freeze: all idle");
        // hand-outs decided before the freeze: the one offered is taken, the rest wait for steps
        pick_qps(3, qs);
        seg.ready_pct = 0;
        foreach (qs[i]) db(qs[i], 16'(300 + i));
        repeat (30) @(posedge clk_vif.clk);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        seg.ready_pct = 100;
        expect_ho(qs[0], 16'd300, 0, 30, "freeze: hand-out offered before the freeze");
        expect_none(100, "freeze: decided hand-outs held");
        for (int i = 1; i < 3; i++) begin
            drv.step();
            expect_ho(qs[i], 16'(300 + i), 0, 30, "freeze: step releases a decided hand-out");
            expect_none(60, "freeze: exactly one per step (decided)");
        end
        vif.freeze <= 1'b0;
        foreach (qs[i]) finish(qs[i]);
        expect_none(60, "freeze: all idle (decided)");
    endtask

    protected task phase_enable();
        int unsigned qs[$];
        pick_qps(4, qs);
        vif.enable <= 1'b0;
        repeat (2) @(posedge clk_vif.clk);
        foreach (qs[i]) db(qs[i], 16'(400 + i));
        expect_none(200, "enable 0: nothing handed out");
        vif.enable <= 1'b1;
        foreach (qs[i]) expect_ho(qs[i], 16'(400 + i), 0, 30, "enable 1: hand-outs in order");
        vif.enable <= 1'b0;
        repeat (2) @(posedge clk_vif.clk);
        // turn done is still taken while disabled
        turn(qs[0], 16'd400, 1, `OMR_TURN_TOKENS);
        for (int i = 1; i < 4; i++) finish(qs[i]);
        expect_none(100, "enable 0: a re-queued QP is not handed out");
        vif.enable <= 1'b1;
        expect_ho(qs[0], 16'd400, 0, 30, "enable 1: the re-queued QP");
        finish(qs[0]);
        expect_none(60, "enable: all idle");
    endtask

    protected task phase_drr(int unsigned warm, int unsigned turns);
        int unsigned     qs   [$];
        longint unsigned p0   [4];
        longint unsigned p1   [4];
        longint unsigned tot;
        real             qsum;
        int unsigned     t0;
        pick_qps(32, qs);
        set_quanta(16'd4, 16'd8, 16'd12, 16'd24);
        foreach (qs[i]) qpcfg(qs[i], 2'(i % 4));
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        model.rr_check    = 1'b1;
        model.check_class = 1'b1;
        foreach (model.rr_q[c]) model.rr_q[c].delete();
        foreach (qs[i]) db(qs[i], 16'(rng.next32()));
        repeat (100) @(posedge clk_vif.clk);
        seg.mode    = sched_seg::DRR;
        seg.lat_min = 2;
        seg.lat_max = 8;
        vif.freeze <= 1'b0;
        while (seg.n_turn < warm) @(posedge clk_vif.clk);
        foreach (p0[c]) p0[c] = model.pkts_by_class[c];
        t0 = seg.n_turn;
        while (seg.n_turn < t0 + turns) @(posedge clk_vif.clk);
        foreach (p1[c]) p1[c] = model.pkts_by_class[c] - p0[c];
        seg.mode = sched_seg::DRAIN;
        wait_quiet(100, 20000, "drr drain");
        seg.ho_log.delete();
        model.rr_check    = 1'b0;
        model.check_class = 1'b0;
        tot               = p1[0] + p1[1] + p1[2] + p1[3];
        qsum              = real'(quanta[0] + quanta[1] + quanta[2] + quanta[3]);
        for (int c = 0; c < 4; c++) begin
            real   got;
            real   want;
            string verdict;
            got     = real'(p1[c]) / real'(tot);
            want    = real'(quanta[c]) / qsum;
            verdict = (got - want <= DRR_TOL && want - got <= DRR_TOL) ? "met" : "MISSED";
            $display("%s",
                     $sformatf(
                         {"MEASURE sched_drr_share class %0d quantum %0d: %0.4f of %0d packets, ",
                          "DRR %0.4f, tolerance %0.2f : %s"}, c, quanta[c], got, tot, want,
                             DRR_TOL, verdict));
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
        foreach (qs[i]) qpcfg(qs[i], 2'd0);
        set_quanta(16'd8, 16'd8, 16'd8, 16'd8);
    endtask

    // A class with quantum 0 is served only while no class with a non-zero quantum has a QP
    // ready: six class-1 QPs re-queued at once after each turn keep class 1 ready (a turn takes
    // a few cycles, decisions come at most every second cycle), so the two class-0 QPs wait
    // until class 1 drains, and are then handed out
    protected task phase_zero_quantum(int unsigned turns);
        int unsigned qs      [$];
        int unsigned t0;
        int unsigned h0      [2];
        int unsigned served;
        string       verdict;
        pick_qps(8, qs);
        set_quanta(16'd0, 16'd8, 16'd8, 16'd8);
        for (int i = 0; i < 8; i++) qpcfg(qs[i], (i < 2) ? 2'd0 : 2'd1);
        vif.freeze <= 1'b1;
        repeat (2) @(posedge clk_vif.clk);
        for (int i = 2; i < 8; i++) db(qs[i], 16'(500 + i));
        for (int i = 0; i < 2; i++) db(qs[i], 16'(500 + i));
        repeat (20) @(posedge clk_vif.clk);
        seg.mode    = sched_seg::DRR;
        seg.lat_min = 1;
        seg.lat_max = 1;
        vif.freeze <= 1'b0;
        t0 = seg.n_turn;
        foreach (h0[i]) h0[i] = model.qp(qs[i]).n_ho;
        while (seg.n_turn < t0 + turns) @(posedge clk_vif.clk);
        served = 0;
        foreach (h0[k]) served += model.qp(qs[k]).n_ho - h0[k];
        if (served != 0) begin
            omr_log::error("SCHED_ZERO_QUANTUM", $sformatf(
                           "class 0 (quantum 0) served while class 1 had QPs ready (%0d)", served));
        end
        seg.mode = sched_seg::DRAIN;
        wait_quiet(100, 20000, "zero quantum drain");
        seg.ho_log.delete();
        for (int i = 0; i < 2; i++) begin
            if (model.qp(qs[i]).n_ho == h0[i]) begin
                omr_log::error("SCHED_ZERO_QUANTUM", $sformatf(
                               "class 0 (quantum 0) QP %0d not served once class 1 drained", qs[i]
                               ));
            end
        end
        verdict = (served == 0) ? "met" : "MISSED";
        $display("MEASURE sched_zero_quantum: %0d class-0 hand-outs in %0d turns of class 1 : %s",
                 served, turns, verdict);
        foreach (qs[i]) qpcfg(qs[i], 2'd0);
        set_quanta(16'd8, 16'd8, 16'd8, 16'd8);
        seg.mode    = sched_seg::MANUAL;
        seg.lat_min = 2;
        seg.lat_max = 10;
    endtask

    // Random traffic: n events over the QPs in `used` (or until stop_traffic), with every
    // turn-done reason and back-pressure
    protected task random_traffic(int unsigned n);
        seg.mode      = sched_seg::RANDOM;
        seg.ready_pct = 70;
        seg.lat_min   = 1;
        seg.lat_max   = 40;
        drv.idle_pct  = 30;
        for (int unsigned i = 0; i < n && !stop_traffic; i++) begin
            int unsigned q;
            int unsigned r;
            q = used[rng.range(0, used.size()-1)];
            r = rng.range(0, 99);
            if (r < 70) drv.db(q, 16'(model.qp(q).latest + 16'(rng.range(1, 6))));
            else if (r < 95) drv.wake(q);
            else drv.cfg(q, 2'(rng.next32()));
            while (drv.db_q.size() + drv.wake_q.size() + drv.cfg_q.size() > 4)
            @(posedge clk_vif.clk);
        end
    endtask

    // Random traffic, then a drain and the liveness check
    protected task phase_random(int unsigned n, string what);
        random_traffic(n);
        drain(what);
    endtask

    protected task drain(string what);
        seg.mode     = sched_seg::DRAIN;
        drv.idle_pct = 0;
        wait_quiet(100, 50000, {what, " drain"});
        // parked QPs are woken, stopped ones get their latest doorbell again
        foreach (model.qps[q]) begin
            if (!model.qps[q].has_db) continue;
            drv.wake(q);
            if (model.qps[q].done_idx != model.qps[q].latest) drv.db(q, model.qps[q].latest);
        end
        wait_quiet(200, 50000, {what, " drain after wakes"});
        seg.ho_log.delete();
        foreach (model.qps[q]) begin
            sched_qp p;
            p = model.qps[q];
            if (p.has_db && (p.done_idx != p.latest || p.in_turn)) begin
                omr_log::error("SCHED_LOST", $sformatf(
                               "%s: QP %0d latest index %0d, last turn done at %0d%s",
                               what,
                               q,
                               p.latest,
                               p.done_idx,
                               p.in_turn ? " (still in its turn)" : ""
                               ));
            end
        end
        expect_none(200, {what, ": idle after the drain"});
        seg.mode      = sched_seg::MANUAL;
        seg.ready_pct = 100;
        seg.lat_min   = 2;
        seg.lat_max   = 10;
        omr_log::info("SCHED_PHASE", $sformatf("%s: done at cycle %0d", what, cycle));
    endtask

    protected task phase_reset();
        stop_traffic = 1'b0;
        fork
            random_traffic(100000);
            begin
                repeat (rng.range(300, 800)) @(posedge clk_vif.clk);
                omr_log::info("SCHED_PHASE", $sformatf("reset under traffic at cycle %0d", cycle));
                clk_vif.pulse_reset(rng.range(2, 10));
                stop_traffic = 1'b1;
            end
        join
        stop_traffic = 1'b0;
        // nothing is accepted before init_done; what was in flight at the reset is gone
        @(posedge clk_vif.clk);
        while (vif.rst) @(posedge clk_vif.clk);
        model.reset();
        drv.flush();
        seg.flush();
        seg.mode = sched_seg::MANUAL;
        while (!vif.init_done) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
        phase_random(600, "after reset");
    endtask

    protected task wait_init();
        while (clk_vif.rst !== 1'b1) @(posedge clk_vif.clk);
        while (clk_vif.rst !== 1'b0) @(posedge clk_vif.clk);
        while (vif.init_done !== 1'b1) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
    endtask

    virtual task body();
        fork
            tick();
        join_none
        vif.enable  <= 1'b1;
        vif.freeze  <= 1'b0;
        vif.quantum <= {4{16'd8}};
        wait_init();
        phase_latency(16);
        phase_rules();
        phase_wake();
        phase_coalesce();
        phase_order();
        phase_freeze();
        phase_enable();
        phase_drr(200, 3000);
        phase_zero_quantum(500);
        pick_qps((num_qp > 64) ? 200 : 64, used);
        phase_random(3000, "random");
        phase_reset();
    endtask

    virtual function void final_check();
        int unsigned lat_max;
        int unsigned walk;
        string       verdict;
        lat_max = 0;
        foreach (lat[i]) if (lat[i] > lat_max) lat_max = lat[i];
        verdict = (lat_max <= LAT_TARGET && lat.size() != 0) ? "met" : "MISSED";
        $display("MEASURE sched_db_latency %0d cycles target <= %0d : %s (%0d samples)", lat_max,
                 LAT_TARGET, verdict, lat.size());
        if (lat.size() == 0) omr_log::error("SCHED_LAT", "no latency sample");
        walk = num_qp / 8;
        foreach (init_walks[i]) begin
            $display("MEASURE sched_init_walk %0d cycles (specified NUM_QP / 8 = %0d, walk %0d)",
                     init_walks[i], walk, i);
            if (init_walks[i] < walk || init_walks[i] > walk + 2) begin
                omr_log::error(
                    "SCHED_INIT", $sformatf(
                    "init walk %0d cycles, specified %0d (tolerance +2)", init_walks[i], walk));
            end
        end
        if (init_walks.size() != 2) begin
            omr_log::error("SCHED_INIT", $sformatf(
                           "%0d init walks seen, expected 2", init_walks.size()));
        end
        $display("%s",
                 $sformatf(
                     {"MEASURE sched events since the last reset: doorbell %0d (model %0d), ",
                      "coalesced %0d, hand-out %0d (model %0d), bypass %0d, turn %0d (model %0d), ",
                      "re-queued %0d, parked %0d, wake %0d; class lookup reads %0d"}, n_evt[0],
                         model.n_db, n_evt[1], n_evt[2], model.n_ho, n_evt[3], n_evt[4],
                         model.n_turn, n_evt[5], n_evt[6], n_evt[7], n_ctx_req));
        if (n_evt[0] != model.n_db || n_evt[2] != model.n_ho || n_evt[4] != model.n_turn) begin
            omr_log::error("SCHED_EVT", "counter events differ from the accepted handshakes");
        end
    endfunction
endclass
