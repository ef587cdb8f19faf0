// ctx_test_base: common part of the context cache tests: builds the configuration and the
// environment from the top's parameters and applies the run's plusargs:
//   +cycles=N         random-traffic cycles of the test's main phase (default per test)
//   +any_word=1       writes select any words (default: each client its own words)
//   +write_pct=N      share of writes in the random stream (50)
//   +profile=NAME     uniform, hot, small, sets or mix (mix)
//   +lat=N +lat_rand=N  memory latency, fixed and random part (200, 40)
//   +ready_pct=N      DMA ready probability (80); +rsp_ready_pct=N client response ready (80)
//   +issue_pct=N      probability that an idle client issues a request in a cycle (70)
// Helpers: final_checks (read every working QP, flush and compare DRAM, counter events) and
// require (a reach check: a coverage figure below its minimum fails the test).
class ctx_test_base extends omr_test;
    ctx_env      e;
    ctx_tb_cfg   cfg;
    int unsigned cycles;

    function new(string name, virtual omr_clk_if ci, virtual ctx_client_if cvif[5],
                 virtual ctx_dma_if dvif, virtual ctx_status_if svif, int unsigned num_qp,
                 int unsigned qpn_w, int unsigned entries, int unsigned ways,
                 int unsigned rob_entries, int unsigned data_w, int unsigned def_cycles);
        int unsigned n;
        string       s;
        super.new(name, ci, 1000000);
        cfg    = new(num_qp, qpn_w, entries, ways, rob_entries, data_w, rng);
        e      = new("env", cfg, ci, cvif, dvif, svif);
        env    = e;
        cycles = def_cycles;
        if ($value$plusargs("cycles=%d", n)) cycles = n;
        if ($value$plusargs("any_word=%d", n)) e.stim.any_word = (n != 0);
        if ($value$plusargs("write_pct=%d", n)) e.stim.write_pct = n;
        if ($value$plusargs("profile=%s", s)) begin
            case (s)
                "uniform": e.stim.set_profile(ctx_stim::UNIFORM);
                "hot":     e.stim.set_profile(ctx_stim::HOT);
                "small":   e.stim.set_profile(ctx_stim::SMALL);
                "sets":    e.stim.set_profile(ctx_stim::SETS);
                default:   e.stim.set_profile(ctx_stim::MIX);
            endcase
        end
        if ($value$plusargs("lat=%d", n)) begin
            e.dma.rd_lat_fixed = n;
            e.dma.wr_lat_fixed = n;
        end
        if ($value$plusargs("lat_rand=%d", n)) begin
            e.dma.rd_lat_rand = n;
            e.dma.wr_lat_rand = n;
        end
        if ($value$plusargs("ready_pct=%d", n)) e.dma.set_backpressure(n, e.dma.rd_gap_pct);
        for (int c = 0; c < 5; c++) begin
            if ($value$plusargs("rsp_ready_pct=%d", n)) e.drv[c].rsp_ready_pct = n;
            if ($value$plusargs("issue_pct=%d", n)) e.drv[c].issue_pct = n;
        end
        omr_log::info(name, cfg.convert2string());
        omr_log::info(name, $sformatf(
                      {
                          "memory latency %0d + 0..%0d cycles, stream profile %s, ",
                          "%0d%% writes, %s masks"
                      },
                      e.dma.rd_lat_fixed,
                      e.dma.rd_lat_rand,
                      e.stim.profile.name(),
                      e.stim.write_pct,
                      e.stim.any_word ? "any-word" : "owner-word"
                      ));
    endfunction

    // Reach check: a figure the test must reach
    function void require(string what, longint unsigned n, longint unsigned min);
        if (n < min) begin
            omr_log::error("REACH", $sformatf("%s: %0d, the test needs at least %0d", what, n, min
                           ));
        end else begin
            omr_log::info("REACH", $sformatf("%s: %0d", what, n));
        end
    endfunction

    // End of a test: read every working QP (checks the cached and DRAM state through the cache),
    // push the working lines out and compare DRAM with the model, check the counter events
    // (refused: misses whose fill the test knows was refused, ctx_env.check_events).
    task final_checks(longint unsigned refused = 0);
        int unsigned n_equal;
        int unsigned n_cached;
        e.stop_traffic();
        e.wait_quiet();
        e.read_range(cfg.work_lo, cfg.work_n);
        e.flush_and_check_dram(n_equal, n_cached);
        require("working and flush lines compared equal in DRAM", n_equal, cfg.work_n / 2);
        e.check_events(refused);
    endtask
endclass
