// ctx_poison_many_test: more poisoned QPs in one set than the set has ways (the Context cache
// document, "Errors": a fill error poisons its own QP, a poisoned QP is never filled from DRAM
// until the register-file client rewrites its whole line, however many QPs are poisoned, and its
// mark takes from the other QPs no way, write-back entry or queue room). No background traffic.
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
class ctx_poison_many_test extends ctx_test_base;
    int unsigned n_bad;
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
        answer_cycles = 5000;
        if ($value$plusargs("answer_cycles=%d", n)) answer_cycles = n;
        if (!$value$plusargs("qperr_ready_pct=%d", n)) e.qperr_ready_pct = 40;
        n_fill_err     = 0;
        n_other_served = 0;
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
        e.start_traffic(5'b00000);
        e.wait_init();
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
