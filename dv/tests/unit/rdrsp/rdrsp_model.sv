// rdrsp_model: reference model of the read-request table, written from the Read responder
// document (Read-request table, Table control, QP notice, Segmentation, Read ordering) and the
// Transport document (RDMA Read). It keeps the entries in ring order (record, tag valid, idle,
// queued or being sent, start packet and wait count of a queued entry), the allocation
// pointer, the send queue and the entry being sent, and checks every packet the sink hands it.
//
// Inputs are taken in push order. A new Read takes the entry at the pointer (which must not be
// queued or being sent: the room rule) and is queued at start 0 with its wait count. A
// duplicate is decided when the design reports it (event 1 answered or 2 dropped), in push
// order; the new Reads pushed after it wait for that decision, as the table serves one
// operation at a time. The decision: the lowest-index valid entry of the QPN whose range holds
// the PSN; none, or one of the MARGIN entries from the pointer: dropped. Else with k = q - p:
// the entry being sent restarts at k if k is before its next packet; a queued entry's start
// becomes min(start, k); an idle entry is queued at the tail with start k and the duplicate's
// wait count. The design decides a few cycles before it reports: a restart whose k is within
// SKEW packets of the next packet may happen or not; one that must happen may come after at
// most SLACK packets of the pass (the packet being handed out and the one after it, plus that
// skew). When nothing is being sent the head of the send queue counts as loaded: a start is
// due and the table control serves nothing else meanwhile.
//
// A QP notice whose state is not ready-to-send, taken in cycle T: every valid entry of its QPN
// (including a new Read pushed in T or before) is ended: tag invalid, dropped from the send
// queue (never sent); the entry being sent may complete only the packet it offers in T + 1 (its
// next packet, or the first of a restart already applied; serve() is told the offer) and is
// over when that packet is done, or in T + 1 when it offers none; a pending restart is
// discarded. A packet equal to one of an ended Read's is reported.
// Packets are checked field by field against the recorded Read (rdrsp_pkt::expect_of), in PSN
// order per pass, the passes in send-queue order, and against Read ordering (rdrsp_order).
class rdrsp_model extends omr_component;
    localparam int unsigned SKEW = 2;
    localparam int SLACK = 3;
    localparam int unsigned ST_IDLE = 0;
    localparam int unsigned ST_QUEUED = 1;
    localparam int unsigned ST_SENDING = 2;

    int unsigned entries;
    int unsigned margin;
    rdrsp_order order;
    rdrsp_read rec[];
    bit valid[];
    int unsigned st[];
    int unsigned qstart[];
    longint unsigned qact[];
    int unsigned tail;
    int unsigned sq[$];
    rdrsp_job job;
    protected rdrsp_read ops[$];
    protected rdrsp_read ended_recs[$];  // the last Reads ended by notices
    protected rdrsp_job serve_q[$];  // jobs ended by a notice, decided at the next cycle
    protected longint unsigned serve_at[$];
    longint unsigned cycle;
    int unsigned nseq;
    // figures
    int unsigned n_new;
    int unsigned n_dup;
    int unsigned n_answer;
    int unsigned n_drop;
    int unsigned n_drop_margin;
    int unsigned n_restart_req;
    int unsigned n_restart;
    int unsigned n_lower;
    int unsigned n_requeue;
    int unsigned n_pkt;
    int unsigned n_notice_end;
    int unsigned n_notice_rts;
    int unsigned n_ended_entries;
    int unsigned n_ended_sending;
    int unsigned n_ended_queued;
    int unsigned n_ended_pkts;  // packets completed after their entry ended (the one offered)
    int unsigned n_order_wait;  // packets of waiting entries checked against Read ordering
    int unsigned pkts_of_entry[];
    bit last_dup_answered;
    int last_dup_entry;  // entry the last duplicate hit (-1: none)

    function new(string name, int unsigned entries, int unsigned margin, rdrsp_order order);
        super.new(name);
        this.entries  = entries;
        this.margin   = margin;
        this.order    = order;
        rec           = new[entries];
        valid         = new[entries];
        st            = new[entries];
        qstart        = new[entries];
        qact          = new[entries];
        pkts_of_entry = new[entries];
        reset();
    endfunction

    // The design's reset: empty table, pointer at entry 0; the counts compared with the events
    // start again
    function void reset();
        n_new    = 0;
        n_answer = 0;
        n_drop   = 0;
        foreach (valid[e]) begin
            valid[e]  = 1'b0;
            st[e]     = ST_IDLE;
            rec[e]    = null;
            qstart[e] = 0;
            qact[e]   = 0;
        end
        tail = 0;
        sq.delete();
        ops.delete();
        serve_q.delete();
        ended_recs.delete();
        serve_at.delete();
        job               = null;
        nseq              = 0;
        last_dup_entry    = -1;
        last_dup_answered = 1'b0;
    endfunction

    function int unsigned ahead(int unsigned e);
        return (e + entries - tail) % entries;
    endfunction

    // Duplicates pushed and not yet decided
    function int unsigned dups_pending();
        int unsigned n;
        n = 0;
        foreach (ops[i]) if (ops[i].dup) n++;
        return n;
    endfunction

    function bit qpn_pending(int unsigned qpn);
        foreach (ops[i]) if (ops[i].qpn == qpn) return 1'b1;
        return 1'b0;
    endfunction

    // Nothing queued, nothing being sent, every input decided
    function bit quiet();
        return ops.size() == 0 && sq.size() == 0 && job == null;
    endfunction

    function int entry_of(rdrsp_read r);
        foreach (rec[e]) if (rec[e] == r) return e;
        return -1;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Inputs
    // ---------------------------------------------------------------------------------------
    function void push(rdrsp_read r);
        r.seq = nseq++;
        ops.push_back(r);
        drain_ops();
    endfunction

    protected function void drain_ops();
        while (ops.size() != 0 && !ops[0].dup) apply_new(ops.pop_front());
    endfunction

    protected function void apply_new(rdrsp_read r);
        int unsigned e;
        e = tail;
        if (st[e] != ST_IDLE)
            omr_log::error("RDRSP_ROOM", $sformatf(
                           "cycle %0d: new Read %s takes entry %0d, which is still %s",
                           cycle,
                           r.convert2string(),
                           e,
                           (st[e] == ST_QUEUED) ? "queued" : "being sent"
                           ));
        rec[e]           = r;
        valid[e]         = 1'b1;
        st[e]            = ST_QUEUED;
        qstart[e]        = 0;
        qact[e]          = r.act;
        pkts_of_entry[e] = 0;
        sq.push_back(e);
        tail = (tail + 1) % entries;
        n_new++;
        omr_log::debug("MODEL", $sformatf(
                       "cycle %0d: entry %0d new %s", cycle, e, r.convert2string()));
    endfunction

    // The head of the send queue is loaded when nothing is being sent
    function rdrsp_job current_job();
        if (job == null && sq.size() != 0) begin
            int unsigned e;
            e     = sq.pop_front();
            job   = new(e, qstart[e], qact[e]);
            st[e] = ST_SENDING;
            omr_log::debug("MODEL", $sformatf(
                           "cycle %0d: entry %0d loaded at %0d", cycle, e, qstart[e]));
        end
        return job;
    endfunction

    protected function void finish_job();
        if (job == null) return;
        omr_log::debug("MODEL", $sformatf(
                       "cycle %0d: entry %0d done%s", cycle, job.idx, job.ended ? " (ended)" : ""));
        st[job.idx] = ST_IDLE;
        job         = null;
    endfunction

    // The design reported the oldest undecided duplicate: answered (event 1) or dropped (2)
    function void dup_event(bit answered);
        rdrsp_read d;
        bit        exp_answer;
        if (ops.size() == 0 || !ops[0].dup) begin
            omr_log::error("RDRSP_EVT", $sformatf(
                           "cycle %0d: duplicate %s reported with no duplicate pending",
                           cycle,
                           answered ? "answered" : "dropped"
                           ));
            return;
        end
        d          = ops.pop_front();
        exp_answer = decide_dup(d);
        omr_log::debug("MODEL", $sformatf(
                       "cycle %0d: %s: entry %0d, %s",
                       cycle,
                       d.convert2string(),
                       last_dup_entry,
                       exp_answer ? "answered" : "dropped"
                       ));
        if (exp_answer != answered)
            omr_log::error("RDRSP_DUP", $sformatf(
                           "cycle %0d: duplicate %s %s, the model %s it",
                           cycle,
                           d.convert2string(),
                           answered ? "answered" : "dropped",
                           exp_answer ? "answers" : "drops"
                           ));
        drain_ops();
    endfunction

    protected function bit decide_dup(rdrsp_read d);
        int          hit;
        int unsigned k;
        rdrsp_job    j;
        n_dup++;
        hit = -1;
        for (int unsigned e = 0; e < entries; e++) begin
            if (valid[e] && rec[e].qpn == d.qpn && rec[e].holds(d.psn)) begin
                hit = e;
                break;
            end
        end
        last_dup_entry    = hit;
        last_dup_answered = 1'b0;
        if (hit < 0) begin
            n_drop++;
            return 1'b0;
        end
        if (ahead(hit) < margin) begin
            n_drop++;
            n_drop_margin++;
            return 1'b0;
        end
        last_dup_answered = 1'b1;
        n_answer++;
        k = rec[hit].index_of(d.psn);
        j = current_job();
        if (j != null && j.idx == hit) begin
            if (k < j.nx) begin
                bit must;
                must = (k + SKEW < j.nx);
                n_restart_req++;
                if (j.pend) begin
                    if (k < j.rk) j.rk = k;
                    j.must = j.must || must;
                end else begin
                    j.pend = 1'b1;
                    j.rk   = k;
                    j.must = must;
                end
                j.slack = SLACK;
            end
        end else if (st[hit] == ST_QUEUED) begin
            n_lower++;
            if (k < qstart[hit]) qstart[hit] = k;
        end else begin
            n_requeue++;
            qstart[hit] = k;
            qact[hit]   = d.act;
            st[hit]     = ST_QUEUED;
            sq.push_back(hit);
        end
        return 1'b1;
    endfunction

    // A QP notice taken in this cycle
    function void notice(int unsigned qpn, bit [2:0] state);
        rdrsp_job j;
        if (state == `OMR_QPS_RTS) begin
            n_notice_rts++;
            return;
        end
        n_notice_end++;
        omr_log::debug("MODEL", $sformatf("cycle %0d: notice QPN %0d state %0d", cycle, qpn, state
                       ));
        j = current_job();
        foreach (valid[e]) begin
            if (!valid[e] || rec[e].qpn != qpn) continue;
            valid[e] = 1'b0;
            n_ended_entries++;
            ended_recs.push_back(rec[e]);
            if (ended_recs.size() > 64) void'(ended_recs.pop_front());
            if (st[e] == ST_QUEUED) begin
                foreach (sq[i]) begin
                    if (sq[i] == e) begin
                        sq.delete(i);
                        break;
                    end
                end
                st[e] = ST_IDLE;
                n_ended_queued++;
            end
        end
        if (j != null && !j.ended && rec[j.idx].qpn == qpn) begin
            j.ended   = 1'b1;
            j.decided = 1'b0;
            j.allow   = 0;
            n_ended_sending++;
            serve_q.push_back(j);
            serve_at.push_back(cycle + 1);
        end
    endfunction

    // Called each cycle before the packets of the cycle: the packet offered now (if any)
    function void serve(bit offered, int unsigned qpn, bit [23:0] psn);
        while (serve_q.size() != 0 && serve_at[0] <= cycle) begin
            rdrsp_job j;
            j = serve_q.pop_front();
            void'(serve_at.pop_front());
            j.decided = 1'b1;
            // the packet offered: the next one, or the restart's first when it was applied
            if (offered && qpn == rec[j.idx].qpn &&
                ((psn == rec[j.idx].psn + 24'(j.nx) && j.nx < rec[j.idx].count()) ||
                 (j.pend && psn == rec[j.idx].psn + 24'(j.rk)))) begin
                j.allow  = 1;
                j.at_psn = psn;
                j.pend   = 1'b0;
            end else if (j == job) begin
                // nothing offered: the engine goes idle now
                finish_job();
            end
        end
    endfunction

    // ---------------------------------------------------------------------------------------
    // Packets
    // ---------------------------------------------------------------------------------------
    function void observe(rdrsp_pkt p);
        n_pkt++;
        for (int tries = 0; tries < entries + 2; tries++) begin
            rdrsp_job    j;
            rdrsp_read   r;
            int unsigned n;
            int unsigned i;
            bit          same;
            j = current_job();
            if (j == null) begin
                if (!of_ended(p))
                    fail("RDRSP_UNEXPECTED", {"packet with nothing to send: ", p.convert2string()});
                return;
            end
            r    = rec[j.idx];
            n    = r.count();
            same = (p.qpn == r.qpn);
            i    = same ? r.index_of(p.psn) : n + 1;
            if (j.ended) begin
                // only the packet offered when the notice was served, then the entry is over
                if (j.allow != 0 && same && p.psn == j.at_psn) begin
                    n_ended_pkts++;
                    check_fields(j, r, i, p);
                    finish_job();
                    return;
                end
                finish_job();
                continue;
            end
            if (j.pend && same && i == j.rk) begin
                if (i != j.nx) n_restart++;
                j.pend = 1'b0;
            end else if (same && i == j.nx && i < n) begin
                if (j.pend) begin
                    j.slack--;
                    if (j.slack < 0) begin
                        if (j.must)
                            fail("RDRSP_RESTART", $sformatf(
                                 "entry %0d: restart at %0d not applied in time", j.idx, j.rk));
                        j.pend = 1'b0;
                    end
                end
            end else if (j.nx >= n && !(j.pend && j.must)) begin
                finish_job();
                continue;
            end else begin
                if (of_ended(p)) return;
                omr_log::error("RDRSP_ORDER_PKT", $sformatf(
                               "cycle %0d: entry %0d (%s): expected packet %0d%s, got %s",
                               cycle,
                               j.idx,
                               r.convert2string(),
                               j.nx,
                               j.pend ? $sformatf(
                                   " or the restart at %0d", j.rk
                               ) : "",
                               p.convert2string()
                               ));
                if (j.nx >= n) finish_job();
                return;
            end
            check_fields(j, r, i, p);
            j.nx = i + 1;
            j.npk++;
            if (j.nx >= n && !j.pend) finish_job();
            return;
        end
    endfunction

    // A packet of a Read ended by a notice (reported): equal to one of its packets
    protected function bit of_ended(rdrsp_pkt p);
        foreach (ended_recs[x]) begin
            rdrsp_read r;
            string     diff;
            r = ended_recs[x];
            if (r.qpn != p.qpn || !r.holds(p.psn)) continue;
            if (!rdrsp_pkt::expect_of(r, r.index_of(p.psn)).compare(p, diff)) continue;
            fail("RDRSP_NOTICE", {"a packet of a Read after a notice ended it: ", p.convert2string()
                 });
            return 1'b1;
        end
        return 1'b0;
    endfunction

    protected function void fail(string id, string msg);
        omr_log::error(id, $sformatf("cycle %0d: %s", cycle, msg));
    endfunction

    protected function void check_fields(rdrsp_job j, rdrsp_read r, int unsigned i, rdrsp_pkt p);
        rdrsp_pkt exp;
        string    diff;
        exp = rdrsp_pkt::expect_of(r, i);
        if (!exp.compare(p, diff))
            omr_log::error("RDRSP_PKT", $sformatf(
                           "cycle %0d: entry %0d packet %0d:%s\n  expected %s\n  observed %s",
                           cycle,
                           j.idx,
                           i,
                           diff,
                           exp.convert2string(),
                           p.convert2string()
                           ));
        pkts_of_entry[j.idx]++;
        omr_log::debug("MODEL", $sformatf("cycle %0d: entry %0d packet %0d", cycle, j.idx, i));
        if (j.waits) begin
            n_order_wait++;
            if (!order.reached(j.act))
                fail("RDRSP_READ_ORDER", $sformatf(
                     "entry %0d packet %0d before the writes before its Read (wait %0d, done %0d)",
                     j.idx,
                     i,
                     j.act,
                     order.act_done
                     ));
        end
    endfunction

    // After a quiet period: an ended entry that offered nothing is over, and a pass whose
    // optional restart did not come is done
    function void settle();
        if (job != null && (job.ended || (job.nx >= rec[job.idx].count() && !job.must)))
            finish_job();
    endfunction

    virtual function void report();
        if (ops.size() != 0)
            omr_log::error(
                "RDRSP_PENDING", $sformatf(
                "end: %0d inputs not decided (first %s)", ops.size(), ops[0].convert2string()));
        if (sq.size() != 0 || job != null)
            omr_log::error("RDRSP_PENDING", $sformatf(
                           "end: %0d entries still queued, %s",
                           sq.size(),
                           (job != null) ? $sformatf(
                               "entry %0d at packet %0d of %0d not done",
                               job.idx,
                               job.nx,
                               rec[job.idx].count()
                           ) : "nothing being sent"
                           ));
        omr_log::info("MODEL", $sformatf(
                      {
                          "%0d new Reads, %0d duplicates (%0d answered, %0d dropped, ",
                          "%0d in the margin)"
                      },
                      n_new,
                      n_dup,
                      n_answer,
                      n_drop,
                      n_drop_margin
                      ));
        omr_log::info("MODEL", $sformatf(
                      {
                          "%0d restart requests, %0d restarts seen, %0d queued starts lowered, ",
                          "%0d idle entries queued again"
                      },
                      n_restart_req,
                      n_restart,
                      n_lower,
                      n_requeue
                      ));
        omr_log::info("MODEL", $sformatf(
                      "%0d packets, %0d checked against Read ordering", n_pkt, n_order_wait));
        omr_log::info("MODEL", $sformatf(
                      {
                          "notices: %0d ending, %0d ready-to-send; %0d entries ended (%0d queued, ",
                          "%0d being sent), %0d offered packets completed after"
                      },
                      n_notice_end,
                      n_notice_rts,
                      n_ended_entries,
                      n_ended_queued,
                      n_ended_sending,
                      n_ended_pkts
                      ));
        super.report();
    endfunction
endclass
