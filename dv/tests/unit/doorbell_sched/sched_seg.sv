// sched_seg: the segmenter as the doorbell scheduler sees it: takes hand-outs (m_sched) with
// random ready (ready_pct), checks each with the model, and returns each QP's turn done
// (s_turn) after a random delay, valid held until accepted. Modes:
//   MANUAL - no turn done of its own: the test sends them (turn());
//   RANDOM - every reason, with sq_next between the last turn's sq_next and the handed
//            producer index (DRAINED and STOPPED: the handed index) and 0 to 16 packets;
//   DRR    - reason BURST with work remaining (sq_next one before the handed index) and 1 to
//            8 packets, so that every QP stays backlogged;
//   DRAIN  - reason DRAINED at the handed index;
//   CYCLE  - reason DRAINED at the handed index and 1 to 8 packets (the test rings the QP again
//            after each turn done, so that it is queued by lookup every time).
// Every hand-out is logged (ho_log) with the cycle its valid rose (offer) and was taken. A turn
// done the test sends may carry a class of its own (a segmenter that read word 0 before a class
// write); every other reports the QP's class as the context holds it. Every accepted turn done
// is logged (turn_log, when log_turns is set) with the class it reported.
class sched_seg extends omr_component;
    typedef enum {
        MANUAL,
        RANDOM,
        DRR,
        DRAIN,
        CYCLE
    } mode_e;
    typedef struct {
        int unsigned     qpn;
        bit [15:0]       pi;
        bit [1:0]        cls;
        longint unsigned offer;
        longint unsigned taken;
        longint unsigned due;
    } ho_t;
    typedef struct {
        int unsigned     qpn;
        bit [15:0]       sq_next;
        int unsigned     pkts;
        bit [2:0]        reason;
        bit [1:0]        cls;
        bit              force_cls;  // report rep_cls, not the context's class
        bit [1:0]        rep_cls;    // class reported with the turn done
        longint unsigned taken;
    } turn_t;

    virtual tb_sched_if vif;
    sched_model model;
    longint unsigned cycle;
    mode_e mode;
    int unsigned ready_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    ho_t ho_log[$];  // hand-outs not yet looked at by the test
    ho_t in_turn[$];  // hand-outs whose turn done is still to be sent (automatic modes)
    turn_t manual_q[$];
    bit log_turns;
    turn_t turn_log[$];  // accepted turn done, not yet looked at by the test (if log_turns)
    int unsigned n_ho;
    int unsigned n_turn;
    protected bit offered;
    protected longint unsigned offer_cycle;
    protected bit turn_busy;
    protected turn_t cur;
    bit [1:0] ho_cls[int unsigned];  // class of each QP's current hand-out

    function new(string name, virtual tb_sched_if vif, sched_model model);
        super.new(name);
        this.vif   = vif;
        this.model = model;
        mode       = MANUAL;
        log_turns  = 1'b0;
        ready_pct  = 100;
        lat_min    = 2;
        lat_max    = 10;
        cycle      = 0;
        n_ho       = 0;
        n_turn     = 0;
        flush();
    endfunction

    function void flush();
        ho_log.delete();
        in_turn.delete();
        manual_q.delete();
        turn_log.delete();
        offered   = 1'b0;
        turn_busy = 1'b0;
    endfunction

    function bit idle();
        return in_turn.size() == 0 && manual_q.size() == 0 && !turn_busy;
    endfunction

    // A turn done sent by the test; force_cls >= 0 reports that class instead of the context's
    function void turn(int unsigned q, bit [15:0] sq_next, int unsigned pkts, bit [2:0] reason,
                       int force_cls = -1);
        turn_t t;
        t.qpn       = q;
        t.sq_next   = sq_next;
        t.pkts      = pkts;
        t.reason    = reason;
        t.cls       = ho_cls.exists(q) ? ho_cls[q] : 2'd0;
        t.force_cls = force_cls >= 0;
        t.rep_cls   = 2'(force_cls);
        manual_q.push_back(t);
    endfunction

    protected function turn_t auto_turn(ho_t h);
        turn_t              t;
        bit          [15:0] done;
        bit          [15:0] span;
        int unsigned        r;
        t.qpn       = h.qpn;
        t.cls       = h.cls;
        t.force_cls = 1'b0;
        done        = model.qp(h.qpn).done_idx;
        span        = 16'(h.pi - done);
        case (mode)
            DRR: begin
                t.reason  = `OMR_TURN_BURST;
                t.sq_next = 16'(h.pi - 16'd1);
                t.pkts    = rng.range(1, 8);
            end
            DRAIN: begin
                t.reason  = `OMR_TURN_DRAINED;
                t.sq_next = h.pi;
                t.pkts    = rng.range(0, 4);
            end
            CYCLE: begin
                t.reason  = `OMR_TURN_DRAINED;
                t.sq_next = h.pi;
                t.pkts    = rng.range(1, 8);
            end
            default: begin
                r = rng.range(0, 99);
                if (r < 30) t.reason = `OMR_TURN_BURST;
                else if (r < 60) t.reason = `OMR_TURN_DRAINED;
                else if (r < 70) t.reason = `OMR_TURN_TOKENS;
                else if (r < 80) t.reason = `OMR_TURN_RETRY;
                else if (r < 92) t.reason = `OMR_TURN_WINDOW;
                else t.reason = `OMR_TURN_STOPPED;
                if (t.reason == `OMR_TURN_DRAINED || t.reason == `OMR_TURN_STOPPED)
                    t.sq_next = h.pi;
                else t.sq_next = 16'(done + 16'(rng.range(0, int'(span))));
                t.pkts = rng.range(0, 16);
            end
        endcase
        return t;
    endfunction

    function void sample ();
        if (vif.rst) begin
            flush();
            return;
        end
        if (turn_busy && vif.turn_ready) begin
            model.on_turn(cur.qpn, cur.sq_next, cur.pkts, cur.reason, cur.cls, cycle);
            cur.taken = cycle;
            if (log_turns) turn_log.push_back(cur);
            turn_busy = 1'b0;
            n_turn++;
        end
        if (vif.sched_valid && !offered) begin
            offered     = 1'b1;
            offer_cycle = cycle;
        end
        if (vif.sched_valid && vif.sched_ready) begin
            ho_t h;
            h.qpn   = int'(vif.sched_qpn);
            h.pi    = vif.sched_sq_pi;
            h.cls   = vif.sched_class;
            h.offer = offer_cycle;
            h.taken = cycle;
            h.due   = cycle + 64'(rng.range(lat_min, lat_max));
            offered = 1'b0;
            n_ho++;
            void'(model.on_handout(h.qpn, h.pi, h.cls, cycle));
            ho_cls[h.qpn] = h.cls;
            ho_log.push_back(h);
            if (mode != MANUAL) in_turn.push_back(h);
        end
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.sched_ready    <= 1'b0;
            vif.turn_valid     <= 1'b0;
            vif.turn_cls_force <= 1'b0;
            return;
        end
        vif.sched_ready <= rng.percent(ready_pct);
        if (!turn_busy) begin
            if (manual_q.size() != 0) begin
                cur       = manual_q.pop_front();
                turn_busy = 1'b1;
                if (!cur.force_cls) cur.rep_cls = model.qp(cur.qpn).cls;
            end else if (mode != MANUAL) begin
                int pick;
                int n;
                pick = -1;
                n    = 0;
                foreach (in_turn[i]) begin
                    if (in_turn[i].due > cycle) continue;
                    n++;
                    if (rng.range(1, n) == 1) pick = i;
                end
                if (pick >= 0) begin
                    cur         = auto_turn(in_turn[pick]);
                    cur.rep_cls = model.qp(cur.qpn).cls;
                    turn_busy   = 1'b1;
                    in_turn.delete(pick);
                end
            end
        end
        vif.turn_valid     <= turn_busy;
        vif.turn_cls_force <= turn_busy && cur.force_cls;
        vif.turn_cls_val   <= cur.rep_cls;
        if (turn_busy) begin
            vif.turn_qpn     <= 16'(cur.qpn);
            vif.turn_sq_next <= cur.sq_next;
            vif.turn_pkts    <= 9'(cur.pkts);
            vif.turn_reason  <= cur.reason;
        end
    endfunction
endclass
