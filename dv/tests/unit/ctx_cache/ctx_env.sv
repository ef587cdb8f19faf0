// ctx_env: the context cache test environment: backdoor DRAM, reference model, scoreboard, the
// DMA memory responder, five client drivers on one random stream, the monitor and coverage. One
// process steps them once per cycle in a fixed order (monitor, stream, drivers, DMA), so that
// acceptance and response order is seen exactly as at the ports. A reset (the top's rst,
// requested through omr_clk_if.pulse_reset) drops everything in flight: outstanding reads, the
// model's lines (they restart from DRAM) and the memory responder's queued requests (writes
// without a response never reach DRAM).
// The QP error output's ready is driven here, high with probability qperr_ready_pct (default 70,
// +qperr_ready_pct=N).
// Tasks for the tests: wait_init, start_traffic, stop_traffic, wait_quiet, read_range,
// flush_and_check_dram, check_events (counter events against the handshakes seen at the ports).
class ctx_env extends omr_env;
    ctx_tb_cfg            cfg;
    virtual omr_clk_if    ci;
    virtual ctx_status_if svif;
    ctx_dram              dram;
    ctx_model             model;
    ctx_coverage          cov;
    ctx_scoreboard        sb;
    ctx_dma_responder     dma;
    ctx_stim              stim;
    ctx_client_driver     drv             [5];
    ctx_monitor           mon;
    longint unsigned      cycle;
    int unsigned          n_resets;
    event                 cyc_ev;
    int unsigned          qperr_ready_pct;
    protected bit         in_rst;

    function new(string name, ctx_tb_cfg cfg, virtual omr_clk_if ci, virtual ctx_client_if cvif[5],
                 virtual ctx_dma_if dvif, virtual ctx_status_if svif);
        super.new(name);
        this.cfg  = cfg;
        this.ci   = ci;
        this.svif = svif;
        dram      = new();
        model     = new(dram);
        cov       = new();
        sb        = new("sb", model);
        dma       = new("dma", dvif, cfg, dram, model, cov);
        stim      = new(cfg);
        mon       = new("mon");
        for (int c = 0; c < 5; c++) begin
            drv[c]      = new($sformatf("client%0d", c), cvif[c], c, stim);
            mon.cvif[c] = cvif[c];
            mon.drv[c]  = drv[c];
            add_child(drv[c]);
        end
        mon.svif       = svif;
        mon.dvif       = dvif;
        mon.sb         = sb;
        mon.cov        = cov;
        mon.model      = model;
        mon.dma        = dma;
        mon.init_limit = cfg.num_qp + cfg.rob_entries + cfg.sets + 2000;
        add_child(sb);
        add_child(dma);
        add_child(mon);
        cycle             = 0;
        n_resets          = 0;
        in_rst            = 1'b1;
        svif.cfg_ctx_base = cfg.ctx_base;
        svif.qperr_ready  = 1'b0;
        qperr_ready_pct   = 70;
        if ($value$plusargs("qperr_ready_pct=%d", qperr_ready_pct)) begin
        end
    endfunction

    virtual task run();
        forever begin
            @(posedge ci.clk);
            cycle++;
            svif.qperr_ready <= rng.percent(qperr_ready_pct);
            if (svif.rst) begin
                if (!in_rst) begin
                    in_rst = 1'b1;
                    n_resets++;
                    sb.reset();
                    model.reset();
                    omr_log::info(name, $sformatf(
                                  "cycle %0d: reset with %0d reads outstanding, DMA %s",
                                  cycle,
                                  sb.outstanding(),
                                  dma.state_string()
                                  ));
                end
                foreach (drv[c]) drv[c].step(1'b1);
                dma.step(cycle);
            end else begin
                if (in_rst) begin
                    in_rst = 1'b0;
                    mon.new_epoch(cycle);
                end
                mon.step(cycle);
                stim.tick(cycle);
                foreach (drv[c]) drv[c].step(1'b0);
                dma.step(cycle);
            end
            ->cyc_ev;
        end
    endtask

    task wait_cycles(int unsigned n);
        repeat (n) @(cyc_ev);
    endtask

    function bit in_reset();
        return in_rst;
    endfunction

    task wait_init();
        while (in_rst || !mon.init_seen) @(cyc_ev);
    endtask

    function void start_traffic(int unsigned mask = 5'h1f);
        for (int c = 0; c < 5; c++) drv[c].auto_on = mask[c];
    endfunction

    function void stop_traffic();
        for (int c = 0; c < 5; c++) drv[c].auto_on = 1'b0;
    endfunction

    function bit quiet();
        foreach (drv[c]) if (!drv[c].idle()) return 1'b0;
        return sb.outstanding() == 0 && dma.idle();
    endfunction

    // Wait until nothing is in flight for 32 cycles (no request queued or outstanding, memory
    // responder idle); QUIET_TIMEOUT after timeout cycles.
    task wait_quiet(longint unsigned timeout = 400000);
        longint unsigned t0;
        int unsigned     calm;
        t0   = cycle;
        calm = 0;
        while (calm < 32) begin
            @(cyc_ev);
            calm = quiet() ? calm + 1 : 0;
            if (cycle - t0 > timeout) begin
                omr_log::error("QUIET_TIMEOUT", $sformatf(
                               {
                                   "cycle %0d: still busy %0d cycles after traffic stopped: ",
                                   "%0d reads outstanding (oldest %s), requests queued ",
                                   "%0d/%0d/%0d/%0d/%0d, DMA %s"
                               },
                               cycle,
                               timeout,
                               sb.outstanding(),
                               sb.oldest_string(),
                               drv[0].queued(),
                               drv[1].queued(),
                               drv[2].queued(),
                               drv[3].queued(),
                               drv[4].queued(),
                               dma.state_string()
                               ));
                return;
            end
        end
    endtask

    // Read every QP of [lo, lo + n) once per pass, spread over the five clients, and wait until
    // every response is back (each is checked by the scoreboard).
    task read_range(int unsigned lo, int unsigned n, int unsigned passes = 1);
        for (int p = 0; p < passes; p++) begin
            for (int unsigned i = 0; i < n; i++) begin
                ctx_req r;
                r = new(0, lo + i, 1'b0);
                drv[i%5].push(r);
            end
        end
        wait_quiet();
    endtask

    // Push the working lines out of the cache by reading the flush range (QPs never written),
    // then compare DRAM with the model for every QP the model holds: equal, or (when the line's
    // latest value was never seen written back) still cached. DRAM_STALE when a line whose
    // latest value was written back differs in DRAM.
    task flush_and_check_dram(output int unsigned n_equal, output int unsigned n_cached);
        int unsigned  q [$];
        ctx_line_hist l;
        n_equal  = 0;
        n_cached = 0;
        read_range(cfg.flush_lo, cfg.flush_n, 2);
        model.loaded_qps(q);
        foreach (q[i]) begin
            l = model.get(q[i]);
            if (dram.read_line(q[i]) == l.line) begin
                n_equal++;
            end else if (l.last_wb == l.latest()) begin
                omr_log::error("DRAM_STALE", $sformatf(
                               "QP %0d: its latest value was written back, but DRAM differs", q[i]
                               ));
            end else begin
                n_cached++;
            end
        end
        omr_log::info(name, $sformatf(
                      {
                          "DRAM check after flush: %0d lines equal the model, %0d ",
                          "lines still cached with a newer value"
                      },
                      n_equal,
                      n_cached
                      ));
    endtask

    // Counter events of the epoch against the handshakes seen at the ports (the Context cache
    // document, "Counter events"). Call at a quiet point. refused: misses of the epoch whose fill
    // the test knows was refused (a poisoned QP, section "Errors": a fill command that issues no
    // read), counted as miss events without a fill at the DMA port.
    task check_events(longint unsigned refused = 0);
        longint unsigned e[8];
        wait_cycles(4);
        e = mon.ep_evt;
        omr_log::info(name, $sformatf(
                      {
                          "events since reset: hit %0d miss %0d merge %0d eviction ",
                          "%0d write-back %0d stall %0d park %0d error %0d; accepted ",
                          "%0d, fills %0d, write-backs %0d, stall cycles %0d"
                      },
                      e[0],
                      e[1],
                      e[2],
                      e[3],
                      e[4],
                      e[5],
                      e[6],
                      e[7],
                      mon.ep_accept,
                      dma.ep_rd,
                      dma.ep_wr,
                      mon.ep_stall
                      ));
        if (e[0] + e[1] + e[2] != mon.ep_accept) begin
            omr_log::error("EVT_CLASSIFY", $sformatf(
                           "hit + miss + merge events = %0d, client requests accepted = %0d",
                           e[0] + e[1] + e[2],
                           mon.ep_accept
                           ));
        end
        if (e[1] != dma.ep_rd + refused) begin
            omr_log::error("EVT_MISS", $sformatf(
                           "miss events = %0d, fills requested = %0d, refused fills = %0d",
                           e[1],
                           dma.ep_rd,
                           refused
                           ));
        end
        if (e[4] != dma.ep_wr) begin
            omr_log::error("EVT_WB", $sformatf(
                           "write-back events = %0d, write-backs requested = %0d", e[4], dma.ep_wr
                           ));
        end
        if (e[3] > dma.ep_rd + refused) begin
            omr_log::error("EVT_EVICT", $sformatf(
                           "eviction events = %0d above fills %0d + refused fills %0d",
                           e[3],
                           dma.ep_rd,
                           refused
                           ));
        end
        if (longint'(e[3]) < longint'(e[4]) - longint'(dma.ep_wr_retry)) begin
            omr_log::error("EVT_EVICT", $sformatf(
                           "eviction events = %0d below write-backs %0d - resent %0d",
                           e[3],
                           e[4],
                           dma.ep_wr_retry
                           ));
        end
        if (e[6] > e[1]) begin
            omr_log::error("EVT_PARK", $sformatf(
                           "park events = %0d above miss events = %0d", e[6], e[1]));
        end
        if (e[5] != mon.ep_stall) begin
            omr_log::error("EVT_STALL", $sformatf(
                           {
                               "stall events = %0d, cycles with a request valid and none ",
                               "accepted = %0d"
                           },
                           e[5],
                           mon.ep_stall
                           ));
        end
        // Event 7 counts the reports taken on the QP error output (a retried write-back error is
        // not counted)
        if (e[7] != mon.ep_qperr) begin
            omr_log::error("EVT_ERR", $sformatf(
                           "QP error events = %0d, QP error reports taken = %0d", e[7], mon.ep_qperr
                           ));
        end
    endtask

    virtual task wait_idle();
        wait_quiet();
    endtask

    virtual function void report();
        cov.report();
        super.report();
    endfunction
endclass
