// tmr_model: reference model and scoreboard of the retransmit timer wheel, written from its
// specification (Retransmit timer wheel: armed bit and links, the longest link, pending ticks,
// pipeline latency, counter events), never from the RTL.
//
// A QP is armed from the link (an arm with a code other than 0, or a link command) that finds
// it not armed until its slot's visit hands it over as a timer check; a link of an armed QP is
// dropped (evt bit 1). A link accepted at cycle t for 2^k ticks of P cycles is linked for
// L = 2^min(k, LINK_K) ticks and its check reaches the port in t + L*P .. t + (L+1)*P + LAT,
// widened at the end by the lateness the specification allows: one cycle per cycle the check
// stream was stalled or the tick was 0, P per lost tick (evt bit 2), a walk allowance of 2
// cycles per armed QP plus a constant, and, for a link made up to a catch-up time after such a
// stall or lost tick, that catch-up time (the pending ticks visited back to back: at most
// min(255, SLOTS/2 - 2) visits of 4 cycles, plus the walk, while ticks keep coming). Never
// early.
// The bench cannot see the walk step that unarms a QP, a few cycles before its check is at the
// port, so a link accepted near its QP's check may find the QP armed or not. Each accepted link
// is therefore resolved by the wheel's drop event (evt bit 1, registered: it pulses DROP_LAT
// cycles after the accept of the link it drops; one link enters per cycle, so the pulse names
// it): a link of a QP with no check outstanding must be taken, a link of a QP whose check is
// not yet near (its window starts more than lat cycles later) must be dropped, either is
// allowed in between; every pulse must belong to a link. Checks of one QP come in link order.
// The counts close exactly: checks taken = evt bit 0 pulses.
// QP notice (Architecture document, "QP notice"; Common cells, omr_qp_notice; the wheel's stale
// table): a notice taken whose state is reset or init (the QP's life ended) ends every link of
// the QP made before it: no check of them may reach the port after the notice (a check
// presented within FIRE_GRACE cycles of it, which the handshake rules let complete, excepted).
// A QP armed at the notice (or with a link in flight then) is stale until its old window has
// ended (its slot's visit frees the entry). An arm or link taken while the QP is stale is not
// lost: it is linked again at that visit for 2^min(k, LINK_K) + 1 slots from the tick
// position, so its check comes no earlier than its own link time after the arm (never early)
// and at most the old window's end plus L + 2 ticks and the pipeline; its drop event may pulse
// or not (either is counted). A notice of a QP not armed changes nothing. A notice of any
// other state (ready-to-send, error, an undefined code) ends nothing: the QP's checks come as
// without it (a QP moved to the error state keeps its timer checks, which the ACK handling
// drops from the context). The stimulus keeps one arm or link per QP while it is stale, and
// none within 4 cycles of the QP's notice.
class tmr_model extends omr_component;
    typedef struct {
        longint lo;
        longint hi;
        longint a0;  // lateness count when the entry was made
        int unsigned k;
        longint t_link;
    } ent_t;
    // An accepted link waiting for its drop event
    typedef struct {
        int unsigned q;
        int unsigned k;
        longint t;
        bit must_take;
        bit must_drop;
        bit ended;  // made before an ending notice of its QP
        bit stale;  // made while its QP was stale
    } pend_t;
    localparam longint DROP_LAT = 2;
    localparam longint FIRE_GRACE = 2;

    int unsigned num_qp;
    int unsigned slots;
    int unsigned link_k;
    longint cycle;
    longint tick_cycles;  // P: 0 while the wheel is stopped
    longint lat;  // link to the check at the port beyond the ticks: visit, walk, FIFO
    longint walk_slack;
    longint lag_slack;  // a tick too short for the wheel to keep up
    protected ent_t ents[int unsigned][$];
    protected pend_t pend[$];
    longint late_cnt;
    longint last_disturb;  // last cycle with a stalled check or a lost tick
    longint catch_up;
    int unsigned max_active;
    // Statistics
    int unsigned n_arm;
    int unsigned n_arm_nop;
    int unsigned n_link;  // link commands
    int unsigned n_new;  // definite new links
    int unsigned n_drop;  // definite drops (armed)
    int unsigned n_near;  // links near a check (either outcome allowed)
    int unsigned n_near_taken;
    int unsigned n_near_drop;
    int unsigned n_fire;
    int unsigned n_clamped;  // checks of links with k above LINK_K
    int unsigned n_lost;
    // QP notice
    longint stale_until[int unsigned];  // stale QPs: the cycle their old window ends
    longint ended_at[int unsigned];  // the last ending notice of each QP
    int unsigned n_notice;
    int unsigned n_keep;  // notices that end nothing (a state not reset or init)
    int unsigned n_keep_armed;  // of those, of armed QPs
    int unsigned n_notice_armed;  // ending notices of armed QPs
    int unsigned n_notice_idle;  // ending notices of QPs not armed
    int unsigned n_ended;  // links ended by a notice
    int unsigned n_stale_link;  // links taken while their QP was stale
    int unsigned n_stale_drop;  // of those, with a drop event
    int unsigned n_grace_fire;  // ended checks taken within FIRE_GRACE of the notice
    // 0: a drop event that names no link is counted, not an error (the notice cases: the
    // specification does not yet say which stale-table steps pulse evt bit 1)
    bit drop_evt_strict;
    int unsigned n_drop_other;
    real min_pos;
    real max_pos;

    function new(string name, int unsigned num_qp, int unsigned slots, int unsigned link_k);
        super.new(name);
        this.num_qp     = num_qp;
        this.slots      = slots;
        this.link_k     = link_k;
        tick_cycles     = 8;
        lat             = 16;
        walk_slack      = 16;
        lag_slack       = 0;
        late_cnt        = 0;
        last_disturb    = -1000000;
        catch_up        = 4 * ((((slots / 2) - 2) < 255 ? ((slots / 2) - 2) : 255) + 2);
        max_active      = 0;
        cycle           = 0;
        n_arm           = 0;
        n_arm_nop       = 0;
        n_link          = 0;
        n_new           = 0;
        n_drop          = 0;
        n_near          = 0;
        n_near_taken    = 0;
        n_near_drop     = 0;
        n_fire          = 0;
        n_clamped       = 0;
        n_lost          = 0;
        n_notice        = 0;
        n_keep          = 0;
        n_keep_armed    = 0;
        n_notice_armed  = 0;
        n_notice_idle   = 0;
        n_ended         = 0;
        n_stale_link    = 0;
        n_stale_drop    = 0;
        n_grace_fire    = 0;
        drop_evt_strict = 1'b1;
        n_drop_other    = 0;
        min_pos         = 1.0e9;
        max_pos         = 0.0;
    endfunction

    // ----- Specification figures -----
    // Exponent of a timeout code (0: no timer)
    static function int unsigned timeout_k(bit [4:0] code);
        return int'(code) - 1;
    endfunction

    // Ticks a link of exponent k is linked for
    function longint link_ticks(int unsigned k);
        return longint'(1) << ((k > link_k) ? link_k : k);
    endfunction

    function int unsigned n_active();
        return ents.num();
    endfunction

    function bit idle();
        return ents.num() == 0 && pend.size() == 0;
    endfunction

    function longint hi_now(ent_t e);
        longint c;
        // the backlog of visits and walk steps shrinks by one visit per 4 cycles less the ticks
        // that keep coming: it takes P / (P - 4) times its own length
        c = catch_up + 2 * longint'(max_active);
        if (tick_cycles > 4) c = c * tick_cycles / (tick_cycles - 4);
        if (last_disturb + c < e.t_link) c = 0;
        return e.hi + (late_cnt - e.a0) + walk_slack + 2 * longint'(max_active) + lag_slack + c;
    endfunction

    function string dump(int unsigned n);
        string       s;
        int unsigned i;
        s = "";
        i = 0;
        foreach (ents[q]) begin
            if (i == n) break;
            s = {
                s,
                $sformatf(
                    " QP %0d: %0d entries, head k %0d linked %0d window %0d..%0d;",
                    q,
                    ents[q].size(),
                    ents[q][0].k,
                    ents[q][0].t_link,
                    ents[q][0].lo,
                    hi_now(
                        ents[q][0]
                    )
                )
            };
            i++;
        end
        return s;
    endfunction

    // ----- Inputs -----
    // An accepted arm (is_arm, code) or link command (k)
    function void input_link(int unsigned q, bit is_arm, bit [4:0] val);
        ent_t        e;
        int unsigned k;
        if (is_arm) begin
            n_arm++;
            if (val == 5'd0) begin
                n_arm_nop++;
                return;
            end
            k = timeout_k(val);
        end else begin
            n_link++;
            k = int'(val);
        end
        begin
            pend_t p;
            bit    unresolved;
            unresolved = 1'b0;
            foreach (pend[i]) if (pend[i].q == q) unresolved = 1'b1;
            p.q = q;
            p.k = k;
            p.t = cycle;
            p.ended = 1'b0;
            p.stale = stale_until.exists(q) && !ents.exists(q) && !unresolved;
            p.must_take = !p.stale && !unresolved && !ents.exists(q);
            p.must_drop = !p.stale && !unresolved && ents.exists(q) &&
                (cycle + lat < ents[q][$].lo);
            if (p.stale) n_stale_link++;
            else if (!p.must_take && !p.must_drop) n_near++;
            pend.push_back(p);
        end
        omr_log::debug("TMR", $sformatf(
                       "cycle %0d: %s QP %0d k %0d", cycle, is_arm ? "arm" : "link", q, k));
    endfunction

    // The drop event of the link accepted DROP_LAT cycles ago (evt bit 1 now)
    protected function void resolve(bit dropped);
        pend_t p;
        ent_t  e;
        if (pend.size() == 0 || pend[0].t + DROP_LAT != cycle) begin
            if (dropped && !drop_evt_strict) begin
                n_drop_other++;
                return;
            end
            if (dropped) begin
                omr_log::error("TMR_EVT_DROP", $sformatf(
                               "drop event at cycle %0d without a link accepted at cycle %0d",
                               cycle,
                               cycle - DROP_LAT
                               ));
            end
            return;
        end
        p = pend.pop_front();
        if (dropped && p.must_take) begin
            omr_log::error(
                "TMR_LINK_DROPPED", $sformatf(
                "link of QP %0d (k %0d) at cycle %0d dropped, the QP not armed", p.q, p.k, p.t));
        end
        if (!dropped && p.must_drop) begin
            omr_log::error("TMR_LINK_TAKEN", $sformatf(
                           {
                               "link of QP %0d (k %0d) at cycle %0d taken, the QP armed ",
                               "(check from %0d)"
                           },
                           p.q,
                           p.k,
                           p.t,
                           ents[p.q][$].lo
                           ));
        end
        if (p.ended) begin
            // a link of the earlier life: ended by the notice whether it was taken or not
            if (dropped) n_drop++;
            else n_ended++;
            return;
        end
        if (p.stale) begin
            // kept as the stale entry's pending link: linked again at the old slot's visit
            if (dropped) begin
                n_drop++;
                n_stale_drop++;
            end
            n_new++;
            e.k = p.k;
            e.t_link = p.t;
            e.lo = p.t + link_ticks(p.k) * tick_cycles;
            e.hi = ((stale_until.exists(p.q) && stale_until[p.q] > p.t) ? stale_until[p.q] : p.t) +
                (link_ticks(p.k) + 2) * tick_cycles + lat;
            e.a0 = late_cnt;
            ents[p.q].push_back(e);
            if (ents.num() > max_active) max_active = ents.num();
            return;
        end
        if (!p.must_take && !p.must_drop) begin
            if (dropped) n_near_drop++;
            else n_near_taken++;
        end
        if (dropped) begin
            n_drop++;
            return;
        end
        n_new++;
        e.k      = p.k;
        e.t_link = p.t;
        e.lo     = p.t + link_ticks(p.k) * tick_cycles;
        e.hi     = p.t + (link_ticks(p.k) + 1) * tick_cycles + lat;
        e.a0     = late_cnt;
        ents[p.q].push_back(e);
        if (ents.num() > max_active) max_active = ents.num();
    endfunction

    // A check taken at the port
    function void fire(int unsigned q);
        real pos;
        n_fire++;
        if (!ents.exists(q) && ended_at.exists(q) && cycle <= ended_at[q] + FIRE_GRACE) begin
            n_grace_fire++;
            return;
        end
        if (!ents.exists(q)) begin
            omr_log::error("TMR_FIRE_UNEXPECTED", $sformatf(
                           "QP %0d checked at cycle %0d, not armed", q, cycle));
            return;
        end
        if (cycle < ents[q][0].lo || cycle > hi_now(ents[q][0])) begin
            omr_log::error(cycle < ents[q][0].lo ? "TMR_FIRE_EARLY" : "TMR_FIRE_LATE", $sformatf(
                           "QP %0d checked at cycle %0d; link at cycle %0d, k %0d: window %0d..%0d",
                           q,
                           cycle,
                           ents[q][0].t_link,
                           ents[q][0].k,
                           ents[q][0].lo,
                           hi_now(
                               ents[q][0]
                           )
                           ));
        end else begin
            pos = real'(cycle - ents[q][0].t_link) /
                real'(link_ticks(ents[q][0].k) * ((tick_cycles == 0) ? 1 : tick_cycles));
            if (pos < min_pos) min_pos = pos;
            if (pos > max_pos) max_pos = pos;
        end
        if (ents[q][0].k > link_k) n_clamped++;
        void'(ents[q].pop_front());
        if (ents[q].size() == 0) ents.delete(q);
    endfunction

    // A QP notice taken (state st) in this cycle
    function void notice(int unsigned q, bit [2:0] st);
        longint hi;
        bit     armed;
        n_notice++;
        if (st != `OMR_QPS_RESET && st != `OMR_QPS_INIT) begin
            n_keep++;
            if (ents.exists(q)) n_keep_armed++;
            omr_log::debug("TMR", $sformatf(
                           "cycle %0d: notice QP %0d state %0d ends nothing", cycle, q, st));
            return;
        end
        armed = 1'b0;
        hi    = cycle;
        if (ents.exists(q)) begin
            foreach (ents[q][i]) begin
                armed = 1'b1;
                if (hi_now(ents[q][i]) > hi) hi = hi_now(ents[q][i]);
            end
            ents.delete(q);
        end
        foreach (pend[i]) begin
            if (pend[i].q == q && !pend[i].ended) begin
                ent_t e;
                pend[i].ended = 1'b1;
                armed         = 1'b1;
                e.hi          = pend[i].t + (link_ticks(pend[i].k) + 1) * tick_cycles + lat;
                e.a0          = late_cnt;
                if (hi_now(e) > hi) hi = hi_now(e);
            end
        end
        ended_at[q] = cycle;
        if (armed) begin
            n_notice_armed++;
            if (!stale_until.exists(q) || stale_until[q] < hi) stale_until[q] = hi;
        end else n_notice_idle++;
        omr_log::debug(
            "TMR", $sformatf(
            "cycle %0d: notice QP %0d state %0d, %s", cycle, q, st, armed ? "armed" : "idle"));
    endfunction

    // End of a cycle: lateness from a stalled check stream, a lost tick or a stopped wheel; entries
    // whose window has ended
    function void end_cycle(bit stalled, bit tick_lost, bit dropped);
        int unsigned gone[$];
        resolve(dropped);
        if (stalled || tick_cycles == 0) late_cnt++;
        if (tick_lost) late_cnt += tick_cycles;
        if (stalled || tick_lost) last_disturb = cycle;
        foreach (ents[q]) begin
            while (ents[q].size() != 0 && cycle > hi_now(
                ents[q][0]
            )) begin
                begin
                    n_lost++;
                    omr_log::error("TMR_FIRE_LOST", $sformatf(
                                   {
                                       "QP %0d: no check by cycle %0d; link at cycle %0d, k %0d, ",
                                       "window %0d..%0d"
                                   },
                                   q,
                                   cycle,
                                   ents[q][0].t_link,
                                   ents[q][0].k,
                                   ents[q][0].lo,
                                   hi_now(
                                       ents[q][0]
                                   )
                                   ));
                end
                void'(ents[q].pop_front());
            end
            if (ents[q].size() == 0) gone.push_back(q);
        end
        foreach (gone[i]) ents.delete(gone[i]);
        gone.delete();
        foreach (stale_until[q]) if (cycle > stale_until[q]) gone.push_back(q);
        foreach (gone[i]) stale_until.delete(gone[i]);
    endfunction

    function void new_phase();
        max_active = 0;
    endfunction
endclass
