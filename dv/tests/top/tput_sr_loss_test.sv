// tput_sr_loss: goodput of selective repeat under loss (requirements, Targets; Transport,
// "Retransmission"). Three phases, each on +qps fresh QP pairs (MTU 4,096, MAC TX paced at the
// wire rate), +wqes 4 KB Writes per QP (one packet each) posted and then rung: (1) selective
// repeat on a loss-free link, (2) selective repeat with the link dropping one request frame per
// 1,000 (frames 1,000, 2,000, ... of the phase, targeted), (3) Go-Back-N with the same drops.
// Goodput = payload bytes / (last message complete - first doorbell). Target: phase 2 at least
// 90 % of phase 1, over at least 1,000 messages; the Go-Back-N figure is printed beside it.
// Every message is checked by the scoreboard as in every test (full delivery, byte-exact, every
// CQE).
class tput_sr_loss_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("tput_sr_loss", vifs, 40000000);
    endfunction

    int unsigned timeout_code;

    virtual function void pair_hook(omr_fw_qp q);
        q.timeout      = 5'(timeout_code);
        q.peer.timeout = 5'(timeout_code);
    endfunction

    // One phase; returns the goodput in Gb/s and the number of messages.
    task phase(int unsigned idx, bit sr, bit lossy, output real gbps, output int unsigned n_msg);
        omr_fw_qp        qps  [$];
        int unsigned     n_qp;
        int unsigned     k;
        longint unsigned t0;
        longint unsigned t1;
        longint unsigned n0;
        n_qp         = plusarg_int("qps", 16);
        k            = plusarg_int("wqes", 80);
        pair_hook_on = 1'b1;
        make_pairs(n_qp, 100 + 100 * idx, 1100 + 100 * idx, 0, 0, qps, 1'b0, `OMR_MTU_4096, 1, 16,
                   1, sr ? 1 : 0);
        pair_hook_on = 1'b0;
        foreach (qps[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(qps[i], 64, 1, 1'b0);
            e.post_write(qps[i], w, m);
            e.link.loss_ok[0][qps[i].peer.qpn] = 1'b1;
        end
        e.wait_done();
        for (int unsigned j = 0; j < k; j++) begin
            foreach (qps[i]) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(qps[i], 4096, 1, 1'b0);
                w.signaled = (j % 16 == 15) || (j == k - 1);
                e.post_write(qps[i], w, m, 1'b0);
            end
        end
        n0 = e.link.n_in[0];
        if (lossy)
            for (int unsigned d = 1000; d <= n_qp * k; d += 1000)
                e.link.target(OMR_LINK_A2B, int'(n0) + d, OMR_LINK_DROP);
        t0 = longint'($time);
        foreach (qps[i]) e.ring(qps[i]);
        while (!e.sb.all_done()) e.wait_cycles(8);
        t1    = longint'($time);
        n_msg = n_qp * k;
        gbps  = (t1 > t0) ? real'(n_msg) * 4096.0 * 8.0 / (real'(t1 - t0) / 1000.0) : 0.0;
        omr_log::info("TPUT", $sformatf(
                      "phase %0d (%s, %s): %0d messages in %0d ns: %0.2f Gb/s goodput; %0d resends so far",
                      idx,
                      sr ? "selective repeat" : "Go-Back-N",
                      lossy ? "one drop per 1,000 frames" : "loss-free",
                      n_msg,
                      (t1 - t0) / 1000,
                      gbps,
                      e.sb.n_resent_total
                      ));
        e.settle();
    endtask

    virtual task body();
        omr_fw_cq    cq;
        real         ref_gbps;
        real         sr_gbps;
        real         gbn_gbps;
        int unsigned n;
        int unsigned n_sr;
        timeout_code = plusarg_int("timeout", 4);
        fast_setup();
        e.enable_retx();
        e.mac_a.tx.pace = OMR_PACE_WIRE_RATE;
        e.mac_b.tx.pace = OMR_PACE_WIRE_RATE;
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("B", 0, 12, cq);
        phase(0, 1'b1, 1'b0, ref_gbps, n);
        phase(1, 1'b1, 1'b1, sr_gbps, n_sr);
        phase(2, 1'b0, 1'b1, gbn_gbps, n);
        void'(measure_target(
            "tput_sr_loss_goodput",
            (ref_gbps > 0.0) ? 100.0 * sr_gbps / ref_gbps : 0.0,
            "%",
            ">=",
            90.0,
            n_sr,
            1000,
            $sformatf(
                "selective repeat %0.2f Gb/s with one drop per 1,000 frames, loss-free %0.2f Gb/s; Go-Back-N %0.2f Gb/s (%0.1f %% of loss-free)",
                sr_gbps,
                ref_gbps,
                gbn_gbps,
                (ref_gbps > 0.0) ? 100.0 * gbn_gbps / ref_gbps : 0.0)
        ));
    endtask
endclass
