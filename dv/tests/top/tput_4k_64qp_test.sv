// tput_4k_64qp: 4 KB Writes (MTU 4,096: one packet each) on 64 QP pairs, all contexts and
// descriptors warm (one Write per QP first), MAC TX paced at 100 Gb/s (preamble, inter-frame
// gap and FCS counted). +wqes Writes per QP are posted, then every doorbell is rung. Measured on
// A's TX from the first request beat until the last: the share of mac_clk cycles in which the
// MAC is ready and request packets remain to be sent but no beat is offered. Target
// (requirements, Targets): under 3 %, over at least every expected request frame (64 x
// +wqes), with ready cycles counted.
class tput_4k_64qp_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("tput_4k_64qp", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps  [$];
        int unsigned n_qp;
        int unsigned k;
        real         idle;
        n_qp = plusarg_int("qps", 64);
        k    = plusarg_int("wqes", 4);
        fast_setup();
        e.mac_a.tx.pace = OMR_PACE_WIRE_RATE;
        e.mac_b.tx.pace = OMR_PACE_WIRE_RATE;
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("B", 0, 12, cq);
        make_pairs(n_qp, 100, 300, 0, 0, qps, 1'b0, `OMR_MTU_4096);
        foreach (qps[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(qps[i], 64, 1, 1'b0);
            e.post_write(qps[i], w, m);
        end
        e.wait_done();
        tx_monitor();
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
        tx_on = 1'b0;
        idle  = (tx_ready_pending == 0) ? 100.0 :
            100.0 * real'(tx_idle_pending) / real'(tx_ready_pending);
        if (tx_ready_pending == 0) omr_log::error("TPUT", "no ready cycle with work pending seen");
        omr_log::info("TPUT", $sformatf(
                      "%0d frames, %0d bytes, %0.2f Gb/s on the wire; %0d ready cycles with work, %0d idle",
                      tx_frames,
                      tx_bytes,
                      tx_wire_gbps(),
                      tx_ready_pending,
                      tx_idle_pending
                      ));
        void'(measure_target(
            "tput_4k_64qp_tx_idle",
            idle,
            "%",
            "<",
            3.0,
            tx_frames,
            longint'(n_qp) * k,
            $sformatf(
                "%0.2f Gb/s on the wire over %0d frames", tx_wire_gbps(), tx_frames)
        ));
    endtask
endclass
