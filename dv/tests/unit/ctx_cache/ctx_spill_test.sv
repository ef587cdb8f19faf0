// ctx_spill_test: a shortage of miss resources holds only the misses that need it (the Context
// cache document, "Spill queue", "Blocked-miss table", "Decisions (stage 2)"). Hot QPs H (one
// line per way of the sets from NH on) are read into the cache. Per iteration:
// (A second pass of reads of H, with nothing spilled, clears any spill mark the loading left.)
// 1. the memory responder holds back the read data of one fill in each of sets 0 .. NH-1 (NH = 8,
//    4 in boot-25g): a read of a new QP of each such set;
// 2. NB reads of other new QPs of those sets (their sets have a fill in flight: they park, one
//    blocked-miss table entry each) are issued, NB = table entries + 2 (16 + 2, 8 + 2), so that at
//    least 2 find the table full and spill;
// 3. with nothing else in flight, the spilled requests are counted as the accepted client requests
//    not yet counted as hit, miss or merge (a spilled request is counted only when it comes back
//    and is decided again, section "Decisions (stage 2)"): at least 1 (NO_SPILL otherwise);
// 4. clients 1 and 3 read the hot QPs for 400 cycles: every read must be answered while the fills
//    are still held, each within 10 cycles of its acceptance (SLOW_HIT: the document's hit
//    latency of 8 cycles, "Latency and throughput", plus 2, as in ctx_noblock_test; the largest
//    seen is printed as a MEASURE line); the spill count
//    is taken again at the end (still at least 1, so the hits completed while requests were
//    spilled);
// 5. the fills are released: every parked and spilled read returns its line (scoreboard).
// The run fails unless hits completed while requests were spilled in every iteration (REACH).
// Response ready always high (no random stalls). Final checks as every test (model, DRAM, counter events).
// Plusargs: +iters=N (4).
class ctx_spill_test extends ctx_test_base;
    int unsigned     iters;
    int unsigned     hot_qps         [$];
    longint unsigned n_hits_spilled;
    int unsigned     n_iters_spilled;
    int unsigned     max_spilled;
    int unsigned     lat_max;

    function new(virtual omr_clk_if ci, virtual ctx_client_if cvif[5], virtual ctx_dma_if dvif,
                 virtual ctx_status_if svif, int unsigned num_qp, int unsigned qpn_w,
                 int unsigned entries, int unsigned ways, int unsigned rob_entries,
                 int unsigned data_w);
        int unsigned n;
        super.new("ctx_spill_test", ci, cvif, dvif, svif, num_qp, qpn_w, entries, ways, rob_entries,
                  data_w, 0);
        iters = 4;
        if ($value$plusargs("iters=%d", n)) iters = n;
        n_hits_spilled  = 0;
        n_iters_spilled = 0;
        max_spilled     = 0;
        lat_max         = 0;
    endfunction

    protected function ctx_req rd(int unsigned qpn);
        ctx_req r;
        r = new(0, qpn, 1'b0);
        return r;
    endfunction

    protected task wait_done(ctx_req r, int unsigned timeout);
        for (int unsigned i = 0; i < timeout; i++) begin
            if (r.responded) return;
            e.wait_cycles(1);
        end
        omr_log::error(
            "SPILL_TIMEOUT", $sformatf(
            "cycle %0d: %s not done after %0d cycles", e.cycle, r.convert2string(), timeout));
    endtask

    // Accepted client requests not yet counted as hit, miss or merge (spilled, or in the lookup
    // for a few cycles); read at a point where no client request was accepted for 16 cycles.
    protected task spilled_now(output int unsigned n);
        longint unsigned a0;
        a0 = e.mon.ep_accept;
        e.wait_cycles(16);
        while (e.mon.ep_accept != a0) begin
            a0 = e.mon.ep_accept;
            e.wait_cycles(16);
        end
        n = int'(e.mon.ep_accept - (e.mon.ep_evt[0] + e.mon.ep_evt[1] + e.mon.ep_evt[2]));
    endtask

    protected task one_iter(int unsigned it, int unsigned nh, int unsigned nb);
        int unsigned per_set;
        int unsigned held    [$];
        ctx_req      waiting [$];
        ctx_req      hits    [$];
        ctx_req      r;
        int unsigned s0;
        int unsigned s1;
        int unsigned base;
        per_set = cfg.num_qp / cfg.sets;
        // QPs of this iteration: indices base .. base + 3 (modulo the QPs per set) within each held
        // set, none cached (the previous iteration used the 4 indices before; the hot QPs are in
        // the other sets)
        base    = it * ((nb + nh - 1) / nh + 1);
        for (int unsigned s = 0; s < nh; s++) begin
            int unsigned q;
            q = s + (base % per_set) * cfg.sets;
            held.push_back(q);
            e.dma.hold_fill(q);
            r = rd(q);
            e.drv[0].push(r);
            waiting.push_back(r);
        end
        // Wait until every held fill is requested
        for (int unsigned i = 0; i < 2000; i++) begin
            bit all;
            all = 1'b1;
            foreach (held[j]) all &= e.dma.fill_outstanding(held[j]);
            if (all) break;
            e.wait_cycles(1);
        end
        for (int unsigned b = 0; b < nb; b++) begin
            int unsigned q;
            q = (b % nh) + ((base + 1 + b / nh) % per_set) * cfg.sets;
            r = rd(q);
            e.drv[(b%2==0)?0 : 2].push(r);
            waiting.push_back(r);
        end
        spilled_now(s0);
        // Hits of the hot QPs from clients 1 and 3
        for (int unsigned t = 0; t < 400; t++) begin
            for (int c = 1; c <= 3; c += 2) begin
                if (e.drv[c].queued() < 2) begin
                    r = rd(hot_qps[rng.range(0, hot_qps.size()-1)]);
                    e.drv[c].push(r);
                    hits.push_back(r);
                end
            end
            e.wait_cycles(1);
        end
        foreach (hits[i]) wait_done(hits[i], 200);
        spilled_now(s1);
        foreach (hits[i]) begin
            int unsigned l;
            if (!hits[i].responded) continue;
            l = int'(hits[i].rsp_cycle - hits[i].accept_cycle);
            if (l > lat_max) lat_max = l;
            if (l > 10) begin
                omr_log::error("SLOW_HIT", $sformatf(
                               "iteration %0d: %s answered %0d cycles after acceptance",
                               it,
                               hits[i].convert2string(),
                               l
                               ));
            end
        end
        foreach (held[j]) begin
            if (!e.dma.fill_outstanding(held[j])) begin
                omr_log::error(
                    "SPILL_SETUP", $sformatf(
                    "iteration %0d: the held fill of QP %0d completed during the hits", it, held[j]
                    ));
            end
        end
        foreach (waiting[i]) begin
            if (waiting[i].responded) begin
                omr_log::error("EARLY_RSP", $sformatf(
                               "iteration %0d: %s answered while its set's fill was held",
                               it,
                               waiting[i].convert2string()
                               ));
            end
        end
        omr_log::info(name, $sformatf(
                      {
                          "iteration %0d: %0d fills held, %0d misses behind them, spilled ",
                          "%0d before and %0d after %0d hits"
                      },
                      it,
                      nh,
                      nb,
                      s0,
                      s1,
                      hits.size()
                      ));
        if (s0 > max_spilled) max_spilled = s0;
        if (s0 == 0 || s1 == 0) begin
            omr_log::error(
                "NO_SPILL", $sformatf(
                "iteration %0d: spilled requests %0d before and %0d after the hits", it, s0, s1));
        end else begin
            n_iters_spilled++;
            n_hits_spilled += hits.size();
        end
        foreach (held[j]) e.dma.release_fill(held[j]);
        foreach (waiting[i]) wait_done(waiting[i], 20000);
    endtask

    virtual task body();
        int unsigned nh;
        int unsigned nb;
        int unsigned n_bmt;
        ctx_req      r;
        nh    = (cfg.data_w == 128) ? 4 : 8;
        // Blocked-miss table entries (the Context cache document, "Blocked-miss table")
        n_bmt = (cfg.data_w == 128) ? 8 : 16;
        nb    = n_bmt + 2;
        for (int c = 0; c < 5; c++) begin
            e.drv[c].rsp_ready_pct = 100;
            e.drv[c].stall_ppm     = 0;
        end
        e.wait_init();
        for (int unsigned s = nh; s < cfg.sets && hot_qps.size() < 64; s++) begin
            for (int unsigned w = 0; w < cfg.ways; w++) hot_qps.push_back(s + w * cfg.sets);
        end
        foreach (hot_qps[i]) begin
            r = rd(hot_qps[i]);
            e.drv[i%5].push(r);
        end
        e.wait_quiet();
        // The loading misses may have spilled (several per set), leaving spill marks on the hot
        // lines; a second pass of hits, decided while the spill queue is empty, clears them
        // (section "Line state"), so that the hot QPs' hits are not held by a later spill
        foreach (hot_qps[i]) begin
            r = rd(hot_qps[i]);
            e.drv[i%5].push(r);
        end
        e.wait_quiet();
        for (int unsigned it = 0; it < iters; it++) one_iter(it, nh, nb);
        final_checks();
        $display("COVER spill.hits_while_spilled %0d", n_hits_spilled);
        $display("COVER spill.max_spilled %0d", max_spilled);
        $display("MEASURE spill.hit_latency_max %0d", lat_max);
        require("iterations with hits completed while requests were spilled", n_iters_spilled,
                iters);
        require("hits completed while requests were spilled", n_hits_spilled, iters * 50);
    endtask
endclass
