// ack_test: unit test of omr_ack_handler (Requester ACK handling; Architecture, streams sent,
// rxrsp, scqe, wake, context client port, sent-record ordering). The test plays the segmenter
// (WQEs of 1 to 4 packets and 1 to 5 segments, random signaling and opcodes, PSNs and SQ
// indices starting near their wrap; a WQE's last packet counts as sent only once its record is
// accepted), the peer (partial, full, duplicate and stale ACKs, sequence-error and other NAKs,
// RNR NAKs, Read response headers with payload beats and reserved syndromes), the context
// cache (ack_ctx: random latency, out of order across QPs, random ready) and the completion
// unit and scheduler (random scqe and wake ready). ack_model checks every output. +test=
//   random - phases of random traffic over many QPs (three not in ready-to-send), with a
//            quiet phase of ACKs past every PSN sent (una_psn limited), then all acknowledged;
//   merge  - few QPs, slow context reads, dense cumulative ACKs: fails unless a merged
//            response changed a job's write-back; then 300 responses for one QP behind one
//            slow read: fails unless the QP's job stopped at 255 responses (a second read);
//   pool   - records without ACKs until s_sent_ready drops: exactly NUM_CELLS accepted; then
//            ACKs drain the pool while the records refill it;
//   tput   - two one-packet WQEs on each of many QPs, context hits (8 cycles), all readys
//            high, one ACK per WQE back to back: prints MEASURE ack_rate (target at most 4
//            cycles per ACK, the unit document's stated goal) and fails when missed.
// Knobs (plusargs): +qps, +rsps, +lat_min, +lat_max, +slow_pct, +lat_slow, +ctx_ready_pct,
// +cqe_pct, +wake_pct, +wake_gap (wake ready one cycle in wake_gap + 1).
//   wake   - random traffic on one QP, wake ready one cycle in wake_gap + 1: fails unless wakes
//            were merged and a write-back of a QP was accepted in the cycle its QP's wake left
//            the FIFO (that one must not be merged into the leaving entry).
class ack_test extends omr_test;
    virtual tb_ack_if vif;
    int unsigned num_qp;
    int unsigned num_cells;
    int unsigned njobs;
    string mode;
    ack_model model;
    ack_ctx ctx;
    ack_ports ports;
    ack_qp all[$];
    ack_qp rts_qps[$];
    ack_qp waiting[$];  // QPs whose current WQE's record is not yet queued
    longint unsigned cycle;
    int unsigned quiet;  // cycles without activity at any port
    // Generator settings
    bit plan_on;
    bit flush_on;
    int unsigned plan_pct;
    int unsigned max_pkts;
    int unsigned max_out;
    int unsigned rsp_pct;
    int unsigned rsps_left;
    int unsigned other_pct;
    int unsigned nq;

    function new(virtual omr_clk_if ci, virtual tb_ack_if vif, int unsigned num_qp,
                 int unsigned num_cells, int unsigned njobs);
        super.new("ack_test", ci, 2000000);
        this.vif       = vif;
        this.num_qp    = num_qp;
        this.num_cells = num_cells;
        this.njobs     = njobs;
        mode           = "random";
        void'($value$plusargs("test=%s", mode));
        env   = new("env");
        model = new("model", num_cells);
        ctx   = new("ctx", vif, model, njobs);
        ports = new("ports", vif, model, num_cells);
        env.add_child(model);
        env.add_child(ctx);
        env.add_child(ports);
        cycle     = 0;
        quiet     = 0;
        plan_on   = 1'b0;
        flush_on  = 1'b0;
        plan_pct  = 40;
        max_pkts  = 4;
        max_out   = 48;
        rsp_pct   = 40;
        rsps_left = 0;
        other_pct = 4;
        nq        = (num_qp > 64) ? 200 : 60;
        void'($value$plusargs("qps=%d", nq));
        if (nq > num_qp) nq = num_qp;
        void'($value$plusargs("lat_min=%d", ctx.lat_min));
        void'($value$plusargs("lat_max=%d", ctx.lat_max));
        void'($value$plusargs("slow_pct=%d", ctx.slow_pct));
        void'($value$plusargs("lat_slow=%d", ctx.lat_slow));
        void'($value$plusargs("ctx_ready_pct=%d", ctx.ready_pct));
        void'($value$plusargs("cqe_pct=%d", ports.cqe_pct));
        void'($value$plusargs("wake_pct=%d", ports.wake_pct));
        void'($value$plusargs("wake_gap=%d", ports.wake_gap));
    endfunction

    // QPs on distinct random QPNs, with the first and last QPN among them; the last n_down
    // built are not in ready-to-send
    protected function void build_qps(int unsigned n, int unsigned n_down);
        bit used[int unsigned];
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned q;
            ack_qp       p;
            if (i == 0) q = num_qp - 1;
            else if (i == 1) q = 0;
            else if (n == num_qp) q = i - 1;
            else begin
                do q = rng.range(0, num_qp - 1); while (used.exists(q));
            end
            used[q] = 1'b1;
            p       = new(q, i < n - n_down, rng);
            all.push_back(p);
            if (p.rts) rts_qps.push_back(p);
            model.qps[q] = p;
        end
    endfunction

    // ----- Per-cycle loop: sample every port, generate, drive -----
    protected task tick();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            ctx.cycle   = cycle;
            ports.cycle = cycle;
            ctx.sample();
            ports.sample();
            if (!vif.rst) model.end_cycle(cycle, vif.wake_valid, int'(vif.wake_qpn));
            if (vif.ctx_req_valid || vif.ctx_rsp_valid || vif.cqe_valid || vif.wake_valid ||
                vif.drop_valid || vif.hdr_valid || vif.sent_valid || !ctx.idle() ||
                !ports.idle())
                quiet = 0;
            else quiet++;
            if (!vif.rst) step();
            ctx.drive();
            ports.drive();
        end
    endtask

    protected function void step();
        if (plan_on && ports.sent_q.size() < 4 && rng.percent(plan_pct)) plan_one(pick_any());
        if (waiting.size() != 0 && (flush_on || rng.percent(30))) begin
            int unsigned i;
            ack_qp       p;
            i = flush_on ? 0 : rng.range(0, waiting.size() - 1);
            p = waiting[i];
            waiting.delete(i);
            ports.sent_q.push_back(p.cur);
            p.cur_queued = 1'b1;
        end
        if (rsps_left != 0 && ports.rsp_q.size() < 3 && rng.percent(rsp_pct)) begin
            ports.rsp_q.push_back(make_rsp(pick_any()));
            rsps_left--;
        end
    endfunction

    // An RTS QP, or now and then (3 %) one not in ready-to-send
    protected function ack_qp pick_any();
        int unsigned n_down;
        n_down = all.size() - rts_qps.size();
        if (n_down == 0 || rng.percent(97)) return rts_qps[rng.range(0, rts_qps.size()-1)];
        // the QPs not in ready-to-send are the last n_down built
        return all[rng.range(all.size()-n_down, all.size()-1)];
    endfunction

    protected function void plan_one(ack_qp p);
        int unsigned npkts;
        ack_rec      r;
        if (p.cur != null || p.unacked() + max_pkts > max_out) return;
        if (!p.rts && p.all_recs.size() >= 2) return;
        npkts = rng.range(1, max_pkts);
        r = p.plan(npkts, rng.range(1, 5), rng.percent(60), 8'(rng.range(0, 4)), rng.next64(),
                   rng.next32());
        waiting.push_back(p);
    endfunction

    // A response from the QP's peer, within the PSNs sent (legal)
    protected function ack_rsp make_rsp(ack_qp p);
        int unsigned        r;
        int unsigned        span;
        bit          [23:0] b;
        r    = rng.range(0, 99);
        span = int'(24'(p.sent_psn - p.peer_ub));
        if (r < other_pct) begin
            ack_rsp o;
            o = ack_rsp::make(p.qpn, ack_rsp::K_OTHER, 24'(rng.next32()));
            if (rng.percent(60)) begin
                o.opcode = 8'(`OMR_OP_READ_RESP_FIRST + rng.range(0, 3));
                o.nbeats = rng.range(0, 3);
                o.synd   = 8'd0;
            end else begin
                bit [2:0] kinds[5] = '{3'b010, 3'b100, 3'b101, 3'b110, 3'b111};
                o.synd = {kinds[rng.range(0, 4)], 5'(rng.range(0, 31))};
            end
            return o;
        end
        if (r < 50) begin
            // new packets acknowledged: partial or full WQEs
            if (span == 0) return ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.peer_ub - 24'd1));
            b         = 24'(p.peer_ub + 24'(rng.range(1, span)));
            p.peer_ub = b;
            return ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(b - 24'd1));
        end
        if (r < 58) return ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.peer_ub - 24'd1));
        if (r < 66) begin
            return ack_rsp::make(p.qpn, ack_rsp::K_ACK,
                                 24'(p.peer_ub - 24'd1 - 24'(rng.range(1, 30))));
        end
        // NAKs: the boundary is the PSN (packets before it acknowledged), stale now and then
        if (rng.percent(15)) b = 24'(p.peer_ub - 24'(rng.range(1, 20)));
        else begin
            b         = 24'(p.peer_ub + 24'(rng.range(0, span)));
            p.peer_ub = b;
        end
        if (r < 80) return ack_rsp::make(p.qpn, ack_rsp::K_NAK, b, `OMR_NAK_PSN_SEQ);
        if (r < 88) return ack_rsp::make(p.qpn, ack_rsp::K_NAK, b, 5'(rng.range(1, 3)));
        return ack_rsp::make(p.qpn, ack_rsp::K_RNR, b, 5'(rng.range(0, 31)));
    endfunction

    // ----- Phases -----
    // Past the reset (sampled high at a clock edge) and the init walk
    protected task wait_init();
        do @(posedge clk_vif.clk); while (!vif.rst);
        while (vif.rst || !vif.init_done) @(posedge clk_vif.clk);
        repeat (2) @(posedge clk_vif.clk);
    endtask

    protected task run_rsps(int unsigned n);
        rsps_left = n;
        while (rsps_left != 0) @(posedge clk_vif.clk);
    endtask

    // Stop planning; every planned record queued and accepted. While the record pool is full,
    // the peer acknowledges what was sent every 200 cycles, so records are freed.
    protected task quiesce();
        bit          busy;
        int unsigned held;
        plan_on  = 1'b0;
        flush_on = 1'b1;
        held     = 0;
        do begin
            @(posedge clk_vif.clk);
            busy = waiting.size() != 0 || !ports.idle();
            foreach (all[i]) if (all[i].cur != null) busy = 1'b1;
            if (busy && ports.rsp_q.size() == 0 && ++held % 200 == 0) begin
                foreach (rts_qps[i]) begin
                    ack_qp p;
                    p = rts_qps[i];
                    if (p.sent_psn != p.peer_ub) begin
                        ports.rsp_q.push_back(ack_rsp::make(
                                              p.qpn, ack_rsp::K_ACK, 24'(p.sent_psn - 24'd1)));
                        p.peer_ub = p.sent_psn;
                    end
                end
            end
        end while (busy);
        flush_on = 1'b0;
    endtask

    // Until nothing moved at any port for 400 cycles
    protected task drain();
        int unsigned cqe_pct;
        int unsigned wake_pct;
        cqe_pct        = ports.cqe_pct;
        wake_pct       = ports.wake_pct;
        ports.cqe_pct  = 100;
        ports.wake_pct = 100;
        do @(posedge clk_vif.clk); while (quiet < 400);
        ports.cqe_pct  = cqe_pct;
        ports.wake_pct = wake_pct;
    endtask

    // Every RTS QP's packets acknowledged
    protected task ack_all();
        foreach (rts_qps[i]) begin
            ack_qp p;
            p = rts_qps[i];
            // also where the peer acknowledged all: una_psn may be held by lim (a response
            // merged after the job read next_psn), and a later ACK moves it on
            ports.rsp_q.push_back(ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.sent_psn - 24'd1)));
            p.peer_ub = p.sent_psn;
        end
        drain();
    endtask

    // ACKs and NAKs past every PSN sent, on quiet QPs (Requester ACK handling, ACK past every
    // record); una_psn must stop at next_psn
    protected task past_phase(int unsigned n);
        for (int unsigned i = 0; i < n; i++) begin
            ack_qp  p;
            ack_rsp r;
            p = rts_qps[rng.range(0, rts_qps.size()-1)];
            if (rng.percent(70)) begin
                r = ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.sent_psn + 24'(rng.range(0, 5))));
            end else begin
                r = ack_rsp::make(p.qpn, ack_rsp::K_NAK, 24'(p.sent_psn + 24'(rng.range(1, 5))),
                                  `OMR_NAK_PSN_SEQ);
            end
            r.legal = 1'b0;
            ports.rsp_q.push_back(r);
            if (rng.percent(50)) begin
                ports.rsp_q.push_back(ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.peer_ub - 24'd1)));
            end
            p.peer_ub = p.sent_psn;
        end
        drain();
    endtask

    virtual task body();
        fork
            tick();
        join_none
        ports.sent_gap_pct = 10;
        ports.rsp_gap_pct  = 10;
        case (mode)
            "tput":  body_tput();
            "merge": body_merge();
            "pool":  body_pool();
            "wake":  body_wake();
            default: body_random();
        endcase
    endtask

    protected task body_random();
        int unsigned n;
        n = 3000;
        void'($value$plusargs("rsps=%d", n));
        build_qps(nq, 3);
        wait_init();
        plan_on = 1'b1;
        run_rsps(n);
        quiesce();
        drain();
        past_phase(12);
        plan_on = 1'b1;
        run_rsps(n / 2);
        quiesce();
        ack_all();
    endtask

    protected task body_wake();
        int unsigned n;
        n = 3000;
        void'($value$plusargs("rsps=%d", n));
        build_qps(1, 0);
        wait_init();
        // one response in about 20 cycles, so each job ends with a write-back (+rsp_pct)
        plan_pct = 30;
        rsp_pct  = 5;
        void'($value$plusargs("rsp_pct=%d", rsp_pct));
        plan_on = 1'b1;
        run_rsps(n);
        quiesce();
        ack_all();
    endtask

    protected task body_merge();
        int unsigned n;
        ack_qp       p;
        int unsigned reads0;
        int unsigned held0;
        n = 2000;
        void'($value$plusargs("rsps=%d", n));
        build_qps((nq < 6) ? nq : 6, 1);
        wait_init();
        plan_pct           = 80;
        rsp_pct            = 90;
        ports.rsp_gap_pct  = 0;
        ports.sent_gap_pct = 0;
        plan_on            = 1'b1;
        run_rsps(n);
        quiesce();
        drain();
        // 300 responses for one QP behind one slow context read: a job holds 255 at most
        p            = rts_qps[0];
        ctx.lat_min  = 900;
        ctx.lat_max  = 900;
        ctx.slow_pct = 0;
        reads0       = p.n_reads;
        held0        = ports.n_hdr_held;
        for (int i = 0; i < 300; i++) begin
            if (i == 150)
                ports.rsp_q.push_back(ack_rsp::make(
                                      p.qpn, ack_rsp::K_NAK, p.peer_ub, `OMR_NAK_PSN_SEQ));
            else
                ports.rsp_q.push_back(ack_rsp::make(p.qpn, ack_rsp::K_ACK, 24'(p.peer_ub - 24'd1)));
        end
        drain();
        if (p.n_reads - reads0 < 2 || ports.n_hdr_held == held0) begin
            omr_log::error("ACK_255", $sformatf(
                           "300 responses for QP %0d behind one read: %0d reads, %0d held cycles",
                           p.qpn,
                           p.n_reads - reads0,
                           ports.n_hdr_held - held0
                           ));
        end else begin
            omr_log::info("TEST", $sformatf(
                          "300 responses for QP %0d: %0d context reads, input held %0d cycles",
                          p.qpn,
                          p.n_reads - reads0,
                          ports.n_hdr_held - held0
                          ));
        end
        void'($value$plusargs("lat_min=%d", ctx.lat_min));
        void'($value$plusargs("lat_max=%d", ctx.lat_max));
        quiesce();
        ack_all();
    endtask

    protected task body_pool();
        int unsigned n;
        n = 3000;
        void'($value$plusargs("rsps=%d", n));
        build_qps(nq, 0);
        wait_init();
        max_pkts           = 1;
        max_out            = 1000;
        plan_pct           = 100;
        ports.sent_gap_pct = 0;
        plan_on            = 1'b1;
        while (ports.n_sent_held == 0) @(posedge clk_vif.clk);
        if (model.n_recs != num_cells) begin
            omr_log::error("ACK_POOL_SIZE", $sformatf(
                           "s_sent_ready dropped after %0d records, the pool holds %0d",
                           model.n_recs,
                           num_cells
                           ));
        end else begin
            omr_log::info("TEST", $sformatf("pool full after %0d records", model.n_recs));
        end
        repeat (200) @(posedge clk_vif.clk);
        // ACKs drain the pool while records refill it
        max_pkts = 2;
        rsp_pct  = 100;
        run_rsps(n);
        quiesce();
        ack_all();
        if (ports.n_sent_held < 200) begin
            omr_log::error("ACK_POOL_HELD", $sformatf(
                           "s_sent_ready low for only %0d cycles", ports.n_sent_held));
        end
    endtask

    protected task body_tput();
        int unsigned     per_qp;
        int unsigned     n;
        ack_rec          recs   [$];
        real             rate;
        longint unsigned t0;
        per_qp = 2;
        build_qps((num_qp > 64) ? 255 : 63, 0);
        ctx.lat_min        = 8;
        ctx.lat_max        = 8;
        ctx.slow_pct       = 0;
        ctx.ready_pct      = 100;
        ports.cqe_pct      = 100;
        ports.wake_pct     = 100;
        ports.sent_gap_pct = 0;
        ports.rsp_gap_pct  = 0;
        wait_init();
        for (int k = 0; k < per_qp; k++) begin
            foreach (rts_qps[i]) begin
                ack_rec r;
                r = rts_qps[i].plan(1, 1, rng.percent(50), `OMR_WQE_OP_WRITE, rng.next64(), 64);
                rts_qps[i].cur_queued = 1'b1;
                ports.sent_q.push_back(r);
                recs.push_back(r);
            end
        end
        while (!ports.idle()) @(posedge clk_vif.clk);
        repeat (20) @(posedge clk_vif.clk);
        foreach (recs[i]) begin
            ports.rsp_q.push_back(ack_rsp::make(recs[i].qpn, ack_rsp::K_ACK, recs[i].last_psn));
            model.qps[recs[i].qpn].peer_ub = recs[i].end_psn();
        end
        n = recs.size();
        drain();
        t0   = ports.first_rsp_cycle;
        rate = real'(ctx.last_wr_cycle - t0) / real'(n);
        $display("MEASURE ack_rate %0.2f cycles target <= 4 : %s (%0d samples)", rate,
                 (rate <= 4.0 && model.n_w9 == n) ? "met" : "MISSED", model.n_w9);
        if (rate > 4.0) begin
            omr_log::error("ACK_RATE", $sformatf("%0.2f cycles per ACK against at most 4", rate));
        end
        if (model.n_w9 != n) begin
            omr_log::error("ACK_RATE_SAMPLES", $sformatf(
                           "%0d write-backs for %0d ACKs", model.n_w9, n));
        end
    endtask

    virtual function void final_check();
        int unsigned merges;
        int unsigned rsps;
        int unsigned reads;
        model.final_check(ports.evt_count);
        rsps  = 0;
        reads = 0;
        foreach (all[i]) begin
            rsps += all[i].n_rsp;
            reads += all[i].n_reads;
        end
        merges = rsps - reads;
        omr_log::info("TEST", $sformatf(
                      {
                          "%0d records, %0d released, %0d ACK/NAK responses, %0d context reads ",
                          "(%0d merged), %0d jobs matched with merges (%0d changed the write), ",
                          "%0d writes (%0d word 9, %0d unchanged), %0d limited by lim, ",
                          "%0d wakes, %0d CQEs, ",
                          "%0d drops, %0d other headers, %0d responses out of order, ",
                          "sent held %0d cycles, rxrsp held %0d cycles, evt7 %0d"
                      },
                      model.n_recs,
                      model.n_released,
                      rsps,
                      reads,
                      merges,
                      model.n_jobs_merged,
                      model.n_merge_effect,
                      model.n_writes,
                      model.n_w9,
                      model.n_nochange,
                      model.n_limited,
                      model.n_wakes,
                      model.n_cqes,
                      model.n_drops,
                      model.n_other,
                      ctx.n_ooo,
                      ports.n_sent_held,
                      ports.n_hdr_held,
                      ports.evt_count[7]
                      ));
        if (ports.n_hdr_held != 0 && ports.evt_count[7] == 0) begin
            omr_log::error("ACK_EVT", "input held but event 7 never pulsed");
        end
        if (mode == "merge") begin
            $display("MEASURE merges %0d responses merged, %0d merges changed a write-back",
                     merges, model.n_merge_effect);
            if (merges == 0 || model.n_merge_effect == 0) begin
                omr_log::error("ACK_MERGE_NOT_REACHED", $sformatf(
                               "%0d merged responses, %0d that changed a write-back",
                               merges,
                               model.n_merge_effect
                               ));
            end
        end
        if (mode == "wake") begin
            $display("MEASURE wakes %0d merged, %0d write-backs in the cycle their QP's wake left",
                     model.n_wake_merged, model.n_wake_race);
            if (model.n_wake_merged == 0 || model.n_wake_race == 0) begin
                omr_log::error("ACK_WAKE_NOT_REACHED", $sformatf(
                               "%0d merged wakes, %0d write-backs as their QP's wake left",
                               model.n_wake_merged,
                               model.n_wake_race
                               ));
            end
        end
        if (mode == "random") begin
            if (model.n_limited == 0 || ctx.n_ooo == 0 || model.n_drops == 0 ||
                model.n_other == 0 || model.n_cqes == 0 || model.n_wakes == 0) begin
                omr_log::error("ACK_NOT_REACHED", "a case of the random test was never reached");
            end
        end
    endfunction
endclass
