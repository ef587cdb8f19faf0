// sched_drr: the doorbell scheduler seen on the wire (Doorbell scheduler, "Arbitration" and
// "Hand-out, freeze and step"; Registers, SCHED_QUANTUM and SCHED_CTRL). Part 1: four service
// classes with quanta +q0..+q3 (defaults 1, 2, 3, 4 packets), QPS_PER_CLASS QP pairs per class,
// burst 1 (one packet per turn), one-packet 64-byte Writes, enough for about +pkts packets in
// all (default 2,400), MAC always ready. A's TX frames are mapped to their class by the
// destination QPN; in the window from the first 10 % of the frames to the last frame of the QP
// that runs out first (every class backlogged throughout), each class's share of packets must
// be within TOL of quantum / sum of quanta. TOL = 0.02: deficit round-robin keeps each class
// within one round (the sum of quanta, 10 packets) of its share, and the charge lags by the
// turns in flight (at most the segmenter's slots, 8 at boot-25g, plus the 4-entry hand-out FIFO
// and the decision register); 23 packets in a window of at least MIN_WINDOW = 1,500 packets is
// 0.015. QPS_PER_CLASS (12) exceeds the turns that can be in flight, so no class list runs empty
// (which would drop its deficit). Part 2: SCHED_CTRL.freeze set with nothing queued, then two
// one-packet Writes on each of six QPs (two in each of classes 0-2) rung: no frame on A's TX in
// FROZEN_WAIT cycles; each SCHED_CTRL.step then lets exactly one frame through (one turn of one
// packet), QPs of a class in the order of their doorbells and re-queued at the tail; a further
// step with nothing queued lets none through; freeze is then cleared.
class sched_drr_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int QPS_PER_CLASS = 12;
    localparam int N_QP = 4 * QPS_PER_CLASS;
    localparam real TOL = 0.02;
    localparam int MIN_WINDOW = 1500;
    localparam int FROZEN_WAIT = 3000;
    localparam int STEP_WAIT = 1500;
    localparam bit [31:0] REG_SCHED_CTRL = 32'h0000_0050;

    int unsigned qpn_b0;
    int f_qi[$];  // QP index (0 .. N_QP-1) of each frame on A's TX, in order
    int unsigned n_unknown;
    bit mon_on;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("sched_drr", vifs, 4000000);
        qpn_b0    = 8;
        n_unknown = 0;
        mon_on    = 1'b0;
    endfunction

    // A's TX stream: the QP of each frame from its destination QPN (transport header bytes
    // 5-7, frame bytes 47-49 without an 802.1Q tag).
    task frame_monitor();
        fork
            begin
                bit                 in_frame;
                int unsigned        pos;
                bit          [23:0] dqp;
                in_frame = 1'b0;
                pos      = 0;
                forever begin
                    @(posedge vifs.tx_a.clk);
                    if (mon_on && vifs.tx_a.tvalid && vifs.tx_a.tready) begin
                        if (!in_frame) pos = 0;
                        for (int k = 0; k < DATA_W / 8; k++) begin
                            if (vifs.tx_a.tkeep[k]) begin
                                if (pos >= 47 && pos <= 49)
                                    dqp = {dqp[15:0], vifs.tx_a.tdata[8*k+:8]};
                                pos++;
                            end
                        end
                        in_frame = !vifs.tx_a.tlast;
                        if (vifs.tx_a.tlast) begin
                            if (32'(dqp) >= qpn_b0 && 32'(dqp) < qpn_b0 + N_QP)
                                f_qi.push_back(int'(32'(dqp) - qpn_b0));
                            else n_unknown++;
                        end
                    end
                end
            end
        join_none
    endtask

    task post_n(omr_fw_qp q, int unsigned n);
        for (int unsigned j = 0; j < n; j++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(q, 64, 1, 1'b0);
            w.signaled = (j % 16 == 15) || (j == n - 1);
            e.post_write(q, w, m, 1'b0);
        end
    endtask

    task drr_part(omr_fw_qp qps[$], int unsigned quantum[4]);
        int unsigned pkts;
        int unsigned qsum;
        int unsigned last [N_QP];
        int unsigned cnt  [   4];
        int unsigned w0;
        int unsigned w1;
        pkts = plusarg_int("pkts", 2400);
        qsum = 0;
        foreach (quantum[c]) qsum += quantum[c];
        foreach (qps[i]) begin
            int unsigned c;
            c = i / QPS_PER_CLASS;
            post_n(qps[i],
                   (pkts * quantum[c] + qsum * QPS_PER_CLASS - 1) / (qsum * QPS_PER_CLASS) + 4);
        end
        f_qi.delete();
        mon_on = 1'b1;
        foreach (qps[i]) e.ring(qps[i]);
        e.wait_done();
        // window: from the first 10 % of the frames to the last frame of the first QP to run out
        foreach (last[i]) last[i] = 0;
        foreach (f_qi[j]) last[f_qi[j]] = j;
        w0 = f_qi.size() / 10;
        w1 = f_qi.size();
        foreach (last[i]) if (last[i] < w1) w1 = last[i];
        foreach (cnt[c]) cnt[c] = 0;
        for (int unsigned j = w0; j < w1; j++) cnt[f_qi[j]/QPS_PER_CLASS]++;
        omr_log::info("DRR", $sformatf("%0d frames, window frames %0d to %0d", f_qi.size(), w0, w1
                      ));
        if (w1 < w0 + MIN_WINDOW) begin
            omr_log::error("DRR", $sformatf(
                           "window of %0d packets, below %0d", (w1 > w0) ? w1 - w0 : 0, MIN_WINDOW
                           ));
            return;
        end
        foreach (cnt[c]) begin
            real share;
            real expect_share;
            bit  ok;
            share        = real'(cnt[c]) / real'(w1 - w0);
            expect_share = real'(quantum[c]) / real'(qsum);
            ok           = (share >= expect_share - TOL) && (share <= expect_share + TOL);
            $display("MEASURE drr_share_class%0d %0.4f target %0.4f +-%0.2f : %s (%0d samples)", c,
                     share, expect_share, TOL, ok ? "met" : "MISSED", w1 - w0);
            if (!ok)
                omr_log::error("DRR", $sformatf(
                               "class %0d (quantum %0d): share %0.4f, expected %0.4f +- %0.2f",
                               c,
                               quantum[c],
                               share,
                               expect_share,
                               TOL
                               ));
        end
    endtask

    // Frames seen on A's TX within n cycles (returns early once more than one was seen)
    task frames_within(int unsigned n, int unsigned from, output int unsigned seen);
        for (int unsigned t = 0; t < n; t += 16) begin
            e.wait_cycles(16);
            if (f_qi.size() > from + 1) break;
        end
        seen = f_qi.size() - from;
    endtask

    task step_part(omr_fw_qp qps[$]);
        omr_fw_qp    sel   [$];
        int unsigned served[int];
        int          queue [3]   [$];  // per class, the QP indices in list order
        int unsigned n_ok;
        int unsigned seen;
        int unsigned from;
        for (int c = 0; c < 3; c++) begin
            for (int k = 0; k < 2; k++) begin
                sel.push_back(qps[c*QPS_PER_CLASS+k]);
                queue[c].push_back(c * QPS_PER_CLASS + k);
            end
        end
        e.fw_a.wr(REG_SCHED_CTRL, 32'h1);
        e.wait_cycles(100);
        from = f_qi.size();
        foreach (sel[i]) post_n(sel[i], 2);
        foreach (sel[i]) e.ring(sel[i]);
        e.wait_cycles(FROZEN_WAIT);
        seen = f_qi.size() - from;
        // A check rather than a measurement (no MEASURE line): the error above fails the run
        omr_log::info("STEP", $sformatf(
                      "%0d frames in %0d frozen cycles (0 expected)", seen, FROZEN_WAIT));
        if (seen != 0) omr_log::error("STEP", $sformatf("%0d frames left A while frozen", seen));
        n_ok = 0;
        for (int s = 0; s < 2 * sel.size(); s++) begin
            from = f_qi.size();
            e.fw_a.wr(REG_SCHED_CTRL, 32'h3);
            frames_within(STEP_WAIT, from, seen);
            e.wait_cycles(STEP_WAIT);
            seen = f_qi.size() - from;
            if (seen != 1) begin
                omr_log::error("STEP", $sformatf("step %0d: %0d frames, expected 1", s, seen));
            end else begin
                int qi;
                int c;
                qi = f_qi[from];
                c  = qi / QPS_PER_CLASS;
                if (c > 2 || queue[c].size() == 0) begin
                    omr_log::error("STEP", $sformatf(
                                   "step %0d: frame of QP index %0d, not queued", s, qi));
                end else if (queue[c][0] != qi) begin
                    omr_log::error("STEP", $sformatf(
                                   "step %0d: class %0d served QP index %0d, list head is %0d",
                                   s,
                                   c,
                                   qi,
                                   queue[c][0]
                                   ));
                end else begin
                    void'(queue[c].pop_front());
                    n_ok++;
                    if (!served.exists(qi)) served[qi] = 0;
                    served[qi]++;
                    if (served[qi] < 2) queue[c].push_back(qi);
                end
                omr_log::info("STEP", $sformatf(
                              "step %0d: one frame, QP index %0d (class %0d)", s, qi, c));
            end
        end
        from = f_qi.size();
        e.fw_a.wr(REG_SCHED_CTRL, 32'h3);
        e.wait_cycles(STEP_WAIT);
        seen = f_qi.size() - from;
        if (seen != 0)
            omr_log::error("STEP", $sformatf("step with nothing queued: %0d frames", seen));
        omr_log::info("STEP", $sformatf(
                      "%0d of %0d steps gave one frame of the list head", n_ok, 2 * sel.size()));
        omr_log::info("STEP", $sformatf("%0d frames on the step with nothing queued", seen));
        e.fw_a.wr(REG_SCHED_CTRL, 32'h0);
    endtask

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps    [$];
        int unsigned quantum[4];
        quantum[0] = plusarg_int("q0", 1);
        quantum[1] = plusarg_int("q1", 2);
        quantum[2] = plusarg_int("q2", 3);
        quantum[3] = plusarg_int("q3", 4);
        fast_setup();
        foreach (quantum[c]) e.fw_a.sched_quantum[c] = quantum[c];
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("B", 0, 12, cq);
        for (int i = 0; i < N_QP; i++) begin
            omr_fw_qp q;
            q             = e.new_pair(qpn_b0 + i, qpn_b0 + i, `OMR_MTU_1024, 1'b0);
            q.cls         = 2'(i / QPS_PER_CLASS);
            q.burst       = 8'd1;
            q.sq_log      = 8;
            q.peer.sq_log = 6;
            e.create_pair(q);
            qps.push_back(q);
        end
        frame_monitor();
        drr_part(qps, quantum);
        step_part(qps);
        e.wait_done();
        mon_on = 1'b0;
        if (n_unknown != 0)
            omr_log::error("DRR", $sformatf("%0d frames on A's TX with an unknown QPN", n_unknown));
    endtask
endclass
