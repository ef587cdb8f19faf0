// tput_ctx_miss: 4 KB Write throughput with 1,024 QP pairs against the 512-entry context cache,
// compared with the all-hit case, both with 200-cycle memory latency (+lat) and the MAC paced at
// 100 Gb/s. Every QP has a burst of one packet per scheduler turn, so consecutive turns of a QP
// are separated by the turns of all other QPs. Phase 1 (all hit): 64 pairs, a warm-up Write
// each, then +hit_wqes 4 KB Writes per QP. Phase 2: +qps (1,024) new pairs, +wqes 4 KB Writes
// each, no warm-up. Throughput is the wire rate of A's request frames from the first to the last
// beat of each phase. Target (requirements, Targets): phase 2 within 10 % of phase 1; the
// samples are phase 2's frames, at least one per posted Write, and phase 1 must have sent all
// of its frames too.
class tput_ctx_miss_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("tput_ctx_miss", vifs, 40000000);
    endfunction

    task run_phase(omr_fw_qp qps[$], int unsigned k, output real gbps,
                   output longint unsigned frames);
        for (int unsigned j = 0; j < k; j++) begin
            foreach (qps[i]) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(qps[i], 4096, 1, 1'b0);
                w.signaled = (j == k - 1);
                e.post_write(qps[i], w, m, 1'b0);
            end
        end
        tx_arm();
        foreach (qps[i]) e.ring(qps[i]);
        e.wait_done();
        tx_on  = 1'b0;
        gbps   = tx_wire_gbps();
        frames = tx_frames;
        omr_log::info("TPUT", $sformatf(
                      "%0d QPs: %0d frames, %0.2f Gb/s on the wire", qps.size(), tx_frames, gbps));
    endtask

    virtual task body();
        omr_fw_cq        cq;
        omr_fw_qp        hit      [$];
        omr_fw_qp        miss     [$];
        int unsigned     lat;
        real             g_hit;
        real             g_miss;
        longint unsigned f_hit;
        longint unsigned f_miss;
        int unsigned     hit_k;
        int unsigned     miss_qps;
        int unsigned     miss_k;
        lat      = plusarg_int("lat", 200);
        hit_k    = plusarg_int("hit_wqes", 8);
        miss_qps = plusarg_int("qps", 1024);
        miss_k   = plusarg_int("wqes", 2);
        fast_setup();
        e.mem_a.set_latency(lat, 0, lat, 0);
        e.mem_b.set_latency(lat, 0, lat, 0);
        e.mac_a.tx.pace = OMR_PACE_WIRE_RATE;
        e.mac_b.tx.pace = OMR_PACE_WIRE_RATE;
        e.bring_up();
        e.create_cq("A", 0, 14, cq);
        e.create_cq("B", 0, 14, cq);
        make_pairs(64, 16, 16, 0, 0, hit, 1'b0, `OMR_MTU_4096, 1, 1);
        foreach (hit[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(hit[i], 64, 1, 1'b0);
            e.post_write(hit[i], w, m);
        end
        e.wait_done();
        tx_monitor();
        run_phase(hit, hit_k, g_hit, f_hit);
        if (f_hit < longint'(hit.size()) * hit_k)
            omr_log::error("TPUT", $sformatf(
                           "all-hit phase: %0d frames, expected %0d", f_hit, hit.size() * hit_k));
        e.read_counters("A");
        make_pairs(miss_qps, 4096, 4096, 0, 0, miss, 1'b0, `OMR_MTU_4096, 1, 1);
        run_phase(miss, miss_k, g_miss, f_miss);
        e.read_counters("A");
        omr_log::info("TPUT", $sformatf(
                      "context cache on A during phase 2: %0d hits, %0d misses, %0d evictions",
                      e.counter(
                          "A", "ctx_hit"
                      ),
                      e.counter(
                          "A", "ctx_miss"
                      ),
                      e.counter(
                          "A", "ctx_evict"
                      )
                      ));
        void'(measure_target(
            "tput_ctx_miss_ratio",
            (g_hit > 0.0) ? 100.0 * g_miss / g_hit : 0.0,
            "%",
            ">=",
            90.0,
            f_miss,
            longint'(miss_qps) * miss_k,
            $sformatf(
                "%0.2f Gb/s with %0d QPs, %0.2f Gb/s all hit", g_miss, miss_qps, g_hit)
        ));
    endtask
endclass
