// rdrsp_test: unit test of omr_rdrsp (Read responder document; Transport document, RDMA Read).
// Every packet command and slice is checked by the reference model (rdrsp_model), every
// duplicate's answer or drop against its event. Phases (+phases=a,b,... runs those; without it
// every phase but dup_boundary runs):
//   basic    - new Reads of lengths 0, 1, MTU - 1, MTU, MTU + 1 and random, every MTU code of
//              the configuration, PSNs across the 24-bit wrap, outputs always ready;
//   bp       - random Reads with random back-pressure on both outputs, independently;
//   dup_idle - a duplicate of a sent Read from its first and from a middle packet: queued
//              again, sent from there to the end;
//   dup_q    - duplicates of a queued entry (held behind the entry being sent): start lowered
//              to the lowest, a higher one changes nothing;
//   dup_send - duplicates of the entry being sent, held at packet m: before m (restart after
//              the packet being handed out), at m and after (nothing changes), with the
//              command taken and the slice not, at the last packet, and two of them (the lower
//              kept);
//   dup_boundary - two duplicates of the entry being sent, the second decided in the cycles
//              around the first one's restart: every packet from the lower PSN to the end sent
//              again (run alone: not in the default list);
//   dup_miss - duplicates with no entry (QPN never used, PSN outside every range, an entry
//              reused by a later Read, one of the MARGIN entries from the pointer): dropped,
//              nothing sent; one entry past the margin answered;
//   room     - outputs held: room falls when an entry among the MARGIN from the pointer is
//              busy, as the model predicts it each cycle, and comes back once they are sent;
//   order    - Read ordering: the write responses lag by 50 to 400 cycles; no packet of an
//              entry before the writes before its Read (or its duplicate) are answered;
//   notice   - the QP notice (Read responder document, "QP notice"): ending an idle, a queued
//              and a sending entry (the packet offered completes, nothing after; also with the
//              command taken and the slice not), during the Read-ordering wait, with a restart
//              pending, during a duplicate's look-up of the same QP (match, candidate and
//              evaluation stages) and of another QP, in the cycles around a new Read of the
//              QPN leaving the input FIFO, with state ready-to-send (ends nothing), back to
//              back; other QPNs untouched; after the end, a new Read of the same QPN and PSN
//              served from its own record and a duplicate of it answered from it, and a PSN
//              that only the earlier life held dropped;
//   random   - new Reads, duplicates (of idle, queued and sending entries, and of none),
//              notices of every state, random back-pressure, the ordering counts lagging in
//              turns;
//   reset    - the block reset under traffic three times, then traffic checked in full.
class rdrsp_test extends omr_test;
    virtual tb_rdrsp_if vif;
    rdrsp_env e;
    int unsigned qpn_w;
    int unsigned entries;
    int unsigned margin;
    int unsigned max_mtu;  // largest MTU code of the configuration
    string phases;
    // per QP: the responder's expected PSN and MSN, and its destination bundle
    bit [23:0] qp_epsn[int unsigned];
    bit [23:0] qp_msn[int unsigned];
    bit [47:0] qp_dmac[int unsigned];
    int unsigned pool[$];  // QPNs of the random phase
    int unsigned recent[$];  // QPNs fresh_qpn() gave last
    int unsigned n_phase;
    int unsigned notice_pct;  // random phase: chance of a notice per operation (+notice_pct)

    function new(virtual omr_clk_if ci, virtual tb_rdrsp_if vif, int unsigned qpn_w,
                 int unsigned entries, int unsigned margin, int unsigned max_mtu);
        super.new("rdrsp_test", ci, 3000000);
        this.vif     = vif;
        this.qpn_w   = qpn_w;
        this.entries = entries;
        this.margin  = margin;
        this.max_mtu = max_mtu;
        e            = new("env", vif, entries, margin);
        env          = e;
        phases       = "";
        void'($value$plusargs("phases=%s", phases));
        n_phase    = 0;
        notice_pct = 10;
        void'($value$plusargs("notice_pct=%d", notice_pct));
        if ($test$plusargs("rdrsp_debug")) omr_log::verbosity = 2;
    endfunction

    // Phase p selected: listed in +phases, or no list and p is in the default list
    function bit want(string p, bit dflt = 1'b1);
        string s;
        if (phases == "") return dflt;
        s = {",", phases, ","};
        for (int i = 0; i + p.len() + 2 <= s.len(); i++)
        if (s.substr(i, i + p.len() + 1) == {",", p, ","}) return 1'b1;
        return 1'b0;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Stimulus helpers
    // ---------------------------------------------------------------------------------------
    function int unsigned rand_qpn();
        return rng.range(0, (1 << qpn_w) - 1);
    endfunction

    function void qp_init(int unsigned q, bit [23:0] psn);
        qp_epsn[q] = psn;
        qp_msn[q]  = 24'(rng.next32());
        qp_dmac[q] = 48'(rng.next64());
    endfunction

    // A QPN for a case of its own: one not used yet while there are, else any outside the
    // random pool and the last eight picked, with a random PSN (its earlier entries, if any,
    // are in the model like every other)
    function int unsigned fresh_qpn();
        int unsigned q;
        int unsigned tries;
        bit          ok;
        tries = 0;
        do begin
            q  = rand_qpn();
            ok = !qp_epsn.exists(q) || tries > 200;
            foreach (pool[i]) if (pool[i] == q) ok = 1'b0;
            foreach (recent[i]) if (recent[i] == q) ok = 1'b0;
            tries++;
        end while (!ok);
        recent.push_back(q);
        if (recent.size() > 8) void'(recent.pop_front());
        qp_init(q, 24'(rng.next32()));
        return q;
    endfunction

    // A new Read of QP q at its expected PSN; len < 0: random
    function rdrsp_read new_read(int unsigned q, longint len = -1, int mtu = -1);
        rdrsp_read r;
        r     = new();
        r.dup = 1'b0;
        r.qpn = q;
        r.mtu = (mtu < 0) ? 3'(rng.range(1, max_mtu)) : 3'(mtu);
        if (len >= 0) r.len = 32'(len);
        else if (rng.percent(10)) r.len = 0;
        else if (rng.percent(30)) r.len = rng.range(1, r.mtu_bytes() * 2);
        else if (rng.percent(15)) r.len = rng.range(r.mtu_bytes() * 20, r.mtu_bytes() * 60);
        else r.len = rng.range(1, r.mtu_bytes() * 12);
        r.psn      = qp_epsn[q];
        r.addr     = 48'(rng.range64(0, 64'h0000_ff00_0000_0000));
        qp_msn[q]  = qp_msn[q] + 24'd1;
        r.msn      = qp_msn[q];
        r.dmac     = qp_dmac[q];
        r.dip      = rng.next32();
        r.vlan_en  = rng.percent(50);
        r.vlan_tci = 16'(rng.next32());
        r.rqpn     = 24'(rng.next32());
        r.sport    = 16'(rng.next32());
        r.dscp     = 6'(rng.next32());
        qp_epsn[q] = qp_epsn[q] + 24'(r.count());
        return r;
    endfunction

    function rdrsp_read dup_of(int unsigned q, bit [23:0] psn);
        rdrsp_read d;
        d          = new();
        d.dup      = 1'b1;
        d.qpn      = q;
        d.psn      = psn;
        d.dmac     = 48'(rng.next64());
        d.dip      = rng.next32();
        d.vlan_en  = rng.percent(50);
        d.vlan_tci = 16'(rng.next32());
        d.rqpn     = 24'(rng.next32());
        d.sport    = 16'(rng.next32());
        d.dscp     = 6'(rng.next32());
        return d;
    endfunction

    task tick(int unsigned n = 1);
        repeat (n) @(negedge vif.clk);
    endtask

    // Wait until the driver has pushed everything and the model has nothing in flight, and no
    // handshake for 16 cycles; then settle the model
    task wait_quiet(string what, int unsigned limit = 200000);
        int unsigned t;
        t = 0;
        while (!(!e.drv.busy() && e.model.quiet() && e.cycle > e.sink.last_hs + 16) ||
               vif.rsp_valid === 1'b1 || vif.slc_valid === 1'b1) begin
            tick();
            if (++t > limit) begin
                omr_log::error("RDRSP_STUCK", $sformatf(
                               "%s: not quiet after %0d cycles (driver: %s; model quiet %0d)",
                               what,
                               limit,
                               e.drv.pending(),
                               e.model.quiet()
                               ));
                return;
            end
            if (!e.drv.busy() && e.model.dups_pending() == 0 && e.cycle > e.sink.last_hs + 64)
                e.model.settle();
        end
        e.model.settle();
    endtask

    // Push and wait for the design's decision on it
    task push_dup(rdrsp_read d, output bit answered);
        int unsigned t;
        int unsigned n0;
        n0 = e.model.n_dup;
        e.drv.push(d);
        t = 0;
        while (e.model.n_dup == n0 || e.drv.busy()) begin
            tick();
            if (++t > 20000) begin
                omr_log::error("RDRSP_STUCK", $sformatf(
                               "no decision on duplicate %s", d.convert2string()));
                answered = 1'b0;
                return;
            end
        end
        answered = e.model.last_dup_answered;
    endtask

    task expect_dup(rdrsp_read d, bit answer, string what);
        bit a;
        push_dup(d, a);
        if (a != answer)
            omr_log::error("RDRSP_CASE", $sformatf(
                           "%s: duplicate %s %s, expected %s",
                           what,
                           d.convert2string(),
                           a ? "answered" : "dropped",
                           answer ? "answered" : "dropped"
                           ));
    endtask

    // Wait until the design offers packet psn of QP q (held outputs)
    task wait_offer(int unsigned q, bit [23:0] psn, string what);
        int unsigned t;
        t = 0;
        while (!(vif.rsp_valid === 1'b1 && vif.rsp_qpn == 16'(q) && vif.rsp_psn == psn)) begin
            tick();
            if (++t > 2000) begin
                omr_log::error("RDRSP_STUCK", $sformatf(
                               "%s: packet 0x%06h of QP %0d not offered", what, psn, q));
                return;
            end
        end
    endtask

    task wait_pushed();
        int unsigned t;
        t = 0;
        while (e.drv.busy()) begin
            tick();
            if (++t > 20000) begin
                omr_log::error("RDRSP_STUCK", "driver: inputs not taken after 20000 cycles");
                return;
            end
        end
    endtask

    function int unsigned pkts(rdrsp_read r);
        int ent;
        ent = e.model.entry_of(r);
        return (ent < 0) ? 0 : e.model.pkts_of_entry[ent];
    endfunction

    function void check_pkts(rdrsp_read r, int unsigned exp, string what);
        if (pkts(r) != exp)
            omr_log::error(
                "RDRSP_CASE", $sformatf(
                "%s: %0d packets of %s, expected %0d", what, pkts(r), r.convert2string(), exp));
    endfunction

    // A named case of a phase: each mark prints the errors of the case it ends
    string case_name;
    int unsigned case_errors;

    function void case_mark(string c);
        if (case_name != "")
            omr_log::info("CASE", $sformatf(
                          "%s: %s (%0d errors)",
                          case_name,
                          (omr_log::n_errors == case_errors) ? "pass" : "FAIL",
                          omr_log::n_errors - case_errors
                          ));
        case_name   = c;
        case_errors = omr_log::n_errors;
    endfunction

    function void begin_phase(string p);
        n_phase++;
        omr_log::info("PHASE", $sformatf("%s at cycle %0d", p, e.cycle));
    endfunction

    // ---------------------------------------------------------------------------------------
    // Phases
    // ---------------------------------------------------------------------------------------
    task phase_basic();
        int unsigned q[3];
        begin_phase("basic");
        foreach (q[i]) q[i] = fresh_qpn();
        qp_epsn[q[0]] = 24'hfffffd;
        e.sink.set_ready(100, 100);
        for (int m = 1; m <= max_mtu; m++) begin
            int unsigned b;
            b = 128 << m;
            e.drv.push(new_read(q[0], 0, m));
            e.drv.push(new_read(q[1], 1, m));
            e.drv.push(new_read(q[2], b - 1, m));
            e.drv.push(new_read(q[0], b, m));
            e.drv.push(new_read(q[1], b + 1, m));
            e.drv.push(new_read(q[2], 3 * b, m));
            e.drv.push(new_read(q[0], -1, m));
        end
        wait_quiet("basic");
    endtask

    task phase_bp();
        begin_phase("bp");
        e.sink.set_ready(50, 50);
        for (int i = 0; i < 40; i++) begin
            int unsigned q;
            q = (i % 5 == 0) ? fresh_qpn() : pool[rng.range(0, pool.size()-1)];
            e.drv.push(new_read(q));
            if (rng.percent(20)) e.sink.set_ready(rng.range(10, 100), rng.range(10, 100));
        end
        wait_quiet("bp");
        e.sink.set_ready(100, 100);
    endtask

    task phase_dup_idle();
        int unsigned q;
        rdrsp_read   a;
        begin_phase("dup_idle");
        q = fresh_qpn();
        e.sink.set_ready(70, 70);
        a = new_read(q, 5 * 256 - 10, 1);
        e.drv.push(a);
        wait_quiet("dup_idle first pass");
        expect_dup(dup_of(q, a.psn + 24'd2), 1'b1, "dup_idle middle");
        wait_quiet("dup_idle middle");
        check_pkts(a, 5 + 3, "dup_idle middle");
        expect_dup(dup_of(q, a.psn), 1'b1, "dup_idle first");
        wait_quiet("dup_idle first");
        check_pkts(a, 5 + 3 + 5, "dup_idle first");
        expect_dup(dup_of(q, a.psn + 24'd4), 1'b1, "dup_idle last");
        wait_quiet("dup_idle last");
        check_pkts(a, 5 + 3 + 5 + 1, "dup_idle last");
        e.sink.set_ready(100, 100);
    endtask

    task phase_dup_queued();
        int unsigned qa;
        int unsigned qb;
        rdrsp_read   a;
        rdrsp_read   b;
        begin_phase("dup_q");
        qa = fresh_qpn();
        qb = fresh_qpn();
        e.sink.set_ready(100, 100);
        b = new_read(qb, 6 * 512, 2);
        e.drv.push(b);
        wait_quiet("dup_q b");
        e.sink.hold();
        a = new_read(qa, 10 * 256, 1);
        e.drv.push(a);
        wait_offer(qa, a.psn, "dup_q a");
        expect_dup(dup_of(qb, b.psn + 24'd3), 1'b1, "dup_q idle to queued");
        expect_dup(dup_of(qb, b.psn + 24'd1), 1'b1, "dup_q lower");
        expect_dup(dup_of(qb, b.psn + 24'd4), 1'b1, "dup_q higher");
        e.sink.set_ready(60, 60);
        wait_quiet("dup_q");
        check_pkts(a, 10, "dup_q a");
        check_pkts(b, 6 + 5, "dup_q b from packet 1");
        e.sink.set_ready(100, 100);
    endtask

    // Hold the output of a fresh Read of n packets after ncmd commands and nslc slices
    task hold_at(rdrsp_read a, int ncmd, int nslc);
        e.sink.allow(ncmd, nslc);
        e.drv.push(a);
        wait_pushed();
        tick(40 + 2 * ncmd);
    endtask

    task phase_dup_sending();
        int unsigned q;
        rdrsp_read   a;
        int unsigned r0;
        begin_phase("dup_send");
        q  = fresh_qpn();
        // restart before m: packets 0..4 out, 5 offered, duplicate at 2
        a  = new_read(q, 8 * 256, 1);
        r0 = e.model.n_restart;
        hold_at(a, 5, 5);
        expect_dup(dup_of(q, a.psn + 24'd2), 1'b1, "dup_send before m");
        e.sink.set_ready(100, 100);
        wait_quiet("dup_send before m");
        check_pkts(a, 6 + 6, "dup_send before m");
        if (e.model.n_restart != r0 + 1)
            omr_log::error("RDRSP_CASE", "dup_send before m: no restart seen");
        // at m and after m: nothing changes
        a = new_read(q, 8 * 256, 1);
        hold_at(a, 5, 5);
        expect_dup(dup_of(q, a.psn + 24'd5), 1'b1, "dup_send at m");
        expect_dup(dup_of(q, a.psn + 24'd7), 1'b1, "dup_send after m");
        e.sink.set_ready(100, 100);
        wait_quiet("dup_send at m");
        check_pkts(a, 8, "dup_send at and after m");
        // command 3 taken, its slice not: the restart waits for the packet to complete
        a = new_read(q, 6 * 512 - 100, 2);
        hold_at(a, 4, 3);
        expect_dup(dup_of(q, a.psn + 24'd1), 1'b1, "dup_send half packet");
        e.sink.set_ready(50, 50);
        wait_quiet("dup_send half packet");
        check_pkts(a, 4 + 5, "dup_send half packet");
        // at the last packet
        a = new_read(q, 4 * 1024, 3);
        hold_at(a, 3, 3);
        expect_dup(dup_of(q, a.psn), 1'b1, "dup_send last");
        e.sink.set_ready(100, 100);
        wait_quiet("dup_send last");
        check_pkts(a, 4 + 4, "dup_send last");
        // two duplicates while held: the lower is kept
        a = new_read(q, 9 * 256, 1);
        hold_at(a, 7, 7);
        expect_dup(dup_of(q, a.psn + 24'd4), 1'b1, "dup_send two, first");
        expect_dup(dup_of(q, a.psn + 24'd2), 1'b1, "dup_send two, second");
        e.sink.set_ready(100, 100);
        wait_quiet("dup_send two");
        check_pkts(a, 8 + 7, "dup_send two");
        // a zero-length Read held, duplicate of it
        a = new_read(q, 0, 1);
        hold_at(a, 0, 0);
        expect_dup(dup_of(q, a.psn), 1'b1, "dup_send zero length");
        e.sink.set_ready(100, 100);
        wait_quiet("dup_send zero length");
        if (pkts(a) < 1 || pkts(a) > 2)
            omr_log::error("RDRSP_CASE", $sformatf("dup_send zero length: %0d packets", pkts(a)));
    endtask

    // Two duplicates of the entry being sent: the second decided in the cycles around the
    // first one's restart being applied (the packet in progress completes d cycles after the
    // second's push; one candidate, so the look-up takes 4 cycles). The Transport document
    // (RDMA Read, Duplicate Read): every packet from the first duplicate's PSN to the end is
    // sent after it arrived, none is lost; the restart at the lower index is kept.
    task phase_dup_boundary();
        int unsigned q;
        rdrsp_read   a;
        begin_phase("dup_boundary");
        for (int d = 1; d <= 9; d++) begin
            longint unsigned t;
            bit              ans;
            // a QPN with no other entry: one candidate, so the look-up takes 4 cycles
            q = fresh_qpn();
            e.drv.notice(q, `OMR_QPS_RESET);
            tick(4);
            a = new_read(q, 30 * 256, 1);
            hold_at(a, 21, 20);
            expect_dup(dup_of(q, a.psn + 24'd5), 1'b1, "dup_send two at the boundary, first");
            t = e.cycle + 3;
            e.sink.set_ready(100, 100);
            e.sink.open_at = t + longint'(d);
            e.drv.push(dup_of(q, a.psn + 24'd10), t);
            wait_quiet($sformatf("dup_send two at the boundary (%0d)", d));
            check_pkts(a, 21 + 25, $sformatf("dup_send two at the boundary (%0d)", d));
        end
        e.sink.set_ready(100, 100);
    endtask

    task phase_dup_miss();
        int unsigned q;
        int unsigned qx;
        rdrsp_read   a;
        rdrsp_read   first[$];
        int          ent;
        begin_phase("dup_miss");
        e.sink.set_ready(100, 100);
        q  = fresh_qpn();
        qx = q;
        for (int i = 0; i < 1000 && (qp_epsn.exists(qx) || qx == q); i++) qx = rand_qpn();
        a = new_read(q, 3 * 256, 1);
        e.drv.push(a);
        wait_quiet("dup_miss a");
        expect_dup(dup_of(qx, a.psn), 1'b0, "dup_miss QPN never used");
        expect_dup(dup_of(q, a.psn + 24'd3), 1'b0, "dup_miss after the range");
        expect_dup(dup_of(q, a.psn - 24'd1), 1'b0, "dup_miss before the range");
        wait_quiet("dup_miss none");
        check_pkts(a, 3, "dup_miss none sent");
        // the margin: after a whole ring of Reads the MARGIN entries from the pointer hold
        // Reads of the last ring; a duplicate of one of them is dropped, one past them answered
        for (int i = 0; i < entries; i++) begin
            rdrsp_read r;
            r = new_read(q, rng.range(0, 300), 1);
            e.drv.push(r);
            if (i < margin + 2) first.push_back(r);
        end
        wait_quiet("dup_miss ring");
        for (int i = 0; i < margin + 2; i++) begin
            ent = e.model.entry_of(first[i]);
            if (ent < 0) continue;
            expect_dup(dup_of(q, first[i].psn), e.model.ahead(ent) >= margin, $sformatf(
                       "dup_miss ring entry %0d ahead %0d", ent, e.model.ahead(ent)));
            wait_quiet("dup_miss ring dup");
        end
        // a Read whose entry was reused: dropped
        expect_dup(dup_of(q, a.psn), 1'b0, "dup_miss reused entry");
        wait_quiet("dup_miss");
    endtask

    function bit room_predict();
        for (int unsigned i = 0; i < margin; i++)
        if (e.model.st[(e.model.tail+i)%entries] != 0) return 1'b0;
        if (e.model.job != null) begin
            for (int unsigned i = 0; i < margin; i++)
            if ((e.model.tail + i) % entries == e.model.job.idx) return 1'b0;
        end
        return 1'b1;
    endfunction

    task phase_room();
        int unsigned q;
        int unsigned pushed;
        int unsigned fell;
        begin_phase("room");
        q = fresh_qpn();
        e.sink.hold();
        pushed = 0;
        fell   = 0;
        while (pushed < entries + 2) begin
            tick(4);
            if (vif.rdreq_room !== room_predict())
                omr_log::error("RDRSP_ROOM", $sformatf(
                               "room %b after %0d Reads held, the model predicts %b",
                               vif.rdreq_room,
                               pushed,
                               room_predict()
                               ));
            if (!room_predict()) begin
                fell = pushed;
                break;
            end
            e.drv.push(new_read(q, rng.range(0, 2000), 1));
            wait_pushed();
            pushed++;
        end
        omr_log::info(
            "ROOM", $sformatf(
            "room fell after %0d Reads held (%0d entries, margin %0d)", fell, entries, margin));
        if (fell != entries - margin + 1)
            omr_log::error("RDRSP_ROOM", $sformatf(
                           "room fell after %0d Reads, expected %0d", fell, entries - margin + 1));
        // released: room comes back, each cycle as predicted once the state is stable
        e.sink.set_ready(30, 30);
        wait_quiet("room");
        tick(4);
        if (vif.rdreq_room !== 1'b1) omr_log::error("RDRSP_ROOM", "room 0 after the drain");
        e.sink.set_ready(100, 100);
    endtask

    task phase_order();
        rdrsp_read a;
        bit        ans;
        begin_phase("order");
        e.order.act_pct    = 40;
        e.order.wr_lat_min = 50;
        e.order.wr_lat_max = 400;
        e.sink.set_ready(80, 80);
        for (int i = 0; i < 30; i++) begin
            int unsigned q;
            q = pool[rng.range(0, pool.size()-1)];
            a = new_read(q);
            e.drv.push(a);
            tick(rng.range(0, 60));
            if (i % 6 == 5) begin
                wait_pushed();
                push_dup(dup_of(q, a.psn), ans);
            end
        end
        wait_pushed();
        e.order.act_pct = 0;
        wait_quiet("order");
        e.order.wr_lat_min = 20;
        e.order.wr_lat_max = 120;
        e.sink.set_ready(100, 100);
    endtask

    // One Read of QP qn per offset around a notice of qn while the engine is held on another
    // Read (so the table control is idle and takes each Read the cycle after its push)
    task notice_fifo_sweep();
        int unsigned qh;
        rdrsp_read   h;
        rdrsp_read   x  [5];
        int unsigned qn [5];
        int          d  [5] = '{-2, -1, 0, 1, 2};
        qh = fresh_qpn();
        h  = new_read(qh, 6 * 256, 1);
        hold_at(h, 1, 1);
        foreach (x[i]) begin
            longint unsigned t;
            qn[i] = fresh_qpn();
            x[i]  = new_read(qn[i], 2 * 256, 1);
            t     = e.cycle + 4;
            e.drv.push(x[i], t + longint'(d[i]));
            e.drv.notice(qn[i], `OMR_QPS_RESET, t);
            tick(12);
        end
        e.sink.set_ready(70, 70);
        wait_quiet("notice fifo sweep");
        foreach (x[i]) begin
            check_pkts(x[i], (d[i] <= 0) ? 0 : 2, $sformatf(
                       "notice with a new Read pushed %0d cycles after it", d[i]));
            expect_dup(dup_of(qn[i], x[i].psn), d[i] > 0, $sformatf(
                       "notice fifo sweep %0d: duplicate", d[i]));
            wait_quiet("notice fifo sweep dup");
        end
        e.sink.set_ready(100, 100);
    endtask

    // A duplicate of QP q with ncand candidates, the hit at the last; a notice of qn taken
    // dt cycles after the duplicate's push
    task notice_lookup(bit same, int dt);
        int unsigned     q;
        int unsigned     qo;
        rdrsp_read       rs    [$];
        rdrsp_read       last;
        rdrsp_read       d;
        int unsigned     ncand;
        longint unsigned t;
        int unsigned     n0;
        bit              ans;
        q     = fresh_qpn();
        qo    = fresh_qpn();
        ncand = (entries - margin) / 2;
        if (ncand > 8) ncand = 8;
        e.sink.set_ready(100, 100);
        e.drv.push(new_read(qo, 256, 1));
        for (int i = 0; i < ncand; i++) begin
            rdrsp_read r;
            r = new_read(q, 256, 1);
            rs.push_back(r);
            e.drv.push(r);
        end
        // pad the ring so that the Reads of q are out of the margin
        for (int i = 0; i < margin; i++) e.drv.push(new_read(qo, 0, 1));
        wait_quiet("notice lookup setup");
        // the hit is the candidate of highest index outside the margin
        last = null;
        foreach (rs[i]) begin
            int x;
            x = e.model.entry_of(rs[i]);
            if (x >= 0 && e.model.ahead(
                    x
                ) >= margin && (last == null || x > e.model.entry_of(
                    last
                )))
                last = rs[i];
        end
        if (last == null) begin
            omr_log::error("RDRSP_CASE", "notice lookup: no candidate outside the margin");
            return;
        end
        d = dup_of(q, last.psn);
        t = e.cycle + 3;
        e.drv.push(d, t);
        e.drv.notice(same ? q : qo, `OMR_QPS_ERROR, t + longint'(dt));
        n0 = e.model.n_dup;
        while (e.model.n_dup == n0) tick();
        ans = e.model.last_dup_answered;
        if (ans == same)
            omr_log::error("RDRSP_CASE", $sformatf(
                           "notice %0d cycles into the look-up of a duplicate of %s QP: %s",
                           dt,
                           same ? "the same" : "another",
                           ans ? "answered" : "dropped"
                           ));
        wait_quiet("notice lookup");
        check_pkts(last, same ? 1 : 2, $sformatf(
                   "notice during look-up (%s QP, %0d)", same ? "same" : "other", dt));
    endtask

    task phase_notice();
        int unsigned q;
        int unsigned r;
        rdrsp_read   a;
        rdrsp_read   b;
        rdrsp_read   c;
        begin_phase("notice");
        e.sink.set_ready(100, 100);
        case_mark("idle");
        // idle entry ended: its duplicate is dropped; another QP's idle entry still answers
        q = fresh_qpn();
        r = fresh_qpn();
        a = new_read(q, 3 * 256, 1);
        b = new_read(r, 2 * 256, 1);
        e.drv.push(a);
        e.drv.push(b);
        wait_quiet("notice idle setup");
        e.drv.notice(q, `OMR_QPS_RESET);
        tick(4);
        expect_dup(dup_of(q, a.psn + 24'd1), 1'b0, "notice idle: duplicate of the ended entry");
        expect_dup(dup_of(r, b.psn), 1'b1, "notice idle: duplicate of another QP");
        wait_quiet("notice idle");
        check_pkts(a, 3, "notice idle");
        check_pkts(b, 4, "notice idle, other QP");
        case_mark("queued");
        // queued entry ended: never sent; the entry being sent (another QP) and one queued
        // behind it (a third QP) sent in full
        q = fresh_qpn();
        b = new_read(r, 5 * 256, 1);
        e.sink.hold();
        e.drv.push(b);
        wait_offer(r, b.psn, "notice queued");
        a = new_read(q, 4 * 256, 1);
        c = new_read(fresh_qpn(), 2 * 256, 1);
        e.drv.push(a);
        e.drv.push(c);
        wait_pushed();
        tick(4);
        e.drv.notice(q, `OMR_QPS_RESET);
        tick(4);
        e.sink.set_ready(60, 60);
        wait_quiet("notice queued");
        check_pkts(a, 0, "notice queued: ended entry");
        check_pkts(b, 5, "notice queued: entry being sent");
        check_pkts(c, 2, "notice queued: entry queued behind");
        case_mark("sending");
        // sending, held with packet 3 offered: packet 3 completes, nothing after
        q = fresh_qpn();
        a = new_read(q, 8 * 256, 1);
        hold_at(a, 3, 3);
        c = new_read(r, 3 * 256, 1);
        e.drv.push(c);
        wait_pushed();
        tick(4);
        e.drv.notice(q, `OMR_QPS_ERROR);
        tick(6);
        e.sink.set_ready(100, 100);
        wait_quiet("notice sending");
        check_pkts(a, 4, "notice sending: packets 0 to 3");
        check_pkts(c, 3, "notice sending: next entry");
        case_mark("half packet");
        // sending, command 2 taken and its slice not: the slice completes, nothing after
        q = fresh_qpn();
        a = new_read(q, 8 * 256, 1);
        hold_at(a, 3, 2);
        e.drv.notice(q, `OMR_QPS_INIT);
        tick(6);
        e.sink.set_ready(100, 100);
        wait_quiet("notice half packet");
        check_pkts(a, 3, "notice half packet: packets 0 to 2");
        case_mark("random cycle");
        // sending under back-pressure, the notice at a random cycle
        for (int i = 0; i < 6; i++) begin
            q = fresh_qpn();
            a = new_read(q, 40 * 256, 1);
            e.sink.set_ready(60, 60);
            e.drv.push(a);
            wait_pushed();
            tick(rng.range(5, 60));
            e.drv.notice(q, (i % 2) ? `OMR_QPS_RESET : `OMR_QPS_ERROR);
            wait_quiet("notice random cycle");
            if (pkts(a) >= 40)
                omr_log::error("RDRSP_CASE", "notice random cycle: the whole Read was sent");
        end
        e.sink.set_ready(100, 100);
        case_mark("ready-to-send");
        // ready-to-send ends nothing: sending continues, a duplicate answers
        q = fresh_qpn();
        a = new_read(q, 8 * 256, 1);
        hold_at(a, 3, 3);
        e.drv.notice(q, `OMR_QPS_RTS);
        tick(6);
        e.sink.set_ready(100, 100);
        wait_quiet("notice rts");
        check_pkts(a, 8, "notice ready-to-send: sending");
        e.drv.notice(q, `OMR_QPS_RTS);
        tick(4);
        expect_dup(dup_of(q, a.psn + 24'd6), 1'b1, "notice ready-to-send: duplicate");
        wait_quiet("notice rts dup");
        check_pkts(a, 8 + 2, "notice ready-to-send: duplicate");
        case_mark("Read-ordering wait");
        // during the Read-ordering wait: an action before the Read is not done
        q = fresh_qpn();
        e.order.hold_action(300);
        a = new_read(q, 3 * 256, 1);
        e.drv.push(a);
        wait_pushed();
        tick(30);
        if (pkts(a) != 0) omr_log::error("RDRSP_CASE", "order wait: a packet before the writes");
        e.drv.notice(q, `OMR_QPS_RESET);
        c = new_read(r, 2 * 256, 1);
        e.drv.push(c);
        wait_quiet("notice order wait", 5000);
        check_pkts(a, 0, "notice during the Read-ordering wait");
        check_pkts(c, 2, "notice during the Read-ordering wait: next entry");
        case_mark("restart pending");
        // a restart pending: discarded with the entry
        q = fresh_qpn();
        a = new_read(q, 8 * 256, 1);
        hold_at(a, 5, 5);
        expect_dup(dup_of(q, a.psn + 24'd1), 1'b1, "notice restart pending: duplicate");
        e.drv.notice(q, `OMR_QPS_RESET);
        tick(6);
        e.sink.set_ready(100, 100);
        wait_quiet("notice restart pending");
        check_pkts(a, 6, "notice restart pending: packets 0 to 5");
        case_mark("back to back");
        // back to back: two QPs, then one QP twice (ending, then ready-to-send)
        begin
            int unsigned q2;
            rdrsp_read   a2;
            q  = fresh_qpn();
            q2 = fresh_qpn();
            a  = new_read(q, 6 * 256, 1);
            a2 = new_read(q2, 4 * 256, 1);
            hold_at(a, 2, 2);
            e.drv.push(a2);
            wait_pushed();
            tick(4);
            e.drv.notice(q, `OMR_QPS_RESET);
            e.drv.notice(q2, `OMR_QPS_RESET);
            tick(6);
            e.sink.set_ready(100, 100);
            wait_quiet("notice back to back");
            check_pkts(a, 3, "notice back to back: first");
            check_pkts(a2, 0, "notice back to back: second (queued)");
            a = new_read(q, 2 * 256, 1);
            e.drv.push(a);
            wait_quiet("notice back to back 2");
            e.drv.notice(q, `OMR_QPS_RESET);
            e.drv.notice(q, `OMR_QPS_RTS);
            tick(4);
            expect_dup(dup_of(q, a.psn), 1'b0, "notice back to back: ended then ready-to-send");
            wait_quiet("notice back to back 3");
        end
        case_mark("look-up");
        // during a duplicate's look-up
        notice_lookup(1'b1, -1);
        notice_lookup(1'b1, 0);
        notice_lookup(1'b1, 1);
        notice_lookup(1'b1, 2);
        notice_lookup(1'b1, 4);
        notice_lookup(1'b1, 7);
        notice_lookup(1'b0, 1);
        notice_lookup(1'b0, 2);
        notice_lookup(1'b0, 5);
        case_mark("input FIFO");
        // around a new Read of the QPN leaving the input FIFO
        notice_fifo_sweep();
        case_mark("new life");
        // a new life: same QPN, same PSN, another buffer; a duplicate answered from it; a
        // PSN only the earlier life held is dropped
        for (int wrap = 0; wrap < 2; wrap++) begin
            bit [23:0] p0;
            q  = fresh_qpn();
            p0 = qp_epsn[q];
            a  = new_read(q, 4 * 256 - 2, 1);
            if (wrap != 0) begin
                // the earlier life's entry near the ring's end, the new one's after the wrap
                while (e.model.tail != entries - 2) begin
                    e.drv.push(new_read(r, 0, 1));
                    wait_pushed();
                end
            end
            e.drv.push(a);
            wait_quiet("new life: first life");
            if (wrap != 0) begin
                while (e.model.tail > entries / 2) begin
                    e.drv.push(new_read(r, 0, 1));
                    wait_pushed();
                end
                wait_quiet("new life: ring");
            end
            e.drv.notice(q, `OMR_QPS_RESET);
            tick(3);
            e.drv.notice(q, `OMR_QPS_RTS);
            tick(3);
            qp_epsn[q] = p0;
            b          = new_read(q, 2 * 256 - 2, 1);
            e.drv.push(b);
            wait_quiet("new life: second life");
            expect_dup(dup_of(q, p0), 1'b1, "new life: duplicate of the new Read");
            wait_quiet("new life: duplicate");
            check_pkts(b, 4, "new life: the new Read answers its duplicate");
            check_pkts(a, 4, "new life: the earlier Read sends nothing more");
            expect_dup(dup_of(q, p0 + 24'd3), 1'b0, "new life: PSN only the earlier life held");
            wait_quiet("new life: old PSN");
            check_pkts(a, 4, "new life: PSN only the earlier life held");
        end
        case_mark("");
    endtask

    // n inputs pushed without waiting for decisions: new Reads on the pool's QPs, duplicates
    // of idle entries (each entry at most once) and of no entry
    task push_batch(int unsigned n);
        bit used[int unsigned];
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned q;
            int unsigned pick;
            q    = pool[rng.range(0, pool.size()-1)];
            pick = rng.range(0, 99);
            if (pick < 65) begin
                e.drv.push(new_read(q));
            end else if (pick < 90) begin
                int unsigned start;
                start = rng.range(0, entries - 1);
                for (int unsigned k = 0; k < entries; k++) begin
                    int unsigned x;
                    x = (start + k) % entries;
                    if (e.model.valid[x] && e.model.st[x] == 0 && !used.exists(x)) begin
                        rdrsp_read r;
                        used[x] = 1'b1;
                        r       = e.model.rec[x];
                        e.drv.push(dup_of(r.qpn, r.psn + 24'(rng.range(0, r.count() - 1))));
                        break;
                    end
                end
            end else begin
                e.drv.push(dup_of(q, qp_epsn[q] + 24'(rng.range(0, 50))));
            end
        end
    endtask

    // Reset under traffic: batches in flight (packets being handed out, duplicates looked up,
    // entries waiting for Read ordering), the block reset for 2 to 8 cycles; nothing of before
    // the reset may come out after it, and a batch after the last reset is checked in full
    task phase_reset();
        begin_phase("reset");
        for (int round = 0; round < 3; round++) begin
            e.sink.set_ready(rng.range(30, 100), rng.range(30, 100));
            e.order.act_pct = (round == 1) ? 30 : 0;
            push_batch(30);
            tick(rng.range(30, 300));
            omr_log::info("RESET", $sformatf(
                          "reset at cycle %0d: %0d entries queued, %s, %0d inputs undecided",
                          e.cycle,
                          e.model.sq.size(),
                          (e.model.job != null) ? "one being sent" : "none being sent",
                          e.model.dups_pending()
                          ));
            clk_vif.pulse_reset(rng.range(2, 8));
            while (vif.rst !== 1'b0) tick();
            tick(2);
        end
        e.order.act_pct = 0;
        e.sink.set_ready(70, 70);
        push_batch(40);
        wait_pushed();
        wait_quiet("reset: after");
        push_batch(20);
        wait_pushed();
        wait_quiet("reset: duplicates after");
        e.sink.set_ready(100, 100);
    endtask

    // Random traffic: n operations
    task phase_random(int unsigned n);
        begin_phase("random");
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned pick;
            int unsigned q;
            if (i % 40 == 0) begin
                e.sink.set_ready(rng.range(20, 100), rng.range(20, 100));
                e.order.act_pct    = rng.percent(50) ? rng.range(5, 50) : 0;
                e.order.wr_lat_min = 10;
                e.order.wr_lat_max = rng.range(20, 300);
            end
            pick = rng.range(0, 99);
            q    = pool[rng.range(0, pool.size()-1)];
            if (pick < 55) begin
                e.drv.push(new_read(q));
            end else if (pick < 85) begin
                random_dup();
            end else if (pick < 85 + notice_pct) begin
                random_notice();
            end else begin
                tick(rng.range(20, 200));
            end
            tick(rng.range(0, 8));
        end
        wait_pushed();
        e.order.act_pct = 0;
        wait_quiet("random");
        e.sink.set_ready(100, 100);
    endtask

    // Candidates of a duplicate of QP q (valid entries of the QPN)
    function int unsigned cands(int unsigned q);
        int unsigned c;
        c = 0;
        foreach (e.model.valid[i]) if (e.model.valid[i] && e.model.rec[i].qpn == q) c++;
        return c;
    endfunction

    // A duplicate whose decision the model can tell: of an idle entry, of a queued entry
    // behind the one being sent, of the entry being sent far from its end, or of no entry;
    // one at a time
    task random_dup();
        int unsigned kind;
        bit          ans;
        int          ent;
        rdrsp_read   r;
        rdrsp_job    j;
        wait_pushed();
        while (e.model.dups_pending() != 0) tick();
        kind = rng.range(0, 7);
        ent  = -1;
        j    = e.model.job;
        if (kind >= 4 && j != null && !j.ended && e.model.sq.size() > 0) begin
            // a queued entry behind the one being sent
            int unsigned rem;
            int unsigned x;
            rem = e.model.rec[j.idx].count() - j.nx;
            x   = e.model.sq[rng.range(0, e.model.sq.size()-1)];
            if (rem > 2 * cands(e.model.rec[x].qpn) + 6) ent = x;
        end
        if ((kind == 2 || kind == 3 || (kind >= 4 && ent < 0)) && j != null && !j.ended) begin
            // the entry being sent, far from its end
            int unsigned rem;
            rem = e.model.rec[j.idx].count() - j.nx;
            if (rem > 2 * cands(e.model.rec[j.idx].qpn) + 6) ent = j.idx;
        end
        if (kind != 0 && ent < 0) begin
            // an idle entry, mostly outside the margin
            int unsigned start;
            start = rng.range(0, entries - 1);
            for (int unsigned k = 0; k < entries; k++) begin
                int unsigned x;
                x = (start + k) % entries;
                if (e.model.valid[x] && e.model.st[x] == 0 && (e.model.ahead(
                        x
                    ) >= margin || rng.percent(
                        10
                    ))) begin
                    ent = x;
                    break;
                end
            end
        end
        if (ent >= 0) begin
            r = e.model.rec[ent];
            push_dup(dup_of(r.qpn, r.psn + 24'(rng.range(0, r.count() - 1))), ans);
        end else begin
            int unsigned q;
            q = pool[rng.range(0, pool.size()-1)];
            push_dup(dup_of(q, qp_epsn[q] + 24'(rng.range(0, 100))), ans);
        end
    endtask

    // A notice of a QP with nothing of it pushed in the last cycles or still undecided
    task random_notice();
        int unsigned       q;
        bit          [2:0] s;
        q = pool[rng.range(0, pool.size()-1)];
        wait_pushed();
        while (e.model.qpn_pending(
            q
        ) || (e.drv.last_push.exists(
            q
        ) && e.cycle < e.drv.last_push[q] + 8))
            tick();
        case (rng.range(
            0, 3
        ))
            0: s = `OMR_QPS_RESET;
            1: s = `OMR_QPS_INIT;
            2: s = `OMR_QPS_ERROR;
            default: s = `OMR_QPS_RTS;
        endcase
        e.drv.notice(q, s);
        tick(1);
        if (s != `OMR_QPS_RTS) begin
            // created again: same or another initial PSN
            if (rng.percent(50)) qp_epsn[q] = 24'(rng.next32());
            else qp_epsn[q] = qp_epsn[q] - 24'(rng.range(0, 20));
        end
    endtask

    virtual task body();
        // wait for the power-on reset to end
        while (vif.rst !== 1'b1) tick();
        while (vif.rst !== 1'b0) tick();
        tick(4);
        for (int i = 0; i < 6; i++) pool.push_back(fresh_qpn());
        qp_epsn[pool[0]] = 24'hffffc0;
        if (want("basic")) phase_basic();
        if (want("bp")) phase_bp();
        if (want("dup_idle")) phase_dup_idle();
        if (want("dup_q")) phase_dup_queued();
        if (want("dup_send")) phase_dup_sending();
        if (want("dup_boundary", 1'b0)) phase_dup_boundary();
        if (want("dup_miss")) phase_dup_miss();
        if (want("room")) phase_room();
        if (want("order")) phase_order();
        if (want("notice")) phase_notice();
        if (want("random")) phase_random(600);
        if (want("reset")) phase_reset();
        wait_quiet("end");
    endtask

    virtual function void final_check();
        if (n_phase == 0) omr_log::error("RDRSP_CASE", {"no phase selected by +phases=", phases});
    endfunction
endclass
