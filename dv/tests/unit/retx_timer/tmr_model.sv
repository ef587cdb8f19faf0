// tmr_model: reference model and scoreboard of the retransmit timer wheel, written from its
// specification (Retransmit timer wheel: codes, entries, when it fires, an ACK in the cycle its
// timer fires), never from the RTL.
//
// Each QP's entry is IDLE, ARMED, TOUCHED or DISARMED, with kind and exponent k, and changes on
// the accepted arms and commands as the entry table of the specification says, and on the visit
// of its slot (DISARMED: IDLE; TOUCHED: ARMED, linked again from the visit; ARMED: fires, IDLE).
// The bench cannot see a visit, only its fire, so the model keeps for each QP the set of entry
// states the specification allows (hypotheses), each with the cycle window of its next
// effective visit:
//   linked at cycle t with T = 2^k ticks of P cycles: the fire window is t + T*P .. t + (T+1)*P
//   + LAT for k < log2(SLOTS), t + T*P .. t + (2T + SLOTS)*P + LAT for longer timeouts;
//   a TOUCHED or DISARMED entry takes effect at the visit of its slot: inside the old window of
//   a short link, within one round (SLOTS + 1 ticks) of the command for a long one.
// The end of every window is widened by the lateness the specification allows: one cycle per
// cycle the fire stream was stalled or the tick was 0, P per lost tick (evt bit 2), and a walk
// allowance of 2 cycles per armed QP plus a constant. Never early: no fire before t + T*P.
// A command accepted while a visit may have taken place splits the QP's set (visited or not).
// A fire must match a hypothesis (an ARMED entry of its kind inside its window, or a fire
// decided at a visit before a command); a hypothesis whose window ended without its fire is
// dropped; no hypothesis left is a lost fire, a fire that matches none is early, late or
// doubled. One operation per cycle enters the wheel: an arm and a command accepted in one
// cycle are an error.
class tmr_model extends omr_component;
    typedef enum int {
        E_IDLE,
        E_ARMED,
        E_TOUCHED,
        E_DISARMED
    } est_e;
    typedef struct {
        est_e st;
        bit kind;
        int unsigned k;
        longint vlo;  // window of the next effective visit (ARMED: its fire at the port)
        longint vhi;
        longint a0;  // lateness count when vhi was set
        bit pend;  // a fire decided at a visit before a command, not yet seen
        bit pend_kind;
        longint pend_lo;
        longint pend_hi;
        longint pend_a0;
        longint t_adv;  // cycle of the advance that set this window (for messages)
    } hyp_t;

    int unsigned num_qp;
    int unsigned slots;
    int unsigned log_slots;
    longint cycle;
    longint tick_cycles;  // P: 0 while the wheel is stopped
    longint lat;  // command or tick to the fire at the port
    longint walk_slack;
    longint lag_slack;  // a tick too short for the wheel to keep up: up to 256 ticks behind
    protected hyp_t hyps[int unsigned][$];  // QPs not known to be IDLE only
    // Lateness the specification allows
    longint late_cnt;
    longint dist_until;
    int unsigned max_active;
    // Statistics
    int unsigned n_arm;
    int unsigned n_arm_nop;
    int unsigned n_rearm;
    int unsigned n_disarm;
    int unsigned n_rnr;
    int unsigned n_fire_to;
    int unsigned n_fire_rnr;
    int unsigned n_fire_split;  // fires matched only by a visit before a command
    int unsigned n_splits;
    int unsigned n_long;  // fires of timeouts of one wheel round or more
    int unsigned max_hyps;
    int unsigned n_lost;
    real min_pos;
    real max_pos;

    function new(string name, int unsigned num_qp, int unsigned slots);
        super.new(name);
        this.num_qp  = num_qp;
        this.slots   = slots;
        log_slots    = $clog2(slots);
        tick_cycles  = 8;
        lat          = 16;
        walk_slack   = 16;
        lag_slack    = 0;
        late_cnt     = 0;
        dist_until   = 0;
        max_active   = 0;
        cycle        = 0;
        n_arm        = 0;
        n_arm_nop    = 0;
        n_rearm      = 0;
        n_disarm     = 0;
        n_rnr        = 0;
        n_fire_to    = 0;
        n_fire_rnr   = 0;
        n_fire_split = 0;
        n_splits     = 0;
        n_long       = 0;
        max_hyps     = 0;
        n_lost       = 0;
        min_pos      = 1.0e9;
        max_pos      = 0.0;
    endfunction

    // ----- Specification figures -----
    // Exponent of a timeout code (0: no timer) and of an RNR timer code
    static function int unsigned timeout_k(bit [4:0] code);
        return int'(code) - 1;
    endfunction

    static function int unsigned rnr_k(bit [4:0] code);
        return 2 + int'(code >> 2);
    endfunction

    function longint ticks_of(int unsigned k);
        return longint'(1) << k;
    endfunction

    function bit is_long(int unsigned k);
        return k >= log_slots;
    endfunction

    function bit idle();
        return hyps.size() == 0;
    endfunction

    function int unsigned n_active();
        return hyps.size();
    endfunction

    // Allowed lateness of a window end set when the count was a0
    // (a stall or a lost tick leaves up to 255 ticks counted, visited back to back: the wheel
    // catches up at a rate the specification does not give; two rounds of 256 ticks allowed)
    protected function longint allow(longint a0);
        return (late_cnt - a0) + ((late_cnt != a0) ? 512 * tick_cycles : 0) +
            2 * longint'(max_active) + walk_slack + lag_slack;
    endfunction

    protected function string hstr(hyp_t h);
        return $sformatf(
            "%s kind %0d k %0d window %0d..%0d (+%0d)%s",
            h.st.name(),
            h.kind,
            h.k,
            h.vlo,
            h.vhi,
            allow(
                h.a0
            ),
            h.pend ? $sformatf(
                ", fire %0d due %0d..%0d", h.pend_kind, h.pend_lo, h.pend_hi + allow(h.pend_a0)
            ) : ""
        );
    endfunction

    function string describe(int unsigned q);
        string s;
        if (!hyps.exists(q)) return "IDLE";
        s = "";
        foreach (hyps[q][i]) s = {s, (i == 0) ? "" : " | ", hstr(hyps[q][i])};
        return s;
    endfunction

    // The states of the first n QPs not idle
    function string dump(int unsigned n);
        string s;
        s = "";
        foreach (hyps[q]) begin
            if (n == 0) break;
            n--;
            s = {s, $sformatf("[QP %0d: %s] ", q, describe(q))};
        end
        return s;
    endfunction

    // ----- Entry rules -----
    // Link at cycle c: ARMED, with the fire window of the specification
    protected function void link(ref hyp_t h, input longint c, bit kind, int unsigned k);
        longint t;
        t       = ticks_of(k) * tick_cycles;
        h.st    = E_ARMED;
        h.kind  = kind;
        h.k     = k;
        h.t_adv = c;
        h.vlo   = c + t;
        h.vhi   = c + (is_long(k) ? 2 * t + longint'(slots) * tick_cycles : t + tick_cycles) + lat;
        h.a0    = late_cnt;
    endfunction

    // A linked entry changed by a command at cycle c: the visit that applies the change
    protected function void touch(ref hyp_t h, input longint c, est_e st, bit kind, int unsigned k);
        if (h.st == E_ARMED && is_long(h.k)) begin
            h.vlo = c;
            h.vhi = c + (longint'(slots) + 1) * tick_cycles + lat;
            h.a0  = late_cnt;
        end else if (h.vlo < c) begin
            h.vlo = c;
        end
        h.st    = st;
        h.kind  = kind;
        h.k     = k;
        h.t_adv = c;
    endfunction

    // The visit of h's slot, at a cycle no later than vmax (a0 of vmax: late_cnt now)
    protected function void visit(ref hyp_t h, input longint vmax);
        case (h.st)
            E_ARMED: begin
                h.st        = E_IDLE;
                h.pend      = 1'b1;
                h.pend_kind = h.kind;
                h.pend_lo   = h.vlo;
                h.pend_hi   = vmax + lat;
                h.pend_a0   = late_cnt;
            end
            E_TOUCHED: begin
                longint lo;
                lo = h.vlo;
                link(h, vmax, h.kind, h.k);
                h.vlo = lo + ticks_of(h.k) * tick_cycles;
            end
            E_DISARMED: h.st = E_IDLE;
            default: ;
        endcase
    endfunction

    // The visits that must have taken place by now (window end passed)
    protected function void settle(ref hyp_t h);
        while ((h.st == E_TOUCHED || h.st == E_DISARMED) &&
               cycle > h.vhi + allow(h.a0)) begin visit(h, h.vhi + allow(h.a0));
            end
    endfunction

    // The entry states h may be in now: h itself and, when the visit of its slot may have
    // taken place already, the state after that visit
    protected function void expand(hyp_t h, ref hyp_t out[$]);
        settle(h);
        if ((h.st == E_TOUCHED || h.st == E_DISARMED) && h.vlo - lat <= cycle) begin
            hyp_t v;
            v = h;
            visit(v, cycle);
            out.push_back(v);
        end
        if (h.st == E_IDLE || h.st == E_ARMED || cycle <= h.vhi + allow(h.a0)) out.push_back(h);
    endfunction

    // op: 0 arm, 1 re-arm, 2 disarm, 3 RNR wait
    protected function void apply(ref hyp_t h, input longint c, int unsigned op, bit [4:0] code);
        bit          kind;
        int unsigned k;
        bit          dis;
        kind = op == 3;
        k    = (op == 3) ? rnr_k(code) : timeout_k(code);
        dis  = op == 2 || (op == 1 && code == 5'd0);
        if (op == 0) begin
            if (code == 5'd0) return;
            case (h.st)
                E_IDLE:     link(h, c, 1'b0, k);
                E_DISARMED: touch(h, c, E_TOUCHED, 1'b0, k);
                default:    ;
            endcase
        end else if (dis) begin
            if (h.st == E_ARMED || h.st == E_TOUCHED) touch(h, c, E_DISARMED, h.kind, h.k);
        end else begin
            if (h.st == E_IDLE) link(h, c, kind, k);
            else touch(h, c, E_TOUCHED, kind, k);
        end
    endfunction

    // Two states that differ only in their windows: merged into one with the union of the
    // windows (the model stays sound, a little looser)
    protected function bit same(hyp_t a, hyp_t b);
        return a.st == b.st && a.kind == b.kind && a.k == b.k && a.pend == b.pend &&
            (!a.pend || a.pend_kind == b.pend_kind);
    endfunction

    protected function void merge(ref hyp_t a, input hyp_t b);
        if (b.vlo < a.vlo) a.vlo = b.vlo;
        if (b.vhi + allow(b.a0) > a.vhi + allow(a.a0)) begin
            a.vhi = b.vhi;
            a.a0  = b.a0;
        end
        if (b.t_adv < a.t_adv) a.t_adv = b.t_adv;
        if (a.pend) begin
            if (b.pend_lo < a.pend_lo) a.pend_lo = b.pend_lo;
            if (b.pend_hi + allow(b.pend_a0) > a.pend_hi + allow(a.pend_a0)) begin
                a.pend_hi = b.pend_hi;
                a.pend_a0 = b.pend_a0;
            end
        end
    endfunction

    protected function void store(int unsigned q, hyp_t hs[$]);
        hyp_t out[$];
        foreach (hs[i]) begin
            bit dup;
            if (hs[i].st == E_IDLE) begin
                hs[i].kind = 1'b0;
                hs[i].k    = 0;
                hs[i].vlo  = 0;
                hs[i].vhi  = 0;
                hs[i].a0   = 0;
            end
            dup = 1'b0;
            foreach (out[j]) begin
                if (!dup && same(hs[i], out[j])) begin
                    merge(out[j], hs[i]);
                    dup = 1'b1;
                end
            end
            if (!dup) out.push_back(hs[i]);
        end
        // only IDLE without a fire due: the QP is known to be IDLE
        if (out.size() == 1 && out[0].st == E_IDLE && !out[0].pend) begin
            if (hyps.exists(q)) hyps.delete(q);
            return;
        end
        if (out.size() > 48) begin
            omr_log::error("TMR_MODEL", $sformatf("QP %0d: %0d entry states possible", q, out.size()
                           ));
            out = out[0:47];
        end
        if (out.size() > max_hyps) max_hyps = out.size();
        hyps[q] = out;
        if (hyps.size() > max_active) max_active = hyps.size();
    endfunction

    protected function hyp_t idle_hyp();
        hyp_t h;
        h.st        = E_IDLE;
        h.kind      = 1'b0;
        h.k         = 0;
        h.vlo       = 0;
        h.vhi       = 0;
        h.a0        = 0;
        h.pend      = 1'b0;
        h.pend_kind = 1'b0;
        h.pend_lo   = 0;
        h.pend_hi   = 0;
        h.pend_a0   = 0;
        h.t_adv     = 0;
        return h;
    endfunction

    // An arm (op 0) or a command (op 1 re-arm, 2 disarm, 3 RNR wait) accepted in this cycle
    function void input_op(int unsigned q, int unsigned op, bit [4:0] code);
        hyp_t cur[$];
        hyp_t nxt[$];
        case (op)
            0:
            if (code == 5'd0) n_arm_nop++;
            else n_arm++;
            1:
            if (code == 5'd0) n_disarm++;
            else n_rearm++;
            2: n_disarm++;
            default: n_rnr++;
        endcase
        if (q >= num_qp) begin
            omr_log::error("TMR_STIM", $sformatf("QPN %0d of %0d driven", q, num_qp));
            return;
        end
        omr_log::debug("TMR", $sformatf(
                       "%0d op %0d qp %0d code %0d: %s", cycle, op, q, code, describe(q)));
        if (hyps.exists(q)) cur = hyps[q];
        else cur.push_back(idle_hyp());
        foreach (cur[i]) begin
            hyp_t ex0[$];
            hyp_t ex [$];
            hyp_t h;
            h = cur[i];
            // the states h may be in now (a TOUCHED entry's visit may have taken place)
            expand(h, ex0);
            // an ARMED entry's firing visit may already have taken place (its walk step in S0
            // before this operation): its fire is then on its way
            foreach (ex0[j]) begin
                if (ex0[j].st == E_ARMED && !ex0[j].pend && ex0[j].vlo - lat <= cycle) begin
                    hyp_t v;
                    v = ex0[j];
                    visit(v, cycle);
                    ex.push_back(v);
                    n_splits++;
                end
                ex.push_back(ex0[j]);
            end
            foreach (ex[j]) begin
                hyp_t x;
                x = ex[j];
                apply(x, cycle, op, code);
                nxt.push_back(x);
            end
        end
        store(q, nxt);
    endfunction

    // A fire taken in this cycle
    function void fire(int unsigned q, bit kind);
        hyp_t cur      [$];
        hyp_t nxt      [$];
        bit   early;
        bit   late;
        bit   by_split;
        if (kind) n_fire_rnr++;
        else n_fire_to++;
        if (q >= num_qp) begin
            omr_log::error("TMR_FIRE_QPN", $sformatf("fire for QPN %0d of %0d", q, num_qp));
            return;
        end
        omr_log::debug("TMR", $sformatf("%0d fire qp %0d kind %0d: %s", cycle, q, kind, describe(q)
                       ));
        if (hyps.exists(q)) begin
            foreach (hyps[q][i]) expand(hyps[q][i], cur);
        end
        early    = 1'b0;
        late     = 1'b0;
        by_split = 1'b1;
        foreach (cur[i]) begin
            hyp_t h;
            h = cur[i];
            if (h.pend && h.pend_kind == kind) begin
                if (cycle < h.pend_lo) early = 1'b1;
                else if (cycle > h.pend_hi + allow(h.pend_a0)) late = 1'b1;
                else begin
                    hyp_t x;
                    x      = h;
                    x.pend = 1'b0;
                    nxt.push_back(x);
                end
            end
            if (h.st == E_ARMED && h.kind == kind) begin
                if (cycle < h.vlo) early = 1'b1;
                else if (cycle > h.vhi + allow(h.a0)) late = 1'b1;
                else begin
                    hyp_t x;
                    real  pos;
                    x    = h;
                    x.st = E_IDLE;
                    nxt.push_back(x);
                    by_split = 1'b0;
                    if (tick_cycles != 0) begin
                        // from the advance the window counts from (vlo - T)
                        pos = real'(cycle - (h.vlo - ticks_of(h.k) * tick_cycles)) /
                            real'(ticks_of(h.k) * tick_cycles);
                        if (pos < min_pos) min_pos = pos;
                        if (pos > max_pos) max_pos = pos;
                    end
                    if (is_long(h.k)) n_long++;
                end
            end
        end
        if (nxt.size() == 0) begin
            string what;
            if (early) what = "TMR_FIRE_EARLY";
            else if (late) what = "TMR_FIRE_LATE";
            else what = "TMR_FIRE_STATE";
            omr_log::error(
                what, $sformatf(
                "QP %0d fired kind %0d at cycle %0d; allowed: %s", q, kind, cycle, describe(q)));
            if (hyps.exists(q)) hyps.delete(q);
            return;
        end
        if (by_split) n_fire_split++;
        store(q, nxt);
    endfunction

    // Once per cycle, after the inputs and the fire: lateness counts, windows that ended
    function void end_cycle(bit stalled, bit tick_lost);
        int unsigned qs[$];
        // while the wheel may still catch up after a stall or a lost tick, every cycle counts
        // as lateness too, so windows set then get the catch-up allowance (allow)
        if (stalled || tick_lost) dist_until = cycle + 512 * tick_cycles;
        if (stalled || cycle < dist_until) late_cnt++;
        if (tick_cycles == 0) late_cnt++;
        if (tick_lost) late_cnt += (tick_cycles == 0) ? 1 : tick_cycles;
        if (cycle % 16 != 0) return;
        foreach (hyps[q]) qs.push_back(q);
        foreach (qs[n]) begin
            int unsigned q;
            hyp_t        cur [$];
            hyp_t        nxt [$];
            hyp_t        gone[$];
            q   = qs[n];
            cur = hyps[q];
            foreach (cur[i]) begin
                hyp_t h;
                bit   keep;
                h    = cur[i];
                keep = 1'b1;
                settle(h);
                if (h.pend && cycle > h.pend_hi + allow(h.pend_a0)) keep = 1'b0;
                if (h.st == E_ARMED && cycle > h.vhi + allow(h.a0)) keep = 1'b0;
                if (keep) nxt.push_back(h);
                else gone.push_back(h);
            end
            if (nxt.size() == 0) begin
                n_lost++;
                omr_log::error("TMR_FIRE_LOST", $sformatf(
                               "QP %0d: no fire by cycle %0d; expected: %s",
                               q,
                               cycle,
                               (gone.size() != 0) ? hstr(
                                   gone[0]
                               ) : "?"
                               ));
                hyps.delete(q);
            end else begin
                store(q, nxt);
            end
        end
    endfunction

    // Cycles until every QP's windows have ended (for the drain at the end of a phase)
    function longint max_wait();
        longint m;
        m = 0;
        foreach (hyps[q]) begin
            foreach (hyps[q][i]) begin
                longint e;
                e = hyps[q][i].vhi + allow(hyps[q][i].a0);
                if (hyps[q][i].pend && hyps[q][i].pend_hi + allow(hyps[q][i].pend_a0) > e)
                    e = hyps[q][i].pend_hi + allow(hyps[q][i].pend_a0);
                if (e - cycle > m) m = e - cycle;
            end
        end
        return m;
    endfunction

    // Start of a phase: the walk allowance follows the QPs armed from now on
    function void new_phase();
        max_active = hyps.size();
    endfunction

    virtual function void report();
        omr_log::info("MODEL", $sformatf(
                      {
                          "arms %0d (%0d with code 0), re-arms %0d, disarms %0d, RNR waits %0d; ",
                          "fires %0d timeout, %0d RNR (%0d only by a visit before a command), ",
                          "%0d long; %0d splits, at most %0d states for one QP; ",
                          "fire position %0.3f..%0.3f T"
                      },
                      n_arm,
                      n_arm_nop,
                      n_rearm,
                      n_disarm,
                      n_rnr,
                      n_fire_to,
                      n_fire_rnr,
                      n_fire_split,
                      n_long,
                      n_splits,
                      max_hyps,
                      min_pos,
                      max_pos
                      ));
        super.report();
    endfunction
endclass
