// tmr_test: unit test of the retransmit timer wheel (Retransmit timer wheel; Architecture,
// streams tmr_arm, tmr_cmd and tmr_fire). The test plays the segmenter (arms) and the ACK
// handling (re-arm, disarm and RNR-wait commands, fire ready); tmr_model checks every fire
// (QPN, kind, cycle window) and that none is lost or doubled. Timeout codes c give T = 2^(c-1)
// ticks, RNR codes 2^(2 + c/4). +test=
//   basic  - QPs armed with random codes (code 0 now and then: no timer), left to fire;
//   rearm  - QPs re-armed again and again before their timeout, also with other codes (no fire
//            may come before T after the last re-arm), then left to fire; arms of armed QPs;
//   disarm - arm then disarm before the timeout, disarm and arm again (the DISARMED entry
//            touched), re-arm with code 0, disarm of an idle QP;
//   rnr    - RNR waits on idle and armed QPs, re-armed or disarmed during the wait now and then;
//   slot   - many QPs armed back to back with one code: within one tick (one slot) at a long
//            tick, or over a few short ticks (more entries in a slot than a tick walks);
//   long   - timeouts of one wheel round and more (several rounds), re-armed now and then;
//   tick   - phases at different tick settings (4, 16, 7, 64, 5 cycles; +tick0..4), each started
//            with the wheel idle, the new setting allowed to wait for the end of an old tick;
//   stop   - the tick set to 0 with QPs armed: no fire while stopped, all fire after the
//            restart, late by the stop;
//   bp     - fire ready held low for long stretches while many QPs expire, arms and commands
//            going on (a full fire FIFO, ticks lost): fails unless the stall outlasted the FIFO
//            and evt bit 3 pulsed;
//   same   - an arm and a command for one QP presented in the same cycle (each command kind),
//            and commands for a QP in the cycles around its due fire (its slot visit): fails
//            unless both orders (fire before the command, command before the fire) were seen;
//   random - all kinds of input mixed over many QPs, random fire ready.
// Every run also checks the event counts (evt 0 and 1 against the fires). A cycle watchdog
// (+max_cycles) ends a hung run. Knobs: +qps, +iters, +tick, +fire_pct, +gap_pct, +debug.
class tmr_test extends omr_test;
    virtual tb_tmr_if vif;
    int unsigned num_qp;
    int unsigned slots;
    int unsigned fire_depth;
    string mode;
    tmr_model model;
    tmr_ports ports;
    longint unsigned cycle;
    int unsigned nq;
    int unsigned iters;
    int unsigned tick;
    int unsigned n_visit_cmd;  // commands accepted inside their QP's fire window
    int unsigned n_fire_first;  // ... after the QP's fire
    int unsigned n_cmd_first;  // ... before it
    int unsigned n_stop_fire;  // fires while the wheel was stopped (after the drain margin)

    function new(virtual omr_clk_if ci, virtual tb_tmr_if vif, int unsigned num_qp,
                 int unsigned slots, int unsigned fire_depth);
        super.new("tmr_test", ci, 3000000);
        this.vif        = vif;
        this.num_qp     = num_qp;
        this.slots      = slots;
        this.fire_depth = fire_depth;
        mode            = "random";
        void'($value$plusargs("test=%s", mode));
        env   = new("env");
        model = new("model", num_qp, slots);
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
        n_visit_cmd  = 0;
        n_fire_first = 0;
        n_cmd_first  = 0;
        n_stop_fire  = 0;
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

    // RNR timer code with exponent in kmin..kmax (2 + code / 4, 2 to 9)
    protected function bit [4:0] rcode(int unsigned kmin, int unsigned kmax);
        if (kmin < 2) kmin = 2;
        if (kmax > 9) kmax = 9;
        if (kmax < kmin) kmax = kmin;
        return 5'((rng.range(kmin, kmax) - 2) * 4 + rng.range(0, 3));
    endfunction

    protected function longint unsigned tlen(bit [4:0] c);
        return (longint'(1) << tmr_model::timeout_k(c)) * tick;
    endfunction

    // An arm and a command for QP q presented from the same cycle (both queues empty first)
    protected task push_pair(int unsigned q, bit [4:0] c, bit [1:0] op, bit [4:0] c2);
        wait_inputs();
        ports.arm(q, c, 1'b1);
        ports.cmd(q, op, c2, 1'b1);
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

    // QPs re-armed k times each before their timeout, sometimes with another code, then left
    protected task phase_rearm(int unsigned n, int unsigned reps, int unsigned kmin,
                               int unsigned kmax);
        int unsigned           q   [$];
        bit              [4:0] c   [$];
        longint unsigned       len;
        pick_distinct(n, q);
        foreach (q[i]) begin
            c.push_back(tcode(kmin, kmax));
            ports.arm(q[i], c[i]);
        end
        len = 0;
        foreach (c[i]) if (len == 0 || tlen(c[i]) < len) len = tlen(c[i]);
        for (int unsigned r = 0; r < reps; r++) begin
            wait_inputs();
            repeat (rng.range(int'(len / 4), int'(len * 3 / 5)) + 1) @(posedge clk_vif.clk);
            foreach (q[i]) begin
                if (rng.percent(15)) c[i] = tcode(kmin, kmax);
                ports.cmd(q[i], 2'd0, c[i]);
                if (rng.percent(20)) ports.arm(q[i], tcode(kmin, kmax));
            end
            len = 0;
            foreach (c[i]) if (len == 0 || tlen(c[i]) < len) len = tlen(c[i]);
        end
        drain();
    endtask

    protected task phase_disarm(int unsigned n, int unsigned kmin, int unsigned kmax);
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned       q;
            bit          [4:0] c;
            q = pick_qp();
            c = tcode(kmin, kmax);
            case (rng.range(
                0, 4
            ))
                0: begin
                    ports.arm(q, c);
                    wait_inputs();
                    repeat (rng.range(0, int'(tlen(c) * 4 / 5))) @(posedge clk_vif.clk);
                    ports.cmd(q, 2'd1, 5'(rng.range(0, 31)));
                end
                1: begin
                    // disarmed, then armed again while still linked: TOUCHED
                    ports.arm(q, c);
                    wait_inputs();
                    repeat (rng.range(0, int'(tlen(c) / 2))) @(posedge clk_vif.clk);
                    ports.cmd(q, 2'd1, 5'd0);
                    wait_inputs();
                    repeat (rng.range(0, 5)) @(posedge clk_vif.clk);
                    if (rng.percent(50)) ports.arm(q, tcode(kmin, kmax));
                    else ports.cmd(q, 2'd0, tcode(kmin, kmax));
                end
                2: ports.cmd(q, 2'd1, 5'd0);  // disarm of an idle QP
                3: begin
                    // re-arm with code 0 disarms
                    ports.arm(q, c);
                    wait_inputs();
                    repeat (rng.range(0, int'(tlen(c) / 2))) @(posedge clk_vif.clk);
                    ports.cmd(q, 2'd0, 5'd0);
                end
                default: begin
                    ports.cmd(q, 2'd0, c);  // re-arm of an idle QP links it
                    wait_inputs();
                    if (rng.percent(50)) ports.cmd(q, 2'd1, 5'd0);
                end
            endcase
            if (rng.percent(40)) repeat (rng.range(1, 2 * tick)) @(posedge clk_vif.clk);
        end
        drain();
    endtask

    protected task phase_rnr(int unsigned n, int unsigned kmin, int unsigned kmax);
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned       q;
            bit          [4:0] c;
            bit          [4:0] rc;
            q  = pick_qp();
            c  = tcode(kmin, kmax);
            rc = rcode(kmin, kmax);
            if (rng.percent(50)) begin
                ports.arm(q, c);
                wait_inputs();
                repeat (rng.range(0, int'(tlen(c) / 2))) @(posedge clk_vif.clk);
            end
            ports.cmd(q, 2'd2, rc);
            if (rng.percent(25)) begin
                wait_inputs();
                repeat (rng.range(0, 4 * tick)) @(posedge clk_vif.clk);
                ports.cmd(q, rng.percent(50) ? 2'd0 : 2'd1, c);
            end else if (rng.percent(20)) begin
                ports.arm(q, c);  // an arm during an RNR wait leaves it alone
            end
            if (rng.percent(40)) repeat (rng.range(1, 4 * tick)) @(posedge clk_vif.clk);
            if (ports.cmd_q.size() > 4) wait_inputs();
        end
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
            case (rng.range(
                0, 3
            ))
                0, 1: ports.arm(x, tcode(kmin, kmax));
                2: ports.cmd(x, 2'(rng.range(0, 1)), tcode(kmin, kmax));
                default: ports.cmd(x, 2'd2, rcode(kmin, kmax));
            endcase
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

    // An arm and a command for one QP presented in the same cycle, each command kind
    protected task phase_same(int unsigned n, int unsigned kmin, int unsigned kmax);
        int unsigned gap;
        gap           = ports.gap_pct;
        ports.gap_pct = 0;
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned       q;
            bit          [4:0] c;
            bit          [1:0] op;
            q  = pick_qp();
            c  = tcode(kmin, kmax);
            op = 2'(i % 3);
            if (rng.percent(50)) begin
                ports.arm(q, c);
                wait_inputs();
                repeat (rng.range(0, int'(tlen(c)))) @(posedge clk_vif.clk);
            end
            push_pair(q, c, op, (op == 2'd2) ? rcode(kmin, kmax) : tcode(kmin, kmax));
            wait_inputs();
            repeat (rng.range(0, 4)) @(posedge clk_vif.clk);
        end
        ports.gap_pct = gap;
        drain();
    endtask

    // A command for QP q inside its fire window (around the visit of its slot)
    protected task phase_visit(int unsigned n, int unsigned kmin, int unsigned kmax);
        int unsigned gap;
        gap           = ports.gap_pct;
        ports.gap_pct = 0;
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned           q;
            bit              [4:0] c;
            longint unsigned       t;
            longint unsigned       due;
            int unsigned           fires0;
            bit              [1:0] op;
            q = pick_qp();
            if (!model.idle()) drain();
            c = tcode(kmin, kmax);
            ports.arm(q, c);
            wait_inputs();
            t      = cycle;
            // the fire comes T to T + 1 ticks after the arm, plus the pipeline
            due    = t + tlen(c) + longint'(rng.range(0, tick + 12));
            fires0 = ports.n_fire;
            while (cycle + 1 < due) @(posedge clk_vif.clk);
            op = 2'(rng.range(0, 2));
            ports.cmd(q, op, (op == 2'd2) ? rcode(kmin, kmax) : c);
            wait_inputs();
            n_visit_cmd++;
            if (ports.n_fire != fires0) n_fire_first++;
            else n_cmd_first++;
        end
        ports.gap_pct = gap;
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
        for (int unsigned i = 0; i < n; i++) begin
            int unsigned q;
            q = pick_qp();
            case (rng.range(
                0, 9
            ))
                0, 1, 2, 3: ports.arm(q, rng.percent(3) ? 5'd0 : tcode(kmin, kmax));
                4, 5: ports.cmd(q, 2'd0, tcode(kmin, kmax));
                6: ports.cmd(q, 2'd1, 5'd0);
                7: ports.cmd(q, 2'd2, rcode(kmin, kmax));
                8: push_pair(q, tcode(kmin, kmax), 2'(rng.range(0, 2)), tcode(kmin, kmax));
                default: repeat (rng.range(1, 4 * tick)) @(posedge clk_vif.clk);
            endcase
            if (ports.arm_q.size() > 4 || ports.cmd_q.size() > 4) wait_inputs();
        end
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
            "rearm": begin
                phase_rearm(iters / 4 + 1, 6, 3, 6);
                phase_rearm(iters / 4 + 1, 4, 1, 3);
            end
            "disarm": phase_disarm(iters, 2, 5);
            "rnr": phase_rnr(iters, 2, 5);
            "slot": begin
                // run at a long tick (+tick): every arm of a phase within one tick; at a short
                // one: more entries in a slot than a tick walks
                phase_slot((nq > 128) ? 128 : nq, 2, 30);
                phase_slot((nq > 128) ? 128 : nq, 3, 100);
                phase_slot((nq > 128) ? 128 : nq, 1, 50);
            end
            "long": begin
                phase_basic(iters / 4 + 1, ls, ls + 1);
                phase_rearm(4, 2, ls, ls + 1);
                phase_rnr(iters / 4 + 1, ls - 1, ls + 1);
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
                    phase_rearm(4, 2, 2, 4);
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
            default: begin
                phase_random(iters * 20, 1, 6);
                phase_random(iters * 2, ls - 1, ls + 1);
            end
        endcase
    endtask

    virtual function void final_check();
        model.end_cycle(1'b0, 1'b0);
        omr_log::info("TEST", $sformatf(
                      {
                          "%0d arms, %0d commands, %0d fires; fire stalled %0d cycles ",
                          "(longest %0d); arm held %0d (longest %0d), command held %0d ",
                          "(longest %0d); both presented %0d cycles; events %0d %0d %0d %0d; ",
                          "%0d commands in a fire window (%0d after the fire, %0d before)"
                      },
                      ports.n_arm,
                      ports.n_cmd,
                      ports.n_fire,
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
                      n_visit_cmd,
                      n_fire_first,
                      n_cmd_first
                      ));
        if (!model.idle()) begin
            omr_log::error("TMR_END", $sformatf("%0d QPs still armed at the end", model.n_active()
                           ));
        end
        if (ports.n_fire == 0) omr_log::error("TMR_NOT_REACHED", "no fire at all");
        if (ports.evt_count[0] != model.n_fire_to || ports.evt_count[1] != model.n_fire_rnr) begin
            omr_log::error("TMR_EVT", $sformatf(
                           "events 0/1 counted %0d/%0d, fires taken %0d timeout, %0d RNR",
                           ports.evt_count[0],
                           ports.evt_count[1],
                           model.n_fire_to,
                           model.n_fire_rnr
                           ));
        end
        case (mode)
            "same": begin
                if (ports.n_both_valid == 0 || n_fire_first == 0 || n_cmd_first == 0) begin
                    omr_log::error("TMR_NOT_REACHED", $sformatf(
                                   {
                                       "%0d cycles with arm and command presented; commands ",
                                       "in a fire window: %0d after the fire, %0d before"
                                   },
                                   ports.n_both_valid,
                                   n_fire_first,
                                   n_cmd_first
                                   ));
                end
            end
            "long": begin
                if (model.n_long == 0) begin
                    omr_log::error("TMR_NOT_REACHED", "no fire of a timeout of a wheel round");
                end
            end
            "bp": begin
                if (ports.max_stall_run <= fire_depth + 8 || ports.evt_count[3] == 0) begin
                    omr_log::error("TMR_NOT_REACHED", $sformatf(
                                   "longest fire stall %0d cycles, walk held %0d cycles",
                                   ports.max_stall_run,
                                   ports.evt_count[3]
                                   ));
                end
            end
            "rnr": begin
                if (model.n_fire_rnr == 0) omr_log::error("TMR_NOT_REACHED", "no RNR fire");
            end
            "rearm": begin
                if (model.n_rearm == 0 || model.n_fire_to == 0) begin
                    omr_log::error("TMR_NOT_REACHED", "no re-arm or no fire");
                end
            end
            default: ;
        endcase
    endfunction
endclass
