// ctx_poison_many_test: many poisoned QPs (the Context cache document, "Errors": a failed fill
// or a write-back failing every attempt poisons its own QP, a poisoned QP is never filled from
// DRAM until the register-file client rewrites its whole line, however many QPs are poisoned,
// and a mark takes from the other QPs no way, write-back entry or queue room). No background
// traffic. Plusargs: +case=fill (default) or wb, +bad, +wb, +answer_cycles (5,000).
// +case=fill: more QPs of one set poisoned by failed fills than the set has ways.
// In a random set s: the other QPs of s (ways + 1, or what is left of the set) are written and
// read first (dirty, cached, so the failing fills must evict dirty lines); then +bad QPs of s
// (4 x CTX_WAYS, at most the QPs per set less 2: 16 in enclosure-100g, 6 in boot-25g), never
// accessed before, are read one after another, each fill answered with an error: each read
// returns the error line (the scoreboard, against the model's error mode), one fill each, one
// report each. Then every other QP of s is read, partially written and read again: each within
// +answer_cycles (5,000) of its request, else POISON_BLOCKS names the QP and the poisoned QPs
// of its set. Then each poisoned QP is read again: the error line, and no fill
// (ERR_POISON_FILL). Last, the first poisoned QP is cleared by the register-file client's
// whole-line write and takes a partial write; every other QP of s is read once more.
// +case=wb: write-backs failing every attempt on more QPs than there are write-back entries
// (+wb: 36 QPs of one set in enclosure-100g, 2 x 16 + 4; 48 at boot-25g, six of each set's
// eight). Per QP, one at a time: written and read (dirty), its next write-back answered with an
// error on all three attempts, evicted by reads of two (boot-25g) or five other QPs of its set
// (the evictors), one report. Each eviction must start its write-back within +answer_cycles
// (POISON_BLOCKS). Then, per set used, the evictors are written (every way dirty) and a
// poisoned QP of the set is read: its refused fill needs a dirty victim, so a write-back entry,
// and must be answered in time with the error line, without a fill (ERR_POISON_FILL).
class ctx_poison_many_test extends ctx_test_base;
    int unsigned n_bad;
    int unsigned n_wb;
    string       tcase;
    int unsigned n_wb_failed;
    int unsigned answer_cycles;
    int unsigned n_fill_err;
    int unsigned n_other_served;

    function new(virtual omr_clk_if ci, virtual ctx_client_if cvif[5], virtual ctx_dma_if dvif,
                 virtual ctx_status_if svif, int unsigned num_qp, int unsigned qpn_w,
                 int unsigned entries, int unsigned ways, int unsigned rob_entries,
                 int unsigned data_w);
        int unsigned n;
        int unsigned per_set;
        super.new("ctx_poison_many_test", ci, cvif, dvif, svif, num_qp, qpn_w, entries, ways,
                  rob_entries, data_w, 0);
        per_set = cfg.num_qp / cfg.sets;
        n_bad   = 4 * cfg.ways;
        if ($value$plusargs("bad=%d", n)) n_bad = n;
        if (n_bad > per_set - 2) n_bad = per_set - 2;
        n_wb = (cfg.ways == 2) ? 6 * cfg.sets : 36;
        if ($value$plusargs("wb=%d", n)) n_wb = n;
        tcase = "fill";
        void'($value$plusargs("case=%s", tcase));
        answer_cycles = 5000;
        if ($value$plusargs("answer_cycles=%d", n)) answer_cycles = n;
        if (!$value$plusargs("qperr_ready_pct=%d", n)) e.qperr_ready_pct = 40;
        n_fill_err     = 0;
        n_other_served = 0;
        n_wb_failed    = 0;
    endfunction

    protected function ctx_req rd(int unsigned qpn, int unsigned c = 0);
        ctx_req r;
        r = new(c, qpn, 1'b0);
        return r;
    endfunction

    // A partial write (never all 16 words)
    protected function ctx_req wr(int unsigned qpn, int unsigned c = 0);
        ctx_req      r;
        int unsigned k;
        k       = rng.range(0, 15);
        r       = new(c, qpn, 1'b1);
        r.wmask = e.stim.random_mask(0) & ~(16'h0001 << k);
        if (r.wmask == 16'h0000) r.wmask = 16'h0001 << ((k + 1) % 16);
        r.wdata = e.stim.random_line();
        return r;
    endfunction

    // The register-file client's whole-line write
    protected function ctx_req wr_full(int unsigned qpn);
        ctx_req r;
        r       = new(`OMR_CTXC_REGS, qpn, 1'b1);
        r.wmask = 16'hffff;
        r.wdata = e.stim.random_line();
        return r;
    endfunction

    // Wait until r is answered (a write: accepted) within answer_cycles; otherwise the error id
    // with what, and ok = 0
    protected task wait_answer(ctx_req r, string id, string what, output bit ok);
        for (int unsigned i = 0; i < answer_cycles; i++) begin
            if (r.write ? r.accepted : r.responded) begin
                ok = 1'b1;
                return;
            end
            e.wait_cycles(1);
        end
        ok = 1'b0;
        omr_log::error(id, $sformatf(
                       "cycle %0d: %s not %s within %0d cycles: %s",
                       e.cycle,
                       r.convert2string(),
                       r.write ? "accepted" : "answered",
                       answer_cycles,
                       what
                       ));
    endtask

    protected task wait_report(int unsigned x);
        for (int unsigned i = 0; i < 5000 && e.mon.qperr_pending(x) != 0; i++) e.wait_cycles(1);
        if (e.mon.qperr_pending(x) != 0) begin
            omr_log::error("ERR_NO_REPORT", $sformatf(
                           "cycle %0d: no QP error report of QP %0d within 5000 cycles", e.cycle, x
                           ));
        end
    endtask

    // Read, partially write and read again QP x, each answered in time (POISON_BLOCKS)
    protected task serve_other(int unsigned x, string what, output bit ok);
        ctx_req r0;
        ctx_req w;
        ctx_req r1;
        r0 = rd(x, 1);
        w  = wr(x, 1);
        r1 = rd(x, 1);
        e.drv[1].push(r0);
        e.drv[1].push(w);
        e.drv[1].push(r1);
        wait_answer(r0, "POISON_BLOCKS", what, ok);
        if (ok) wait_answer(w, "POISON_BLOCKS", what, ok);
        if (ok) wait_answer(r1, "POISON_BLOCKS", what, ok);
        if (ok) n_other_served++;
    endtask

    virtual task body();
        e.start_traffic(5'b00000);
        e.wait_init();
        if (tcase == "wb") body_wb();
        else if (tcase == "fill") body_fill();
        else omr_log::error("POISON_CASE", {"unknown +case=", tcase, " (fill or wb)"});
    endtask

    // Wait until no write-back of x is outstanding and none has started for 600 cycles (more
    // than a write latency): its attempts are over
    protected task wait_wb_settled(int unsigned x);
        longint unsigned n0;
        int unsigned     calm;
        calm = 0;
        n0   = e.dma.wb_requests(x);
        for (int unsigned i = 0; i < 20000 && calm < 600; i++) begin
            e.wait_cycles(1);
            if (e.dma.wb_outstanding(x) || e.dma.wb_requests(x) != n0) calm = 0;
            else calm++;
            n0 = e.dma.wb_requests(x);
        end
        if (calm < 600)
            omr_log::error("ERR_TIMEOUT", $sformatf(
                           "cycle %0d: write-backs of QP %0d never settled", e.cycle, x));
    endtask

    // Write-backs failing every attempt on n_wb QPs (+case=wb)
    protected task body_wb();
        int unsigned     per_set;
        int unsigned     n_ev;
        int unsigned     s0;
        int unsigned     sets_used;
        int unsigned     bad       [$];
        int unsigned     first_of  [int unsigned];
        bit              ok;
        ctx_req          r;
        ctx_req          w;
        longint unsigned w0;
        longint unsigned f0;
        string           what;
        per_set = cfg.num_qp / cfg.sets;
        n_ev    = (cfg.ways + 1 < per_set - 6) ? cfg.ways + 1 : per_set - 6;
        if (n_ev < cfg.ways) n_ev = cfg.ways;
        // the poisoned QPs: per_set - n_ev of each set, from a random set on
        s0        = rng.range(0, cfg.sets - 1);
        sets_used = 0;
        for (int unsigned j = 0; j < cfg.sets && bad.size() < n_wb; j++) begin
            int unsigned st;
            st = (s0 + j) % cfg.sets;
            sets_used++;
            for (int unsigned k = n_ev; k < per_set && bad.size() < n_wb; k++)
            bad.push_back(st + k * cfg.sets);
        end
        omr_log::info(name, $sformatf(
                      {
                          "%0d QPs whose write-backs fail every attempt, in %0d sets from set ",
                          "%0d (%0d ways, %0d evictors a set)"
                      },
                      bad.size(),
                      sets_used,
                      s0,
                      cfg.ways,
                      n_ev
                      ));
        foreach (bad[i]) begin
            int unsigned x;
            int unsigned st;
            bit          seen;
            x  = bad[i];
            st = cfg.set_of(x);
            if (!first_of.exists(st)) first_of[st] = x;
            w = wr(x);
            r = rd(x);
            e.drv[0].push(w);
            e.drv[0].push(r);
            what =
                $sformatf("QP %0d, dirty, before its write-back fails (%0d failed before)", x, i);
            wait_answer(r, "POISON_BLOCKS", what, ok);
            if (!ok) return;
            w0 = e.dma.wb_requests(x);
            f0 = e.dma.fill_requests(x);
            for (int k = 0; k < 3; k++) e.dma.inject_wr_err(x);
            e.mon.expect_qperr(x);
            // evict x: reads of the evictors of its set, one at a time, until x's write-back starts
            seen = 1'b0;
            for (int unsigned t = 0; t < 2 * n_ev && !seen; t++) begin
                ctx_req ry;
                ry = rd(st + (t % n_ev) * cfg.sets, 2);
                e.drv[2].push(ry);
                what = $sformatf(
                    "an evictor of QP %0d, %0d write-backs failed every attempt before it", x, i);
                wait_answer(ry, "POISON_BLOCKS", what, ok);
                if (!ok) return;
                for (int unsigned c = 0; c < 16 && !seen; c++) begin
                    e.wait_cycles(1);
                    seen = e.dma.wb_requests(x) != w0;
                end
            end
            for (int unsigned c = 0; c < 400 && !seen; c++) begin
                e.wait_cycles(1);
                seen = e.dma.wb_requests(x) != w0;
            end
            if (!seen) begin
                omr_log::error("POISON_BLOCKS", $sformatf(
                               {
                                   "cycle %0d: dirty QP %0d was not written back after %0d reads ",
                                   "of other QPs of its set (%0d ways), with %0d write-backs ",
                                   "failed every attempt before"
                               },
                               e.cycle,
                               x,
                               2 * n_ev,
                               cfg.ways,
                               i
                               ));
                return;
            end
            e.model.set_error(x, 3);
            wait_wb_settled(x);
            wait_report(x);
            if (e.dma.wb_requests(x) - w0 != 3)
                omr_log::error("ERR_WB_ATTEMPTS", $sformatf(
                               "QP %0d: %0d write requests for a write-back failing every attempt, expected 3",
                               x,
                               e.dma.wb_requests(
                                   x
                               ) - w0
                               ));
            if (e.dma.fill_requests(x) != f0)
                omr_log::error(
                    "ERR_POISON_FILL", $sformatf(
                    "QP %0d was filled from DRAM after its write-back failed every attempt", x));
            n_wb_failed++;
        end
        // per set: every way dirty, then a read of a poisoned QP of the set (a refused fill that
        // needs a dirty victim)
        foreach (first_of[st]) begin
            for (int unsigned k = 0; k < n_ev; k++) begin
                w = wr(st + k * cfg.sets, 1);
                r = rd(st + k * cfg.sets, 1);
                e.drv[1].push(w);
                e.drv[1].push(r);
                what = $sformatf(
                    "an evictor of set %0d after %0d write-backs failed every attempt",
                    st,
                    bad.size()
                );
                wait_answer(r, "POISON_BLOCKS", what, ok);
                if (!ok) return;
            end
            f0 = e.dma.fill_requests(first_of[st]);
            r  = rd(first_of[st], 3);
            e.drv[3].push(r);
            what = $sformatf(
                {
                    "a read of poisoned QP %0d, whose set's ways are dirty, after %0d write-backs ",
                    "failed every attempt: it needs a write-back entry"
                },
                first_of[st],
                bad.size()
            );
            wait_answer(r, "POISON_BLOCKS", what, ok);
            if (!ok) return;
            if (e.dma.fill_requests(first_of[st]) != f0)
                omr_log::error("ERR_POISON_FILL", $sformatf(
                               "QP %0d was filled from DRAM after its write-back failed every attempt",
                               first_of[st]
                               ));
            n_other_served++;
        end
        e.wait_quiet();
        $display("COVER poison_many.write_back_failed %0d", n_wb_failed);
        $display("COVER poison_many.dirty_sets_served %0d", n_other_served);
        require("write-backs failed every attempt", n_wb_failed, bad.size());
        require("sets with every way dirty served after them", n_other_served, sets_used);
    endtask

    // Failed fills on n_bad QPs of one set (+case=fill)
    protected task body_fill();
        int unsigned     s;
        int unsigned     per_set;
        int unsigned     bad     [$];
        int unsigned     other   [$];
        bit              ok;
        ctx_req          r;
        ctx_req          w;
        longint unsigned f0;
        string           what;
        string           held;
        s       = rng.range(0, cfg.sets - 1);
        per_set = cfg.num_qp / cfg.sets;
        for (int unsigned k = 0; k < per_set; k++) begin
            if (k < n_bad) bad.push_back(s + k * cfg.sets);
            else if (other.size() < cfg.ways + 1) other.push_back(s + k * cfg.sets);
        end
        omr_log::info(name, $sformatf(
                      "set %0d (%0d ways): %0d QPs poisoned by failed fills, %0d other QPs",
                      s,
                      cfg.ways,
                      bad.size(),
                      other.size()
                      ));
        held = $sformatf(
            "a QP of set %0d, which holds %0d QPs poisoned by failed fills and %0d ways, is held",
            s,
            bad.size(),
            cfg.ways
        );
        // the other QPs cached and dirty
        foreach (other[j]) begin
            w = wr(other[j]);
            r = rd(other[j]);
            e.drv[0].push(w);
            e.drv[0].push(r);
            wait_answer(r, "POISON_SETUP", "before any error", ok);
            if (!ok) return;
        end
        // the failed fills, one QP at a time
        foreach (bad[i]) begin
            f0 = e.dma.fill_requests(bad[i]);
            e.dma.inject_rd_err(bad[i]);
            e.model.set_error(bad[i]);
            e.mon.expect_qperr(bad[i]);
            r = rd(bad[i], 0);
            e.drv[0].push(r);
            what = $sformatf("the read of poisoned QP %0d of the set (%0d before it)", i + 1, i);
            wait_answer(r, "POISON_BLOCKS", what, ok);
            if (!ok) return;
            if (e.dma.fill_requests(bad[i]) != f0 + 1) begin
                omr_log::error("ERR_SETUP", $sformatf(
                               "QP %0d: %0d fills for its first read, expected 1",
                               bad[i],
                               e.dma.fill_requests(
                                   bad[i]
                               ) - f0
                               ));
            end
            n_fill_err++;
            wait_report(bad[i]);
        end
        // every other QP of the set is served
        foreach (other[j]) begin
            serve_other(other[j], held, ok);
            if (!ok) return;
        end
        // the poisoned QPs stay poisoned: the error line, no fill
        foreach (bad[i]) begin
            f0 = e.dma.fill_requests(bad[i]);
            r  = rd(bad[i], 3);
            e.drv[3].push(r);
            wait_answer(r, "POISON_BLOCKS", "a read of a poisoned QP", ok);
            if (!ok) return;
            if (e.dma.fill_requests(bad[i]) != f0) begin
                omr_log::error("ERR_POISON_FILL", $sformatf(
                               "QP %0d, poisoned by a failed fill and never rewritten, was filled from DRAM",
                               bad[i]
                               ));
            end
        end
        // the first poisoned QP cleared by a whole-line write: it then takes partial writes
        w = wr_full(bad[0]);
        e.drv[4].push(w);
        wait_answer(w, "POISON_BLOCKS", "the whole-line write that clears a poisoned QP", ok);
        if (!ok) return;
        serve_other(bad[0], "a QP cleared by its whole-line write", ok);
        if (!ok) return;
        foreach (other[j]) begin
            serve_other(other[j], held, ok);
            if (!ok) return;
        end
        e.wait_quiet();
        $display("COVER poison_many.fill_error %0d", n_fill_err);
        $display("COVER poison_many.other_served %0d", n_other_served);
        require("failed fills in the set", n_fill_err, bad.size());
        require("other QPs of the set served after the failed fills", n_other_served,
                2 * other.size() + 1);
    endtask
endclass
