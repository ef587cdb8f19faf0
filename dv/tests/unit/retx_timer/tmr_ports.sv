// tmr_ports: drives the timer wheel's tmr_arm and tmr_cmd streams and the tmr_fire ready, and
// samples the handshakes. Arms and link commands come from arm_q and cmd_q, one at a time each,
// valid held (fields stable) until accepted, with random idle cycles (gap_pct); an entry with
// `pair` set waits for the head of the other queue, so that both are presented from the same
// cycle (an arm and a command for one QP in one cycle). Fire ready: high with probability
// fire_pct, or low for the whole cycle range [hold_from, hold_to). Plays the ACK handling's part
// of a timer check: a check taken is answered, with probability relink_pct, by a link command
// for the same QP (exponent relink_kmin..relink_kmax). Hands every accepted input and check to
// the model in the cycle it is taken, and checks: the check stream's protocol (qpn stable while
// valid is held, valid not dropped before ready); the tick position now (one step per tick of
// cfg_tick cycles, a lost tick skipped, no step while the tick is 0); at most one of arm and
// command accepted per cycle (one operation enters the wheel per cycle); both readies low until
// init_done; an arm or a command never held more than max_held cycles in a row (the readies
// are grants of the issue arbiter and wait for no QP's state and not for the fire FIFO);
// counts the events (evt bits 0 to 3). QP notices come from ntc_q, one at a time, valid held
// until the wheel's ready; each taken notice goes to the model in its cycle, before the arms
// and commands of that cycle; a notice held longer than ntc_max_held cycles is an error.
class tmr_ports extends omr_component;
    typedef struct {
        int unsigned qpn;
        bit [4:0] val;  // arm: timeout code; link command: exponent k
        bit pair;
    } item_t;

    virtual tb_tmr_if vif;
    tmr_model model;
    longint unsigned cycle;
    item_t arm_q[$];
    item_t cmd_q[$];
    int unsigned gap_pct;
    int unsigned fire_pct;
    longint unsigned hold_from;
    longint unsigned hold_to;
    // Counts
    int unsigned n_arm;
    int unsigned n_cmd;
    int unsigned n_fire;
    longint unsigned n_stall;  // cycles with a fire presented and ready low
    longint unsigned max_stall_run;
    int unsigned n_arm_held;  // cycles with an arm presented and ready low
    int unsigned n_cmd_held;
    longint unsigned last_fire_cycle;
    int unsigned max_held;
    int unsigned arm_run;
    int unsigned cmd_run;
    int unsigned max_arm_run;
    int unsigned max_cmd_run;
    int unsigned evt_count[4];
    int unsigned relink_pct;
    int unsigned relink_kmin;
    int unsigned relink_kmax;
    int unsigned n_relink;
    // Tick position check
    longint unsigned now_steps;
    protected bit now_seen;
    protected longint unsigned now_prev;
    protected longint unsigned now_last_step;
    protected bit now_lost;  // a tick lost since the last step
    protected longint unsigned tick_set_cycle;  // last cycle the tick setting changed
    protected bit [15:0] tick_prev;
    int unsigned n_both_valid;  // cycles with an arm and a command presented together
    // QP notices: qpn, state
    typedef struct {
        int unsigned qpn;
        bit [2:0] st;
    } ntc_t;
    ntc_t ntc_q[$];
    int unsigned n_ntc;
    int unsigned n_ntc_held;  // cycles with a notice presented and ready low
    int unsigned ntc_run;
    int unsigned max_ntc_run;
    int unsigned ntc_max_held;
    protected bit ntc_on;
    protected ntc_t ntc_cur;
    protected bit arm_on;
    protected bit cmd_on;
    protected item_t arm_cur;
    protected item_t cmd_cur;
    protected bit fv_prev;
    protected bit fr_prev;
    protected int unsigned fq_prev;
    protected longint unsigned stall_run;

    function new(string name, virtual tb_tmr_if vif, tmr_model model);
        super.new(name);
        this.vif        = vif;
        this.model      = model;
        gap_pct         = 20;
        fire_pct        = 100;
        hold_from       = 0;
        hold_to         = 0;
        n_arm           = 0;
        n_cmd           = 0;
        n_fire          = 0;
        n_stall         = 0;
        max_stall_run   = 0;
        n_arm_held      = 0;
        n_cmd_held      = 0;
        last_fire_cycle = 0;
        max_held        = 12;
        arm_run         = 0;
        cmd_run         = 0;
        max_arm_run     = 0;
        max_cmd_run     = 0;
        n_both_valid    = 0;
        relink_pct      = 0;
        relink_kmin     = 1;
        relink_kmax     = 4;
        n_relink        = 0;
        now_steps       = 0;
        now_seen        = 1'b0;
        now_lost        = 1'b0;
        tick_set_cycle  = 0;
        tick_prev       = 16'd0;
        foreach (evt_count[i]) evt_count[i] = 0;
        arm_on       = 1'b0;
        cmd_on       = 1'b0;
        fv_prev      = 1'b0;
        fr_prev      = 1'b0;
        stall_run    = 0;
        cycle        = 0;
        n_ntc        = 0;
        n_ntc_held   = 0;
        ntc_run      = 0;
        max_ntc_run  = 0;
        ntc_max_held = 100000;
        ntc_on       = 1'b0;
    endfunction

    function bit idle();
        return arm_q.size() == 0 && cmd_q.size() == 0 && !arm_on && !cmd_on && ntc_idle();
    endfunction

    function bit ntc_idle();
        return ntc_q.size() == 0 && !ntc_on;
    endfunction

    function void notice(int unsigned q, bit [2:0] st);
        ntc_t n;
        n.qpn = q;
        n.st  = st;
        ntc_q.push_back(n);
    endfunction

    function void arm(int unsigned q, bit [4:0] code, bit pair = 1'b0);
        item_t it;
        it.qpn  = q;
        it.val  = code;
        it.pair = pair;
        arm_q.push_back(it);
    endfunction

    function void cmd(int unsigned q, bit [4:0] k, bit pair = 1'b0);
        item_t it;
        it.qpn  = q;
        it.val  = k;
        it.pair = pair;
        cmd_q.push_back(it);
    endfunction

    function void sample ();
        bit arm_t;
        bit cmd_t;
        if (vif.rst) begin
            arm_on  = 1'b0;
            cmd_on  = 1'b0;
            ntc_on  = 1'b0;
            fv_prev = 1'b0;
            return;
        end
        if (!vif.init_done && (vif.arm_ready || vif.cmd_ready)) begin
            omr_log::error("TMR_INIT", "arm or command ready high before init_done");
        end
        for (int b = 0; b < 4; b++) if (vif.evt[b]) evt_count[b]++;
        arm_t = arm_on && vif.arm_ready;
        cmd_t = cmd_on && vif.cmd_ready;
        if (arm_on && cmd_on) n_both_valid++;
        if (arm_t && cmd_t) begin
            omr_log::error(
                "TMR_ONE_OP", $sformatf(
                "arm (QP %0d) and command (QP %0d) accepted in one cycle", arm_cur.qpn, cmd_cur.qpn
                ));
        end
        arm_run = (arm_on && !vif.arm_ready && vif.init_done) ? arm_run + 1 : 0;
        cmd_run = (cmd_on && !vif.cmd_ready && vif.init_done) ? cmd_run + 1 : 0;
        if (arm_run > max_arm_run) max_arm_run = arm_run;
        if (cmd_run > max_cmd_run) max_cmd_run = cmd_run;
        if (arm_run == max_held + 1 || cmd_run == max_held + 1) begin
            omr_log::error("TMR_INPUT_HELD", $sformatf(
                           "%s held %0d cycles (fire stalled %0d cycles in a row)",
                           (arm_run > max_held) ? "arm" : "command",
                           max_held + 1,
                           stall_run
                           ));
        end
        if (arm_on && !vif.arm_ready) n_arm_held++;
        if (cmd_on && !vif.cmd_ready) n_cmd_held++;
        model.cycle = longint'(cycle);
        ntc_run     = (ntc_on && !vif.qpcfg_ready && vif.init_done) ? ntc_run + 1 : 0;
        if (ntc_run > max_ntc_run) max_ntc_run = ntc_run;
        if (ntc_on && !vif.qpcfg_ready) n_ntc_held++;
        if (ntc_run == ntc_max_held + 1) begin
            omr_log::error("TMR_NOTICE_HELD", $sformatf(
                           "QP notice of QP %0d held %0d cycles", ntc_cur.qpn, ntc_run));
        end
        if (ntc_on && vif.qpcfg_ready) begin
            model.notice(ntc_cur.qpn, ntc_cur.st);
            n_ntc++;
            ntc_on = 1'b0;
        end
        if (arm_t) model.input_link(arm_cur.qpn, 1'b1, arm_cur.val);
        if (cmd_t) model.input_link(cmd_cur.qpn, 1'b0, cmd_cur.val);
        if (arm_t) begin
            n_arm++;
            arm_on = 1'b0;
        end
        if (cmd_t) begin
            n_cmd++;
            cmd_on = 1'b0;
        end
        // fire stream protocol
        if (fv_prev && !fr_prev) begin
            if (!vif.fire_valid) begin
                omr_log::error("TMR_FIRE_PROTO", $sformatf(
                               "fire valid dropped before ready (QP %0d)", fq_prev));
            end else if (int'(vif.fire_qpn) != fq_prev) begin
                omr_log::error("TMR_FIRE_PROTO", $sformatf(
                               "check changed while held: QP %0d -> QP %0d", fq_prev, vif.fire_qpn
                               ));
            end
        end
        if (vif.fire_valid && vif.fire_ready) begin
            n_fire++;
            last_fire_cycle = cycle;
            model.fire(int'(vif.fire_qpn));
            if (relink_pct != 0 && rng.percent(relink_pct)) begin
                cmd(int'(vif.fire_qpn), 5'(rng.range(relink_kmin, relink_kmax)));
                n_relink++;
            end
        end
        check_now();
        if (vif.fire_valid && !vif.fire_ready) begin
            n_stall++;
            stall_run++;
            if (stall_run > max_stall_run) max_stall_run = stall_run;
        end else begin
            stall_run = 0;
        end
        model.end_cycle(vif.fire_valid && !vif.fire_ready, vif.evt[2], vif.evt[1]);
        fv_prev = vif.fire_valid;
        fr_prev = vif.fire_ready;
        fq_prev = int'(vif.fire_qpn);
    endfunction

    // The tick position steps by one at every tick; a tick lasts cfg_tick cycles (Retransmit
    // timer wheel, "Shortest tick" and the tick rule); a lost tick (evt bit 2, registered) is
    // not counted; no step while the tick is 0. The first step after a setting change may come
    // at any time (the tick running ends by the old or the new count).
    protected function void check_now();
        longint unsigned n;
        n = longint'(vif.now);
        if (vif.cfg_tick != tick_prev) begin
            tick_set_cycle = cycle;
            tick_prev      = vif.cfg_tick;
        end
        if (vif.evt[2]) now_lost = 1'b1;
        if (!vif.init_done) return;
        if (!now_seen) begin
            // the first step after this is not timed (the tick running started before)
            now_seen       = 1'b1;
            now_prev       = n;
            now_last_step  = cycle;
            tick_set_cycle = cycle;
            return;
        end
        if (n != now_prev) begin
            now_steps++;
            if (n != now_prev + 1) begin
                omr_log::error("TMR_NOW", $sformatf(
                               "tick position %0d -> %0d at cycle %0d", now_prev, n, cycle));
            end else if (vif.cfg_tick == 16'd0 && cycle > tick_set_cycle + 2) begin
                omr_log::error("TMR_NOW", $sformatf(
                               "tick position stepped at cycle %0d with the tick 0", cycle));
            end else if (!now_lost && now_last_step > tick_set_cycle + 1 &&
                         cycle - now_last_step != longint'(vif.cfg_tick)) begin
                omr_log::error("TMR_NOW", $sformatf(
                               "tick position stepped %0d cycles after the last, tick %0d",
                               cycle - now_last_step,
                               vif.cfg_tick
                               ));
            end
            now_prev      = n;
            now_last_step = cycle;
            now_lost      = 1'b0;
        end
    endfunction

    function void drive();
        bit go;
        bit pair_ok;
        go      = !rng.percent(gap_pct);
        // a paired entry waits until both queues' heads can be presented together
        pair_ok = !arm_on && !cmd_on && arm_q.size() != 0 && cmd_q.size() != 0;
        if (!arm_on && arm_q.size() != 0 && go) begin
            if (!arm_q[0].pair || pair_ok) begin
                arm_cur = arm_q.pop_front();
                arm_on  = 1'b1;
                if (arm_cur.pair) begin
                    cmd_cur = cmd_q.pop_front();
                    cmd_on  = 1'b1;
                end
            end
        end
        if (!cmd_on && cmd_q.size() != 0 && go && !cmd_q[0].pair) begin
            cmd_cur = cmd_q.pop_front();
            cmd_on  = 1'b1;
        end
        vif.arm_valid <= !vif.rst && arm_on;
        vif.arm_qpn   <= 16'(arm_cur.qpn);
        vif.arm_code  <= arm_cur.val;
        vif.cmd_valid <= !vif.rst && cmd_on;
        vif.cmd_qpn   <= 16'(cmd_cur.qpn);
        vif.cmd_k     <= cmd_cur.val;
        if (!ntc_on && ntc_q.size() != 0 && go) begin
            ntc_cur = ntc_q.pop_front();
            ntc_on  = 1'b1;
        end
        vif.qpcfg_valid <= !vif.rst && ntc_on;
        vif.qpcfg_qpn   <= 16'(ntc_cur.qpn);
        vif.qpcfg_state <= ntc_cur.st;
        if (cycle + 1 >= hold_from && cycle + 1 < hold_to) vif.fire_ready <= 1'b0;
        else vif.fire_ready <= rng.percent(fire_pct);
    endfunction
endclass
