// ctx_err_test: DMA errors on fills and write-backs (the Context cache document, "Errors", "Fill
// and write-back engines", "Hazards and races"). Background traffic from clients 1 and 3 on hot
// QPs of the other sets; the QP error output's ready is random. Per iteration, for a random
// working QP X of set s, the background traffic is kept away from s (excluded from it, and what it
// drew before the exclusion, held at a port or in the cache, drained first); X is first written
// and read (cached, dirty) and evicted until its write-back is answered. The write-back shows
// that X's line was replaced, and only a miss of X allocates it again, so X is not cached while
// no other request of X is accepted and no fill of X requested: checked (ERR_SETUP) before the
// variant's first request of X. Then by variant (iteration mod 4):
// 0. X's next fill fails (err on every beat or on one beat): reads of X from clients 0 and 4 and
//    partial writes of both, merged into the failing fill, see the error line (every word zero but
//    the state field, OMR_QPS_ERROR) and the writes are dropped; one report of X on the QP error
//    output; X evicted: no write-back (the error line is clean); a read of X then misses, issues
//    no fill (X poisoned: refused, ERR_POISON_FILL otherwise) and returns the error line; the
//    register-file client's whole-line write clears it (the line then takes partial writes);
// 1. as 0, but the register-file client's whole-line write is merged into the failing fill: the
//    requests before it see the error line, those after it its data (the poison is cleared);
// 2. X's write-back is answered with an error once or twice: it is sent again, three attempts at
//    most, the last succeeds (ERR_WB_ATTEMPTS), no report; a read of X issued while the retries
//    run returns the latest line (DRAM is read only after the successful write);
// 3. X's write-back fails all three attempts: exactly three write requests (ERR_WB_ATTEMPTS), one
//    report of X, X poisoned: a read of X issued during the retries issues no fill and returns
//    the error line; then cleared as in 0.
// After the clearing (variants 0, 1, 3) X is evicted again: it must be written back
// (ERR_NOT_DIRTY) and its next read must fill from DRAM (ERR_STILL_POISONED otherwise). Every
// response and write-back is checked against the model (ctx_model error mode: no write-back of
// an error line, WB_ERROR_LINE); every report is checked by the monitor (announced, status);
// counter events in the final checks, with the refused fills as miss events without a DMA read.
// Plusargs: +iters=N (12).
class ctx_err_test extends ctx_test_base;
    int unsigned     iters;
    int unsigned     n_fill_err;
    int unsigned     n_wb_retry_ok;
    int unsigned     n_wb_exhausted;
    int unsigned     n_refused_seen;
    int unsigned     n_cleared;
    int unsigned     n_dropped_seen;
    longint unsigned n_refused;

    function new(virtual omr_clk_if ci, virtual ctx_client_if cvif[5], virtual ctx_dma_if dvif,
                 virtual ctx_status_if svif, int unsigned num_qp, int unsigned qpn_w,
                 int unsigned entries, int unsigned ways, int unsigned rob_entries,
                 int unsigned data_w);
        int unsigned n;
        super.new("ctx_err_test", ci, cvif, dvif, svif, num_qp, qpn_w, entries, ways, rob_entries,
                  data_w, 0);
        iters = 12;
        if ($value$plusargs("iters=%d", n)) iters = n;
        if (!$value$plusargs("qperr_ready_pct=%d", n)) e.qperr_ready_pct = 40;
        n_fill_err     = 0;
        n_wb_retry_ok  = 0;
        n_wb_exhausted = 0;
        n_refused_seen = 0;
        n_cleared      = 0;
        n_dropped_seen = 0;
        n_refused      = 0;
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

    // Wait until a read is answered (a write: accepted); ERR_TIMEOUT otherwise.
    protected task wait_done(ctx_req r, int unsigned timeout = 5000);
        for (int unsigned i = 0; i < timeout; i++) begin
            if (r.write ? r.accepted : r.responded) return;
            e.wait_cycles(1);
        end
        omr_log::error(
            "ERR_TIMEOUT", $sformatf(
            "cycle %0d: %s not done after %0d cycles", e.cycle, r.convert2string(), timeout));
    endtask

    protected function int unsigned other_of_set(int unsigned x, int unsigned k);
        int unsigned per_set;
        per_set = cfg.num_qp / cfg.sets;
        return (x + (1 + (k % (per_set - 1))) * cfg.sets) % cfg.num_qp;
    endfunction

    // Read other QPs of X's set one at a time until a new write-back request of X is seen (not
    // waiting for its response); seen = 0 if none came.
    protected task evict_wb(int unsigned x, output bit seen);
        longint unsigned wb0;
        int unsigned     k0;
        ctx_req          ry;
        wb0  = e.dma.wb_requests(x);
        seen = 1'b0;
        k0   = rng.range(0, 1000);
        for (int t = 0; t < 8 * cfg.ways + 8 && !seen; t++) begin
            ry = rd(other_of_set(x, k0 + t), 2);
            e.drv[2].push(ry);
            for (int unsigned i = 0; i < 5000 && !ry.responded && !seen; i++) begin
                e.wait_cycles(1);
                seen = e.dma.wb_requests(x) != wb0;
            end
        end
    endtask

    // Read 4 x CTX_WAYS + 4 other QPs of X's set one at a time (X, untouched meanwhile, is evicted
    // by the replacement; checked by probe)
    protected task evict_clean(int unsigned x);
        int unsigned k0;
        ctx_req      ry;
        k0 = rng.range(0, 1000);
        for (int t = 0; t < 4 * cfg.ways + 4; t++) begin
            ry = rd(other_of_set(x, k0 + t), 2);
            e.drv[2].push(ry);
            wait_done(ry);
        end
    endtask

    // Wait until no write-back of X is outstanding and none has started for 600 cycles (more than
    // a write latency): the retries are over.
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
        if (calm < 600) begin
            omr_log::error("ERR_TIMEOUT", $sformatf(
                           "cycle %0d: write-backs of QP %0d never settled", e.cycle, x));
        end
    endtask

    // Precondition of a variant's first request of X, after the write-back that evicted X: since
    // the setup began (nothing of X in flight then) the only requests of X accepted are the
    // setup's write and read (a_exp: the count before them plus 2), and no fill of X was
    // requested since the write-back (f_wb: the count then). X is then not cached (the Context
    // cache document: a write-back is that of a dirty victim, and only a miss of X allocates
    // X's line, at its decision or at its parked retry). ERR_SETUP otherwise.
    protected function bit check_evicted(int unsigned it, int unsigned x, longint unsigned a_exp,
                                         longint unsigned f_wb);
        if (e.mon.accepts(x) == a_exp && e.dma.fill_requests(x) == f_wb) return 1'b1;
        omr_log::error("ERR_SETUP", $sformatf(
                       {
                           "iteration %0d: QP %0d: %0d requests accepted since its setup began ",
                           "(expected 2) and %0d fills since its write-back (expected 0): it ",
                           "may be cached again"
                       },
                       it,
                       x,
                       e.mon.accepts(
                           x
                       ) - (a_exp - 2),
                       e.dma.fill_requests(
                           x
                       ) - f_wb
                       ));
        return 1'b0;
    endfunction

    protected task wait_report(int unsigned x);
        for (int unsigned i = 0; i < 5000 && e.mon.qperr_pending(x) != 0; i++) e.wait_cycles(1);
        if (e.mon.qperr_pending(x) != 0) begin
            omr_log::error("ERR_NO_REPORT", $sformatf(
                           "cycle %0d: no QP error report of QP %0d within 5000 cycles", e.cycle, x
                           ));
        end
    endtask

    // Read X alone (background traffic paused, everything quiet) and tell whether it hit (hit
    // event, the Context cache document "Counter events": the line was present with its data)
    protected task probe(int unsigned x, output bit hit);
        longint unsigned h0;
        ctx_req          r;
        e.start_traffic(5'b00000);
        e.wait_quiet();
        h0 = e.mon.ep_evt[0];
        r  = rd(x);
        e.drv[0].push(r);
        wait_done(r);
        e.wait_cycles(4);
        hit = e.mon.ep_evt[0] != h0;
        e.start_traffic(5'b01010);
    endtask

    // X poisoned and its error line cached or not: a read must issue no fill and return the error
    // line; evict X first and check that the read missed (a refused fill)
    protected task check_poisoned(int unsigned it, int unsigned x);
        longint unsigned f0;
        bit              hit;
        hit = 1'b1;
        for (int k = 0; k < 3 && hit; k++) begin
            evict_clean(x);
            f0 = e.dma.fill_requests(x);
            probe(x, hit);
            if (e.dma.fill_requests(x) != f0) begin
                omr_log::error("ERR_POISON_FILL", $sformatf(
                               "iteration %0d: a read of poisoned QP %0d issued a fill", it, x));
            end
            if (!hit) begin
                n_refused++;
                n_refused_seen++;
            end
        end
        if (hit) begin
            omr_log::error("ERR_SETUP", $sformatf(
                           "iteration %0d: QP %0d still cached after 3 eviction rounds", it, x));
        end
    endtask

    // Clear X with the register-file client's whole-line write, check a partial write applies,
    // then evict X: written back (dirty), and the next read fills from DRAM.
    protected task clear_and_check(int unsigned it, int unsigned x, bit do_write);
        ctx_req          w;
        ctx_req          r;
        bit              seen;
        longint unsigned f0;
        if (do_write) begin
            w = wr_full(x);
            e.drv[4].push(w);
            r = rd(x);
            e.drv[0].push(r);
            wait_done(r);
        end
        w = wr(x);
        r = rd(x);
        e.drv[0].push(w);
        e.drv[0].push(r);
        wait_done(r);
        n_cleared++;
        evict_wb(x, seen);
        if (!seen) begin
            omr_log::error("ERR_NOT_DIRTY", $sformatf(
                           {
                               "iteration %0d: QP %0d, written by the register file after its ",
                               "error, was evicted without a write-back"
                           },
                           it,
                           x
                           ));
            return;
        end
        wait_wb_settled(x);
        f0 = e.dma.fill_requests(x);
        r  = rd(x);
        e.drv[0].push(r);
        wait_done(r);
        if (e.dma.fill_requests(x) == f0) begin
            omr_log::error("ERR_STILL_POISONED", $sformatf(
                           {
                               "iteration %0d: QP %0d, cleared by a whole-line write and written ",
                               "back, was read without a fill"
                           },
                           it,
                           x
                           ));
        end
    endtask

    protected task fill_err_iter(int unsigned it, int unsigned x, int unsigned variant);
        ctx_req          q  [$];
        longint unsigned f0;
        longint unsigned d0;
        ctx_req          r;
        f0 = e.dma.fill_requests(x);
        d0 = e.model.n_dropped;
        e.dma.inject_rd_err(x);
        e.model.set_error(x);
        e.mon.expect_qperr(x);
        // Requests merged into the failing fill
        q.push_back(rd(x, 0));
        q.push_back(wr(x, 4));
        q.push_back(rd(x, 4));
        if (variant == 1) q.push_back(wr_full(x));
        q.push_back(wr(x, 0));
        q.push_back(rd(x, 0));
        q.push_back(rd(x, 4));
        foreach (q[i]) e.drv[q[i].client].push(q[i]);
        foreach (q[i]) wait_done(q[i]);
        if (e.dma.fill_requests(x) != f0 + 1) begin
            omr_log::error("ERR_SETUP", $sformatf(
                           "iteration %0d: %0d fills of evicted QP %0d, expected 1",
                           it,
                           e.dma.fill_requests(
                               x
                           ) - f0,
                           x
                           ));
        end
        n_fill_err++;
        wait_report(x);
        if (e.model.n_dropped > d0) n_dropped_seen++;
        if (variant == 0) begin
            // The error line is clean (never written back: WB_ERROR_LINE) and X is poisoned
            check_poisoned(it, x);
            clear_and_check(it, x, 1'b1);
        end else begin
            clear_and_check(it, x, 1'b0);
        end
    endtask

    protected task wb_err_iter(int unsigned it, int unsigned x, int unsigned n_err,
                               longint unsigned a_exp);
        bit                       seen;
        longint unsigned          w0;
        longint unsigned          f0;
        ctx_req                   r;
        bit              [1023:0] v;
        w0 = e.dma.wb_requests(x);
        f0 = e.dma.fill_requests(x);
        for (int k = 0; k < n_err; k++) e.dma.inject_wr_err(x);
        if (n_err == 3) e.mon.expect_qperr(x);
        evict_wb(x, seen);
        if (!seen) begin
            omr_log::error("ERR_SETUP", $sformatf(
                           "iteration %0d: no write-back of dirty QP %0d", it, x));
            return;
        end
        if (!check_evicted(it, x, a_exp, e.dma.fill_requests(x))) return;
        // A read of X while its write-back (and its retries) are under way
        if (n_err == 3) e.model.set_error(x, 3);
        r = rd(x, 1 + 2 * rng.range(0, 1));
        e.drv[r.client].push(r);
        wait_wb_settled(x);
        wait_done(r);
        if (e.dma.wb_requests(x) - w0 != ((n_err == 3) ? 3 : n_err + 1)) begin
            omr_log::error("ERR_WB_ATTEMPTS", $sformatf(
                           {
                               "iteration %0d: QP %0d write-back with %0d error responses ",
                               "injected took %0d write requests, expected %0d"
                           },
                           it,
                           x,
                           n_err,
                           e.dma.wb_requests(
                               x
                           ) - w0,
                           (n_err == 3) ? 3 : n_err + 1
                           ));
        end
        if (n_err < 3) begin
            v = e.dram.read_line(x);
            if (v != e.model.get(x).line) begin
                omr_log::error("ERR_WB_DRAM", $sformatf(
                               "iteration %0d: QP %0d in DRAM differs from its line after %0d %s",
                               it,
                               x,
                               n_err,
                               "failed write attempts and a successful one"
                               ));
            end
            if (e.dma.fill_requests(x) != f0 + 1) begin
                omr_log::error("ERR_SETUP", $sformatf(
                               "iteration %0d: %0d fills of QP %0d after its write-back",
                               it,
                               e.dma.fill_requests(
                                   x
                               ) - f0,
                               x
                               ));
            end
            n_wb_retry_ok++;
            return;
        end
        wait_report(x);
        n_wb_exhausted++;
        // The read behind the failed write-back parked, then its fill was refused
        n_refused++;
        if (e.dma.fill_requests(x) != f0) begin
            omr_log::error("ERR_POISON_FILL", $sformatf(
                           {
                               "iteration %0d: QP %0d was filled from its stale DRAM copy after ",
                               "its write-back failed three times"
                           },
                           it,
                           x
                           ));
        end
        check_poisoned(it, x);
        clear_and_check(it, x, 1'b1);
    endtask

    protected task one_iter(int unsigned it, int unsigned x, int unsigned variant);
        bit              seen;
        ctx_req          w;
        ctx_req          r;
        longint unsigned a_exp;
        longint unsigned f_wb;
        e.stim.exclude_en  = 1'b1;
        e.stim.exclude_set = cfg.set_of(x);
        // A request of X's set that a background client drew before the exclusion (held at its
        // port, or parked, queued or spilled in the cache) would still reach the set; one of X
        // itself, accepted after X's eviction, would fill X again. Let them all finish first.
        e.start_traffic(5'b00000);
        e.wait_quiet();
        e.start_traffic(5'b01010);
        // X cached and dirty, then written back (a clean start for every variant)
        a_exp = e.mon.accepts(x) + 2;
        w     = wr(x);
        r     = rd(x);
        e.drv[0].push(w);
        e.drv[0].push(r);
        wait_done(r);
        if (variant >= 2) begin
            wb_err_iter(it, x, (variant == 3) ? 3 : 1 + rng.range(0, 1), a_exp);
        end else begin
            evict_wb(x, seen);
            f_wb = e.dma.fill_requests(x);
            if (!seen) begin
                omr_log::error("ERR_SETUP", $sformatf(
                               "iteration %0d: no write-back of dirty QP %0d", it, x));
            end else begin
                wait_wb_settled(x);
                if (check_evicted(it, x, a_exp, f_wb)) fill_err_iter(it, x, variant);
            end
        end
        omr_log::info(name, $sformatf("iteration %0d variant %0d: QP %0d done", it, variant, x));
        e.stim.exclude_en = 1'b0;
    endtask

    virtual task body();
        int unsigned used[int unsigned];
        int unsigned x;
        e.stim.set_profile(ctx_stim::HOT);
        e.stim.write_pct   = 40;
        e.drv[1].issue_pct = 30;
        e.drv[3].issue_pct = 30;
        e.start_traffic(5'b01010);
        e.wait_init();
        for (int unsigned it = 0; it < iters; it++) begin
            x = cfg.work_lo + rng.range(0, cfg.work_n - 1);
            one_iter(it, x, it % 4);
        end
        final_checks(n_refused);
        $display("COVER err.fill_error %0d", n_fill_err);
        $display("COVER err.write_back_resent_ok %0d", n_wb_retry_ok);
        $display("COVER err.write_back_exhausted %0d", n_wb_exhausted);
        $display("COVER err.refused_fill %0d", n_refused_seen);
        $display("COVER err.poison_cleared %0d", n_cleared);
        require("fills answered with an error", n_fill_err, iters / 2);
        require("failed fills with a dropped write merged", n_dropped_seen, iters / 2);
        require("write-backs resent and then written", n_wb_retry_ok, iters / 4);
        require("write-backs failed three times", n_wb_exhausted, iters / 4);
        require("reads of a poisoned evicted QP refused", n_refused_seen, iters / 2);
        require("QP error reports taken", e.mon.n_qperr, (iters * 3) / 4);
        require("poisoned QPs cleared by a whole-line write", n_cleared, (iters * 3) / 4);
    endtask
endclass
