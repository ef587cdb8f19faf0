// ctx_reset_test: reset under traffic. Random traffic as in ctx_random_test; +resets=N times
// (default 2), once reads, fills and write-backs are in flight, rst is asserted for 16 to 40
// cycles while the clients keep requesting. Everything in flight is dropped (outstanding reads
// must never be answered; writes without a response never reach DRAM) and the model restarts from
// DRAM, which the reset keeps. After each reset: every ready low until init_done, init_done
// within NUM_QP + a margin of cycles, then correct operation under the same traffic. The final
// checks (including the counter events, over the last reset's epoch) run at the end.
// +reset_in_init=1 first resets the cache while its initialization (clearing the tag RAM, the
// slot free list, the descriptor free list and the queue state) is in progress, with requests
// waiting at every client: the Context cache document ("RAMs and storage") gives the longest walk
// as CTX_QDS cycles (CTX_ROB_ENTRIES rounded up to a power of two: 256 in enclosure-100g, 16 in
// boot-25g), so the reset comes 1 to CTX_QDS - 2 cycles after the power-on reset ends (random),
// and the test fails (REACH) unless init_done was still low then.
class ctx_reset_test extends ctx_test_base;
    int unsigned n_resets;
    bit          reset_in_init;
    int unsigned n_init_resets;

    function new(virtual omr_clk_if ci, virtual ctx_client_if cvif[5], virtual ctx_dma_if dvif,
                 virtual ctx_status_if svif, int unsigned num_qp, int unsigned qpn_w,
                 int unsigned entries, int unsigned ways, int unsigned rob_entries,
                 int unsigned data_w);
        int unsigned n;
        super.new("ctx_reset_test", ci, cvif, dvif, svif, num_qp, qpn_w, entries, ways, rob_entries,
                  data_w, 15000);
        n_resets = 2;
        if ($value$plusargs("resets=%d", n)) n_resets = n;
        reset_in_init = 1'b0;
        if ($value$plusargs("reset_in_init=%d", n)) reset_in_init = (n != 0);
        n_init_resets = 0;
    endfunction

    virtual task body();
        e.start_traffic();
        if (reset_in_init) begin
            int unsigned qds;
            int unsigned at;
            qds = 1;
            while (qds < cfg.rob_entries) qds *= 2;
            at = rng.range(1, qds - 2);
            while (e.in_reset()) e.wait_cycles(1);
            e.wait_cycles(at);
            if (e.mon.init_seen) begin
                omr_log::error("INIT_SHORT", $sformatf(
                               {
                                   "init_done high %0d cycles after reset, before the %0d-cycle ",
                                   "initialization walk (CTX_QDS) can have ended"
                               },
                               at,
                               qds
                               ));
            end else begin
                n_init_resets++;
                omr_log::info(name, $sformatf("cycle %0d: reset during initialization", e.cycle));
                clk_vif.pulse_reset(rng.range(1, 40));
            end
        end
        e.wait_init();
        for (int unsigned k = 0; k < n_resets; k++) begin
            int unsigned t;
            e.wait_cycles(rng.range(cycles / 2, cycles));
            t = 0;
            while (t < 5000 && !(e.sb.outstanding() != 0 && e.dma.wb_outstanding_any() &&
                                 e.dma.fill_outstanding_any())) begin
                e.wait_cycles(1);
                t++;
            end
            omr_log::info(name, $sformatf(
                          "cycle %0d: reset %0d with %0d reads outstanding, DMA %s",
                          e.cycle,
                          k + 1,
                          e.sb.outstanding(),
                          e.dma.state_string()
                          ));
            clk_vif.pulse_reset(rng.range(16, 40));
            e.wait_init();
        end
        e.wait_cycles(cycles);
        final_checks();
        require("resets with traffic in flight at the DMA port", e.dma.n_resets, n_resets);
        if (reset_in_init) require("resets during initialization", n_init_resets, 1);
        require("write-back events after the last reset", e.mon.ep_evt[4], 1);
    endtask
endclass
