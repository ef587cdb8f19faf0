// sched_model: reference model of the doorbell scheduler at its ports, written from the
// scheduler document (QP states, rules per event, arbitration) and the architecture document
// (turn done reasons, wake, doorbell). Doorbells pass a FIFO and every event a pipeline, so the
// model does not know the cycle in which an event takes effect; it keeps, per QP, what is
// certain and what is possible, and checks each hand-out (m_sched handshake):
// - at most once at a time: never while the QP's turn done is still to come;
// - a cause: a doorbell for an IDLE QP, a wake or QP notice for a PARKED one, or a turn done
//   whose rule queues (TOKENS, RETRY; BURST or DRAINED with work remaining; WINDOW with a wake
//   during the turn); a doorbell still possibly in the FIFO (accepted within DB_WINDOW cycles)
//   counts;
// - the producer index is one of the QP's doorbells, not older than the latest one accepted
//   DB_WINDOW cycles before its previous turn done;
// - the class is the QP's class (check_class), or a class it had before a write whose bound has
//   not passed: the scheduler document's class change rule lets a turn or a lookup that read
//   word 0 before the write queue the QP in its old class, and the first turn that starts
//   after the write (handed out after it) ends that: once its turn done is taken, only the new
//   class is right.
// Liveness (no doorbell lost) is checked by the test after a drain: every QP's last turn done
// reached its latest producer index. DB_WINDOW bounds a doorbell's wait in the FIFO: the event
// arbiter serves the doorbell FIFO at least one cycle in five (scheduler document, throughput).
class sched_model extends omr_component;
    int unsigned num_qp;
    int unsigned db_window;
    sched_qp qps[int unsigned];
    bit check_class;
    int unsigned n_db;
    int unsigned n_ho;
    int unsigned n_turn;
    int unsigned n_wake;
    int unsigned n_cfg;
    int unsigned n_notice;
    bit rr_check;  // round-robin order within each class (every re-queue certain)
    int unsigned rr_q[4][$];  // expected hand-out order per class
    longint unsigned pkts_by_class[4];
    int unsigned turns_by_class[4];

    function new(string name, int unsigned num_qp, int unsigned db_depth);
        super.new(name);
        this.num_qp = num_qp;
        db_window   = 5 * (db_depth + 2) + 16;
        check_class = 1'b0;
        rr_check    = 1'b0;
        clear_counts();
    endfunction

    function void clear_counts();
        n_db     = 0;
        n_ho     = 0;
        n_turn   = 0;
        n_wake   = 0;
        n_cfg    = 0;
        n_notice = 0;
        foreach (pkts_by_class[c]) pkts_by_class[c] = 0;
        foreach (turns_by_class[c]) turns_by_class[c] = 0;
    endfunction

    function sched_qp qp(int unsigned q);
        if (!qps.exists(q)) qps[q] = new(q);
        return qps[q];
    endfunction

    // After a reset every QP is IDLE in class 0 (the init walk clears the state RAM)
    function void reset();
        foreach (qps[q]) qps[q].clear();
    endfunction

    protected function bit db_recent(sched_qp p, longint unsigned cycle);
        return p.hist_cyc.size() != 0 && p.hist_cyc[$] + 64'(db_window) >= cycle;
    endfunction

    function void on_db(int unsigned q, bit [15:0] pi, longint unsigned cycle);
        sched_qp p;
        p = qp(q);
        n_db++;
        p.has_db = 1'b1;
        p.latest = pi;
        p.hist_pi.push_back(pi);
        p.hist_cyc.push_back(cycle);
        if (p.hist_pi.size() > 256) begin
            void'(p.hist_pi.pop_front());
            void'(p.hist_cyc.pop_front());
        end
        if (rr_check && !p.in_turn) rr_q[p.cls].push_back(q);  // the test queues idle QPs only
        if (p.in_turn) p.db_in_turn = 1'b1;
        else if (!p.maybe_parked) p.may = 1'b1;  // IDLE: queue; a PARKED QP stays parked
    endfunction

    function void on_wake(int unsigned q, longint unsigned cycle);
        sched_qp p;
        p = qp(q);
        n_wake++;
        p.wake_since_turn = 1'b1;
        if (!p.in_turn && p.maybe_parked) begin
            p.may          = 1'b1;
            p.maybe_parked = 1'b0;
        end
    endfunction

    function void on_cfg(int unsigned q, bit [1:0] cls, longint unsigned cycle);
        sched_qp p;
        p = qp(q);
        n_cfg++;
        // any QP: even an IDLE one whose last turn done (which read word 0 before the write)
        // cached the old class may be queued in it by a doorbell processed before the notice
        if (cls != p.cls) begin
            p.old_cls.push_back(p.cls);
            p.old_cyc.push_back(cycle);
        end
        p.cls = cls;
    endfunction

    // QP notice (firmware wrote word 0): acts as a wake with kick 0 (queues a PARKED QP, is
    // remembered for a QP in its turn, ignored for an IDLE or QUEUED one)
    function void on_notice(int unsigned q, longint unsigned cycle);
        sched_qp p;
        p = qp(q);
        n_notice++;
        p.wake_since_turn = 1'b1;
        if (!p.in_turn && p.maybe_parked) begin
            p.may          = 1'b1;
            p.maybe_parked = 1'b0;
        end
    endfunction

    function void on_turn(int unsigned q, bit [15:0] sq_next, int unsigned pkts, bit [2:0] reason,
                          bit [1:0] ho_cls, longint unsigned cycle);
        sched_qp p;
        bit      work;
        p = qp(q);
        n_turn++;
        pkts_by_class[ho_cls] += pkts;
        turns_by_class[ho_cls]++;
        if (!p.in_turn) begin
            omr_log::error("SCHED_TB_TURN", $sformatf("turn done sent for QP %0d not in a turn", q
                           ));
        end
        // the turn was handed out after these writes: their old classes are no longer right
        while (p.old_cyc.size() != 0 && p.old_cyc[0] < p.ho_cycle) begin
            void'(p.old_cls.pop_front());
            void'(p.old_cyc.pop_front());
        end
        p.in_turn         = 1'b0;
        p.done_idx        = sq_next;
        p.last_turn_cycle = cycle;
        p.last_reason     = reason;
        work              = p.latest != sq_next || db_recent(p, cycle) || p.db_in_turn;
        case (reason)
            `OMR_TURN_TOKENS, `OMR_TURN_RETRY: p.may = 1'b1;
            `OMR_TURN_WINDOW: begin
                if (p.wake_since_turn) p.may = 1'b1;
                else begin
                    p.may          = 1'b0;
                    p.maybe_parked = 1'b1;
                end
            end
            `OMR_TURN_STOPPED:                 p.may = db_recent(p, cycle) || p.db_in_turn;
            default:                           p.may = work;  // BURST, DRAINED
        endcase
        if (rr_check && p.may) rr_q[p.cls].push_back(q);
        p.wake_since_turn = 1'b0;
        p.db_in_turn      = 1'b0;
    endfunction

    // Checks of one hand-out; returns 1 if it is acceptable
    function bit on_handout(int unsigned q, bit [15:0] pi, bit [1:0] cls, longint unsigned cycle);
        sched_qp p;
        int      lo;
        int      found;
        bit      ok;
        p  = qp(q);
        ok = 1'b1;
        n_ho++;
        if (q >= num_qp) begin
            omr_log::error("SCHED_QPN", $sformatf("hand-out of QPN %0d, past %0d QPs", q, num_qp));
            return 1'b0;
        end
        if (p.in_turn) begin
            omr_log::error("SCHED_TWICE", $sformatf(
                           "QP %0d handed out at cycle %0d while in its turn (handed at %0d)",
                           q,
                           cycle,
                           p.ho_cycle
                           ));
            ok = 1'b0;
        end
        if (!p.may) begin
            omr_log::error("SCHED_SPURIOUS", $sformatf(
                           {
                               "QP %0d handed out at cycle %0d with no cause (last turn reason ",
                               "%0d ",
                               "at %0d, doorbell %0d)"
                           },
                           q,
                           cycle,
                           p.last_reason,
                           p.last_turn_cycle,
                           p.has_db
                           ));
            ok = 1'b0;
        end
        // oldest acceptable doorbell: the latest accepted DB_WINDOW before the previous turn done
        lo = 0;
        foreach (p.hist_cyc[i]) begin
            if (p.last_turn_cycle > 64'(db_window) &&
                p.hist_cyc[i] + 64'(db_window) <= p.last_turn_cycle)
                lo = i;
        end
        found = -1;
        for (int i = p.hist_pi.size() - 1; i >= lo; i--) begin
            if (p.hist_pi[i] == pi) begin
                found = i;
                break;
            end
        end
        if (found < 0) begin
            omr_log::error("SCHED_PI", $sformatf(
                           "QP %0d handed out with producer index %0d, not a doorbell of it %s",
                           q,
                           pi,
                           p.has_db ? $sformatf(
                               "(latest %0d)", p.latest
                           ) : "(none)"
                           ));
            ok = 1'b0;
        end
        if (check_class && cls != p.cls) begin
            bit old_ok;
            old_ok = 1'b0;
            foreach (p.old_cls[i]) if (p.old_cls[i] == cls) old_ok = 1'b1;
            if (!old_ok) begin
                omr_log::error("SCHED_CLASS", $sformatf(
                               "QP %0d handed out with class %0d, its class is %0d", q, cls, p.cls
                               ));
                ok = 1'b0;
            end
        end
        if (rr_check) begin
            if (rr_q[cls].size() == 0 || rr_q[cls][0] != q) begin
                omr_log::error("SCHED_RR", $sformatf(
                               "class %0d handed out QP %0d, expected QP %0d (list order)",
                               cls,
                               q,
                               (rr_q[cls].size() != 0) ? int'(rr_q[cls][0]) : -1
                               ));
                ok = 1'b0;
                foreach (rr_q[cls][i])
                if (rr_q[cls][i] == q) begin
                    rr_q[cls].delete(i);
                    break;
                end
            end else void'(rr_q[cls].pop_front());
        end
        p.in_turn      = 1'b1;
        p.may          = 1'b0;
        p.maybe_parked = 1'b0;
        p.ho_pi        = pi;
        p.ho_cycle     = cycle;
        p.db_in_turn   = 1'b0;
        p.n_ho++;
        return ok;
    endfunction
endclass
