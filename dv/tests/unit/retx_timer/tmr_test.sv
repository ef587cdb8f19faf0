// tmr_test: unit test of the retransmit timer wheel (Retransmit timer wheel; Architecture,
// streams tmr_arm, tmr_cmd and tmr_fire). The test plays the segmenter (arms with a timeout
// code) and the ACK handling (link commands for 2^k ticks, the check stream's ready, and link
// commands in answer to checks); tmr_model checks every check (QPN, cycle window) and that none
// is lost or doubled, and the event counts against its own. Timeout codes c give k = c - 1;
// links are for 2^min(k, LINK_K) ticks. +test=
//   basic  - QPs armed with random codes (code 0 now and then: no link), left to be checked;
//   relink - QPs armed, and every check answered by a link command (as the ACK handling does
//            while packets are outstanding), some with exponents above LINK_K, then let go;
//            arms and link commands of armed QPs (dropped);
//   slot   - many QPs armed back to back with one code: within one tick (one slot) at a long
//            tick, or over a few short ticks (more entries in a slot than a tick walks);
//   long   - exponents above LINK_K up to 30: linked for 2^LINK_K ticks; fails unless reached;
//   tick   - phases at different tick settings (4, 16, 7, 64, 5 cycles; +tick0..4), each started
//            with the wheel idle, the new setting allowed to wait for the end of an old tick;
//   stop   - the tick set to 0 with QPs armed: no check while stopped, all come after the
//            restart, late by the stop;
//   bp     - check ready held low for long stretches while many QPs come due, arms and links
//            going on (a full FIFO, ticks lost): fails unless the stall outlasted the FIFO and
//            evt bit 3 pulsed;
//   same   - an arm and a link command for one QP presented in the same cycle (one is dropped),
//            and links for a QP in the cycles around its check: fails unless both outcomes (the
//            link dropped, the link taken as a new one after the walk) were seen;
//   random - all kinds of input mixed over many QPs, random check ready, checks answered;
//   notice - QPs armed, then QP notices (Architecture document, "QP notice"): an ending notice
//            (reset or init) with no arm after it (no check ever), the same followed by one arm
//            while the QP is stale (its check never early, not lost), two ending notices back
//            to back then an arm, a notice that ends nothing (ready-to-send, error or an
//            undefined state, in turn: the QP's check comes as without it), a notice of a QP
//            not armed then an arm (a normal arm), and an error-state notice then an ending
//            notice then an arm (firmware's error move, then its re-creation); fails unless
//            each kind and each state value 0 to 7 was reached;
//   notice_full - more armed QPs notified back to back than the stale table holds: the
//            notices wait for a visit to free an entry (held, within the longest link plus
//            two ticks), then half of the QPs are armed again; fails unless a notice was held.
// Every run also checks the tick position and the event counts. A cycle watchdog (+max_cycles)
// ends a hung run. Knobs: +qps, +iters, +tick, +fire_pct, +gap_pct, +debug.
class tmr_test extends omr_test;
    virtual tb_tmr_if vif;
    int unsigned num_qp;
    int unsigned slots;
    int unsigned fire_depth;
    int unsigned link_k;
    string mode;
    tmr_model model;
    tmr_ports ports;
    longint unsigned cycle;
    int unsigned nq;
    int unsigned iters;
    int unsigned tick;
    int unsigned n_visit_cmd;  // links accepted around their QP's check
    int unsigned n_stop_fire;  // checks while the wheel was stopped (after the drain margin)

    function new(virtual omr_clk_if ci, virtual tb_tmr_if vif, int unsigned num_qp,
                 int unsigned slots, int unsigned fire_depth, int unsigned link_k);
        super.new("tmr_test", ci, 3000000);
        this.vif        = vif;
        this.num_qp     = num_qp;
        this.slots      = slots;
        this.fire_depth = fire_depth;
        this.link_k     = link_k;
        mode            = "random";
        void'($value$plusargs("test=%s", mode));
        env   = new("env");
        model = new("model", num_qp, slots, link_k);
        ports = new("ports", vif, model);
        env.add_child(model);
        env.add_child(ports);
        cycle = 0;
        nq    = (num_qp > 64) ? 512 : 64;
        void'($value$plusargs("qps=%d", nq));
        if (nq > num_qp) nq = num_qp;
        iters = 40;
        void'($value$plusargs("iters=%d", iters));
        tick = 8;
        void'($value$plusargs("tick=%d", tick));
        void'($value$plusargs("fire_pct=%d", ports.fire_pct));
        void'($value$plusargs("gap_pct=%d", ports.gap_pct));
        if ($test$plusargs("debug")) omr_log::verbosity = 2;
        n_visit_cmd = 0;
        n_stop_fire = 0;
        foreach (n_ntc_kind[i]) n_ntc_kind[i] = 0;
        foreach (n_ntc_state[i]) n_ntc_state[i] = 0;
        keep_next = `OMR_QPS_RTS;
    endfunction

    // ----- Per-cycle loop -----
    protected task clock_loop();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            ports.cycle = cycle;
            ports.sample();
            ports.drive();
        end
    endtask

    protected task wait_init();
        do @(posedge clk_vif.clk); while (!vif.rst);
        while (vif.rst || !vif.init_done) @(posedge clk_vif.clk);
        repeat (2) @(posedge clk_vif.clk);
    endtask

    protected task wait_inputs();
        while (!ports.idle()) @(posedge clk_vif.clk);
    endtask

    // Every QP's fires seen or its windows ended; then a quiet margin
    protected task drain();
        longint unsigned t0;
        wait_inputs();
        t0 = cycle;
        while (!model.idle()) begin
            @(posedge clk_vif.clk);
            if (cycle == t0 + 200000) begin
                omr_log::error(
                    "TMR_DRAIN", $sformatf(
                    "%0d QPs not idle after 200,000 cycles: %s", model.n_active(), model.dump(4)));
            end
        end
        repeat (2 * tick + 40) @(posedge clk_vif.clk);
        model.new_phase();
    endtask

    protected task set_tick(int unsigned t);
        if (!model.idle() || !ports.idle()) begin
            omr_log::error("TMR_STIM", "tick changed while the wheel is not idle");
        end
        vif.cfg_tick <= 16'(t);
        model.tick_cycles = longint'(t);
        // below 8 cycles a visit and its walk may not fit in a tick: the wheel may run up to
        // its 255 counted ticks behind (the specification states no shortest tick)
        model.lag_slack   = (t < 8) ? 256 * longint'(t) : 0;
        void'($value$plusargs("lag_slack=%d", model.lag_slack));
        omr_log::info("TEST", $sformatf(
                      "tick %0d -> %0d at cycle %0d (events %0d %0d %0d %0d)",
                      tick,
                      t,
                      cycle,
                      ports.evt_count[0],
                      ports.evt_count[1],
                      ports.evt_count[2],
                      ports.evt_count[3]
                      ));
        // the new setting may take effect at the end of a tick of the old one
        repeat (2 * tick + 2 * t + 40) @(posedge clk_vif.clk);
        tick = t;
    endtask

    protected function int unsigned pick_qp();
        int unsigned i;
        i = rng.range(0, nq - 1);
        if (i == nq - 1) return num_qp - 1;
        return i * (num_qp / nq);
    endfunction

    protected function void pick_distinct(int unsigned n, ref int unsigned q[$]);
        bit used[int unsigned];
        q.delete();
        if (n > nq) n = nq;
        while (q.size() < n) begin
            int unsigned x;
            x = pick_qp();
            if (!used.exists(x)) begin
                used[x] = 1'b1;
                q.push_back(x);
            end
        end
    endfunction

    // Timeout code with exponent in kmin..kmax (T = 2^(code-1) ticks)
    protected function bit [4:0] tcode(int unsigned kmin, int unsigned kmax);
        return 5'(rng.range(kmin, kmax) + 1);
    endfunction

    // Cycles a link of timeout code c waits for its check (at least)
    protected function longint unsigned tlen(bit [4:0] c);
        return model.link_ticks(tmr_model::timeout_k(c)) * tick;
    endfunction

    // An arm and a link command for QP q presented from the same cycle (both queues empty first)
    protected task push_pair(int unsigned q, bit [4:0] c, bit [4:0] k);
        wait_inputs();
        ports.arm(q, c, 1'b1);
        ports.cmd(q, k, 1'b1);
    endtask

    // ----- Phases -----
    protected task phase_basic(int unsigned n, int unsigned kmin, int unsigned kmax);
        for (int unsigned i = 0; i < n; i++) begin
            ports.arm(pick_qp(), rng.percent(5) ? 5'd0 : tcode(kmin, kmax));
            if (rng.percent(30)) repeat (rng.range(1, 3 * tick)) @(posedge clk_vif.clk);
            if (ports.arm_q.size() > 4) wait_inputs();
        end
        drain();
    endtask

    // n QPs armed; every check answered by a link (exponents kmin..kmax, some above LINK_K)
    // for dur cycles, with arms and links of armed QPs meanwhile; then the checks are let go
    protected task phase_relink(int unsigned n, int unsigned kmin, int unsigned kmax,
                                longint unsigned dur);
        int unsigned     q  [$];
        longint unsigned t0;
        pick_distinct(n, q);
        ports.relink_pct  = 100;
        ports.relink_kmin = kmin;
        ports.relink_kmax = kmax;
        foreach (q[i]) ports.arm(q[i], tcode(kmin, kmax));
        t0 = cycle;
        while (cycle < t0 + dur) begin
            int unsigned x;
            x = q[rng.range(0, q.size()-1)];
            if (rng.percent(50)) ports.arm(x, tcode(kmin, kmax));
            else ports.cmd(x, 5'(rng.range(kmin, kmax)));
            wait_inputs();
            repeat (rng.range(1, 2 * tick)) @(posedge clk_vif.clk);
        end
        ports.relink_pct = 0;
        drain();
    endtask

    // n QPs armed back to back with one code
    protected task phase_slot(int unsigned n, int unsigned k, int unsigned fire_pct);
        int unsigned gap;
        int unsigned fpct;
        int unsigned q    [$];
        gap            = ports.gap_pct;
        fpct           = ports.fire_pct;
        ports.gap_pct  = 0;
        ports.fire_pct = fire_pct;
        pick_distinct(n, q);
        foreach (q[i]) ports.arm(q[i], 5'(k + 1));
        wait_inputs();
        ports.gap_pct = gap;
        drain();
        ports.fire_pct = fpct;
    endtask

    // Fire ready low for hold cycles from the middle of n QPs' timeouts
    protected task phase_bp(int unsigned n, int unsigned kmin, int unsigned kmax,
                            int unsigned hold);
        int unsigned     q  [$];
        longint unsigned t0;
        pick_distinct(n, q);
        foreach (q[i]) ports.arm(q[i], tcode(kmin, kmax));
        wait_inputs();
        t0              = cycle;
        ports.hold_from = cycle + ((longint'(1) << kmin) * tick) / 2;
        ports.hold_to   = ports.hold_from + hold;
        // arms and commands go on during the hold
        while (cycle < ports.hold_to) begin
            int unsigned x;
            x = pick_qp();
            if (rng.percent(60)) ports.arm(x, tcode(kmin, kmax));
            else ports.cmd(x, 5'(rng.range(kmin, kmax)));
            wait_inputs();
            repeat (rng.range(0, 3 * tick)) @(posedge clk_vif.clk);
        end
        drain();
        omr_log::info("TEST", $sformatf(
                      {
                          "back-pressure: fire held %0d cycles, longest stall %0d, ",
                          "%0d ticks lost, walk held %0d cycles"
                      },
                      hold,
                      ports.max_stall_run,
                      ports.evt_count[2],
                      ports.evt_count[3]
                      ));
    endtask

    // An arm and a link command for one QP presented in the same cycle: one enters the wheel,
    // the other finds the QP armed and is dropped
    protected task phase_same(int unsigned n, int unsigned kmin, int unsigned kmax);
        int unsigned gap;
        gap           = ports.gap_pct;
        ports.gap_pct = 0;
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned       q;
            bit          [4:0] c;
            q = pick_qp();
            c = tcode(kmin, kmax);
            if (rng.percent(50)) begin
                ports.arm(q, c);
                wait_inputs();
                repeat (rng.range(0, int'(tlen(c)))) @(posedge clk_vif.clk);
            end
            push_pair(q, c, 5'(rng.range(kmin, kmax)));
            wait_inputs();
            repeat (rng.range(0, 4)) @(posedge clk_vif.clk);
        end
        ports.gap_pct = gap;
        drain();
    endtask

    // A link command for QP q in the cycles around its check (the visit of its slot): dropped
    // while the QP is armed, a new link once the walk has handed it over
    protected task phase_visit(int unsigned n, int unsigned kmin, int unsigned kmax);
        int unsigned gap;
        gap           = ports.gap_pct;
        ports.gap_pct = 0;
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned           q;
            bit              [4:0] c;
            longint unsigned       t;
            longint unsigned       due;
            q = pick_qp();
            if (!model.idle()) drain();
            c = tcode(kmin, kmax);
            ports.arm(q, c);
            wait_inputs();
            t   = cycle;
            // the check comes L to L + 1 ticks after the arm, plus the pipeline
            due = t + tlen(c) + longint'(rng.range(0, tick + 12));
            while (cycle + 1 < due) @(posedge clk_vif.clk);
            ports.cmd(q, 5'(rng.range(kmin, kmax)));
            wait_inputs();
            n_visit_cmd++;
        end
        ports.gap_pct = gap;
        drain();
    endtask

    // A state that ends the QP's work: reset or init
    protected function bit [2:0] end_state();
        return rng.range(0, 1) ? `OMR_QPS_INIT : `OMR_QPS_RESET;
    endfunction

    bit [2:0] keep_next;
    // A state that ends nothing, in turn: ready-to-send, error, then the undefined codes 4 to 7
    protected function bit [2:0] keep_state();
        bit [2:0] st;
        st        = keep_next;
        keep_next = (keep_next == 3'd7) ? `OMR_QPS_RTS : keep_next + 3'd1;
        return st;
    endfunction

    protected task wait_notices();
        while (!ports.ntc_idle()) @(posedge clk_vif.clk);
    endtask

    int unsigned n_ntc_kind [6];  // notice cases reached, by kind (phase_notice)
    int unsigned n_ntc_state[8];  // notices given, by state (phase_notice)

    protected task give_notice(int unsigned q, bit [2:0] st);
        ports.notice(q, st);
        n_ntc_state[st]++;
    endtask

    // n QPs armed (exponents kmin..kmax), then each gets one notice case (kinds in the header)
    protected task phase_notice(int unsigned n, int unsigned kmin, int unsigned kmax);
        int unsigned q   [$];
        int unsigned kind[$];
        int unsigned gap;
        gap           = ports.gap_pct;
        ports.gap_pct = 0;
        pick_distinct(n, q);
        foreach (q[i]) begin
            kind.push_back(rng.range(0, 5));
            if (kind[i] != 4) ports.arm(q[i], tcode(kmin, kmax));
        end
        wait_inputs();
        // well before the first check: at most half the shortest link time
        repeat (rng.range(4, ((1 << kmin) * tick) / 2)) @(posedge clk_vif.clk);
        foreach (q[i]) begin
            case (kind[i])
                2: give_notice(q[i], keep_state());
                5: give_notice(q[i], `OMR_QPS_ERROR);
                default: give_notice(q[i], end_state());
            endcase
            if (kind[i] == 3 || kind[i] == 5) give_notice(q[i], end_state());
            wait_notices();
            n_ntc_kind[kind[i]]++;
            if (kind[i] == 1 || kind[i] == 3 || kind[i] == 4 || kind[i] == 5) begin
                repeat (rng.range(4, 3 * tick)) @(posedge clk_vif.clk);
                ports.arm(q[i], tcode(kmin, kmax));
                wait_inputs();
            end
        end
        ports.gap_pct = gap;
        drain();
    endtask

    // n armed QPs notified back to back (the stale table fills), then half armed again
    protected task phase_notice_full(int unsigned n, int unsigned k);
        int unsigned q[$];
        pick_distinct(n, q);
        foreach (q[i]) ports.arm(q[i], 5'(k + 1));
        wait_inputs();
        repeat (4) @(posedge clk_vif.clk);
        foreach (q[i]) ports.notice(q[i], end_state());
        wait_notices();
        repeat (8) @(posedge clk_vif.clk);
        foreach (q[i]) if (i % 2 == 0) ports.arm(q[i], tcode(1, k));
        wait_inputs();
        drain();
    endtask

    // Tick 0 for stop cycles while n QPs are armed: no fire after the first margin cycles
    protected task phase_stop(int unsigned n, int unsigned k, longint unsigned stop);
        int unsigned     q      [$];
        int unsigned     fires0;
        longint unsigned margin;
        pick_distinct(n, q);
        foreach (q[i]) ports.arm(q[i], 5'(k + 1));
        wait_inputs();
        repeat (((longint'(1) << k) * tick) / 2) @(posedge clk_vif.clk);
        vif.cfg_tick <= 16'd0;
        model.tick_cycles = 0;
        // ticks counted before the stop are still visited
        margin            = 2 * longint'(n) + 64;
        repeat (margin) @(posedge clk_vif.clk);
        fires0 = ports.n_fire;
        repeat (stop) @(posedge clk_vif.clk);
        n_stop_fire += ports.n_fire - fires0;
        if (ports.n_fire != fires0) begin
            omr_log::error("TMR_STOP", $sformatf(
                           "%0d fires while the tick was 0", ports.n_fire - fires0));
        end
        vif.cfg_tick <= 16'(tick);
        model.tick_cycles = longint'(tick);
        drain();
    endtask

    protected task phase_random(int unsigned n, int unsigned kmin, int unsigned kmax);
        ports.relink_pct  = 40;
        ports.relink_kmin = kmin;
        ports.relink_kmax = kmax;
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned q;
            q = pick_qp();
            case (rng.range(
                0, 9
            ))
                0, 1, 2, 3: ports.arm(q, rng.percent(3) ? 5'd0 : tcode(kmin, kmax));
                4, 5: ports.cmd(q, 5'(rng.range(kmin, kmax)));
                6: push_pair(q, tcode(kmin, kmax), 5'(rng.range(kmin, kmax)));
                default: repeat (rng.range(1, 4 * tick)) @(posedge clk_vif.clk);
            endcase
            if (ports.arm_q.size() > 4 || ports.cmd_q.size() > 4) wait_inputs();
        end
        ports.relink_pct = 0;
        drain();
    endtask

    virtual task body();
        int unsigned ls;
        vif.arm_valid  <= 1'b0;
        vif.cmd_valid  <= 1'b0;
        vif.fire_ready <= 1'b1;
        vif.cfg_tick   <= 16'(tick);
        model.tick_cycles = longint'(tick);
        model.lag_slack   = (tick < 8) ? 256 * longint'(tick) : 0;
        fork
            clock_loop();
        join_none
        wait_init();
        ls = $clog2(slots);
        case (mode)
            "basic": begin
                phase_basic(iters, 1, 5);
                phase_basic(iters, 0, 2);
            end
            "relink": begin
                phase_relink(iters / 4 + 1, 1, 4, 60 * tick * 16);
                phase_relink(iters / 4 + 1, 2, link_k + 2, 20 * tick * (1 << link_k));
            end
            "slot": begin
                // run at a long tick (+tick): every arm of a phase within one tick; at a short
                // one: more entries in a slot than a tick walks
                phase_slot((nq > 128) ? 128 : nq, 2, 30);
                phase_slot((nq > 128) ? 128 : nq, 3, 100);
                phase_slot((nq > 128) ? 128 : nq, 1, 50);
            end
            "long": begin
                phase_basic(iters / 4 + 1, link_k, 30);
                phase_relink(8, link_k - 1, 30, 6 * tick * (1 << link_k));
            end
            "tick": begin
                int unsigned ticks[5] = '{4, 16, 7, 64, 5};
                void'($value$plusargs("tick0=%d", ticks[0]));
                void'($value$plusargs("tick1=%d", ticks[1]));
                void'($value$plusargs("tick2=%d", ticks[2]));
                void'($value$plusargs("tick3=%d", ticks[3]));
                void'($value$plusargs("tick4=%d", ticks[4]));
                foreach (ticks[i]) begin
                    set_tick(ticks[i]);
                    phase_basic(iters / 2, 1, 4);
                    phase_relink(4, 1, 3, 8 * 64 * ticks[i]);
                end
            end
            "stop": begin
                phase_basic(iters / 4, 1, 3);
                phase_stop(16, 4, 600);
                phase_stop(8, 2, 2000);
                phase_basic(iters / 4, 1, 3);
            end
            "bp": begin
                phase_bp(nq / 2, 2, 4, 3000);
                phase_bp(nq / 4, 1, 3, 400);
            end
            "same": begin
                phase_same(iters, 2, 5);
                phase_visit(iters, 2, 5);
            end
            "notice": begin
                model.drop_evt_strict = 1'b0;
                // a notice is taken within a few cycles while the table has a free entry
                ports.ntc_max_held    = ((1 << link_k) + 2) * tick + 64;
                for (int unsigned r = 0; r < iters / 4 + 1; r++) phase_notice(8, 2, link_k + 1);
                phase_notice(4, link_k, link_k + 3);
            end
            "notice_full": begin
                model.drop_evt_strict = 1'b0;
                // a full table holds a notice until a visit frees an entry: at most the
                // longest link and two ticks
                ports.ntc_max_held    = ((1 << link_k) + 2) * tick + 64;
                phase_notice_full(12, link_k);
                phase_notice_full(12, link_k + 2);
                phase_basic(iters / 4 + 1, 1, 4);
            end
            default: begin
                phase_random(iters * 20, 1, 6);
                phase_random(iters * 2, link_k - 1, link_k + 3);
            end
        endcase
    endtask

    virtual function void final_check();

        omr_log::info("TEST", $sformatf(
                      {
                          "%0d arms (%0d code 0), %0d link commands (%0d answering checks), ",
                          "%0d checks (%0d of links above LINK_K); links: %0d new, %0d dropped, ",
                          "%0d near a check (%0d taken, %0d dropped); check stalled %0d cycles ",
                          "(longest %0d); arm held %0d (longest %0d), command held %0d ",
                          "(longest %0d); both presented %0d cycles; events %0d %0d %0d %0d; ",
                          "%0d tick steps; checks at %0.3f to %0.3f of their link time"
                      },
                      model.n_arm,
                      model.n_arm_nop,
                      model.n_link,
                      ports.n_relink,
                      model.n_fire,
                      model.n_clamped,
                      model.n_new,
                      model.n_drop,
                      model.n_near,
                      model.n_near_taken,
                      model.n_near_drop,
                      ports.n_stall,
                      ports.max_stall_run,
                      ports.n_arm_held,
                      ports.max_arm_run,
                      ports.n_cmd_held,
                      ports.max_cmd_run,
                      ports.n_both_valid,
                      ports.evt_count[0],
                      ports.evt_count[1],
                      ports.evt_count[2],
                      ports.evt_count[3],
                      ports.now_steps,
                      model.min_pos,
                      model.max_pos
                      ));
        omr_log::info("TEST", $sformatf(
                      {
                          "notices: %0d taken (%0d ending nothing, %0d of them of armed QPs; ",
                          "ending: %0d of armed QPs, %0d of QPs not armed), held %0d cycles ",
                          "(longest %0d); links ended %0d, taken ",
                          "while stale %0d (%0d with a drop event); ended checks taken at the ",
                          "notice %0d; drop events naming no link %0d"
                      },
                      model.n_notice,
                      model.n_keep,
                      model.n_keep_armed,
                      model.n_notice_armed,
                      model.n_notice_idle,
                      ports.n_ntc_held,
                      ports.max_ntc_run,
                      model.n_ended,
                      model.n_stale_link,
                      model.n_stale_drop,
                      model.n_grace_fire,
                      model.n_drop_other
                      ));
        if (!model.idle()) begin
            omr_log::error("TMR_END", $sformatf(
                           "%0d QPs still armed at the end: %s", model.n_active(), model.dump(4)));
        end
        if (ports.n_fire == 0) omr_log::error("TMR_NOT_REACHED", "no check at all");
        if (ports.now_steps == 0)
            omr_log::error("TMR_NOT_REACHED", "the tick position never moved");
        if (ports.evt_count[0] != model.n_fire ||
            ports.evt_count[1] != model.n_drop + model.n_drop_other) begin
            omr_log::error("TMR_EVT", $sformatf(
                           "events 0/1 counted %0d/%0d; checks taken %0d, links dropped %0d",
                           ports.evt_count[0],
                           ports.evt_count[1],
                           model.n_fire,
                           model.n_drop
                           ));
        end
        case (mode)
            "same": begin
                if (ports.n_both_valid == 0 || model.n_near_taken == 0 ||
                    model.n_near_drop == 0) begin
                    omr_log::error("TMR_NOT_REACHED", $sformatf(
                                   {
                                       "%0d cycles with arm and command presented; links near ",
                                       "a check: %0d taken, %0d dropped"
                                   },
                                   ports.n_both_valid,
                                   model.n_near_taken,
                                   model.n_near_drop
                                   ));
                end
            end
            "long": begin
                if (model.n_clamped == 0) begin
                    omr_log::error("TMR_NOT_REACHED", "no check of a link above LINK_K");
                end
            end
            "bp": begin
                if (ports.max_stall_run <= fire_depth + 8 || ports.evt_count[3] == 0) begin
                    omr_log::error("TMR_NOT_REACHED", $sformatf(
                                   "longest check stall %0d cycles, walk held %0d cycles",
                                   ports.max_stall_run,
                                   ports.evt_count[3]
                                   ));
                end
            end
            "notice": begin
                foreach (n_ntc_kind[i])
                if (n_ntc_kind[i] == 0)
                    omr_log::error("TMR_NOT_REACHED", $sformatf("notice case %0d not reached", i));
                foreach (n_ntc_state[i])
                if (n_ntc_state[i] == 0)
                    omr_log::error("TMR_NOT_REACHED", $sformatf("no notice of state %0d", i));
                if (model.n_keep_armed == 0)
                    omr_log::error("TMR_NOT_REACHED", "no notice that ends nothing of an armed QP");
                if (model.n_notice_armed == 0 || model.n_stale_link == 0)
                    omr_log::error("TMR_NOT_REACHED",
                                   "no notice of an armed QP, or no arm while stale");
            end
            "notice_full": begin
                if (ports.max_ntc_run == 0)
                    omr_log::error("TMR_NOT_REACHED", "no notice held by a full stale table");
            end
            "relink": begin
                if (ports.n_relink == 0 || model.n_drop == 0) begin
                    omr_log::error("TMR_NOT_REACHED", "no check answered or no link dropped");
                end
            end
            default: ;
        endcase
    endfunction
endclass
