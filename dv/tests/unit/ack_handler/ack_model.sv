// ack_model: reference model and scoreboard of the requester ACK handling, written from its
// specification (Requester ACK handling: jobs and the merge rule, job processing, ordering,
// ACK past every record, wakes; Architecture: wake, sent-record ordering, context client port).
// A job's outcome is a function of the context line it read, the responses merged into it and
// the QP's records: boundary ub = the later of the responses' boundaries, releases of covered
// heads, una_psn = ub limited by lim, word 9 written when una_psn moved or a WQE was released,
// word 15 when the job holds a NAK. A job that writes holds the QP's responses that reached the
// job table before its write-back entered the request register (write_accepted). A job that
// writes nothing ends unseen: its first response is checked to change nothing when the QP's
// next job reads the context; responses never attributed must change nothing at the end.
// Checked: every write (mask, words 9 and 15), every send CQE (fields, per-QP WQE order,
// exactly once, only for a signaled WQE covered by an accepted response), the wakes (against
// the specification's wake FIFO: an entry per word-9 write-back, pushed when the write is
// accepted, merged exactly when the tail entry is for the same QP and stays; none lost), the
// drop reports (one per response
// to a QP not in ready-to-send), the final context of each QP against an order-independent
// summary of all its responses, and the event counts.
class ack_model extends omr_component;
    typedef struct {
        bit [15:0] mask;
        bit [63:0] w9;
        bit [63:0] w15;
        int unsigned nrel;
        bit drop;
        bit alt;  // ub after una_psn, but una_psn held by lim and nothing released
    } outcome_t;
    typedef struct {
        int unsigned qpn;
        longint unsigned cycle;
    } wake_t;

    ack_qp qps[int unsigned];
    int unsigned num_cells;
    // Expected event totals
    int unsigned n_ack;
    int unsigned n_nak;
    int unsigned n_rnr;
    int unsigned n_other;
    int unsigned n_drop_exp;
    // Observed
    int unsigned n_writes;
    int unsigned n_w9;
    int unsigned n_wakes;
    int unsigned n_cqes;
    int unsigned n_drops;
    int unsigned n_jobs_merged;  // matched jobs of two or more responses
    int unsigned n_merge_effect;  // ... whose write differs from that of their first response
    int unsigned n_limited;  // writes with una_psn limited by lim
    int unsigned n_nochange;  // word-9 writes that changed nothing (o.alt)
    int unsigned n_recs;
    int unsigned n_released;
    int unsigned n_wake_merged;  // word-9 write-backs whose wake was merged into an earlier one
    int unsigned n_wake_race;  // write-backs accepted in the cycle a wake of their QP left
    int unsigned n_wake_diff;  // cycles the wake stream differs from the FIFO model
    // The wake FIFO as the specification defines it (Requester ACK handling, wakes): an entry
    // per word-9 write-back accepted, pushed in that cycle, merged into the tail entry when that
    // entry is for the same QP and stays in the FIFO after the cycle; the wake stream shows its
    // head. The write-back and the wake of one cycle are applied together in end_cycle().
    protected wake_t wfifo[$];
    protected int push_qpn;  // write-back of word 9 accepted in this cycle, or -1
    protected int pop_qpn;  // wake taken in this cycle, or -1

    function new(string name, int unsigned num_cells);
        super.new(name);
        this.num_cells = num_cells;
        n_ack          = 0;
        n_nak          = 0;
        n_rnr          = 0;
        n_other        = 0;
        n_drop_exp     = 0;
        n_writes       = 0;
        n_w9           = 0;
        n_wakes        = 0;
        n_cqes         = 0;
        n_drops        = 0;
        n_jobs_merged  = 0;
        n_merge_effect = 0;
        n_limited      = 0;
        n_nochange     = 0;
        n_recs         = 0;
        n_released     = 0;
        n_wake_merged  = 0;
        n_wake_race    = 0;
        n_wake_diff    = 0;
        push_qpn       = -1;
        pop_qpn        = -1;
    endfunction

    function ack_qp qp(int unsigned q, string what);
        if (!qps.exists(q)) begin
            omr_log::error("ACK_QPN", $sformatf("%s for QP %0d, which the test never used", what, q
                           ));
            return null;
        end
        return qps[q];
    endfunction

    // Records held by the unit, at most (releases are counted when their write is matched)
    function int unsigned held_max();
        return n_recs - n_released;
    endfunction

    // Records held by the unit, at least (no more than the accepted responses cover)
    function int unsigned held_min();
        int unsigned covered;
        covered = 0;
        foreach (qps[q]) covered += qps[q].ind_rel;
        return n_recs - covered;
    endfunction

    // ----- Inputs accepted -----
    function void rec_accepted(ack_rec r, longint unsigned cycle);
        ack_qp p;
        p = qp(r.qpn, "sent record");
        if (p == null) return;
        if (held_min() >= num_cells) begin
            omr_log::error("ACK_POOL", $sformatf(
                           "sent record accepted while all %0d records are held: %s",
                           num_cells,
                           r.convert2string()
                           ));
        end
        p.record_accepted(r, cycle);
        n_recs++;
    endfunction

    function void rsp_accepted(ack_rsp r, longint unsigned cycle);
        ack_qp p;
        r.accept_cycle = cycle;
        case (r.kind)
            ack_rsp::K_ACK: n_ack++;
            ack_rsp::K_NAK: n_nak++;
            ack_rsp::K_RNR: n_rnr++;
            default: begin
                n_other++;
                return;
            end
        endcase
        p = qp(r.qpn, "response");
        if (p == null) return;
        if (!p.rts) n_drop_exp++;
        p.response_accepted(r);
    endfunction

    // ----- Job outcome (Requester ACK handling, job processing) -----
    // Outcome of a job that read snap and holds the responses rs[s .. k-1]
    function outcome_t outcome(bit [1023:0] snap, ack_rsp rs[$], int unsigned s, int unsigned k,
                               ack_rec recs[$]);
        outcome_t           o;
        bit          [23:0] ub;
        bit          [23:0] una0;
        bit          [23:0] una1;
        bit          [23:0] lim;
        bit          [15:0] sqd;
        int unsigned        nnak;
        o.mask = '0;
        o.w9   = snap[64*`OMR_CTXW_ACK+:64];
        o.w15  = snap[64*`OMR_CTXW_COUNTS+:64];
        o.nrel = 0;
        o.alt  = 1'b0;
        o.drop = snap[`OMR_CTX_STATE_LSB+:3] != `OMR_QPS_RTS;
        if (o.drop) return o;
        ub   = rs[s].ub();
        nnak = 0;
        for (int i = s; i < k; i++) begin
            if (i > s) ub = ack_qp::later(ub, rs[i].ub());
            if (rs[i].is_nak()) nnak++;
        end
        una0 = snap[`OMR_CTX_UNA_PSN_LSB+:24];
        sqd  = snap[`OMR_CTX_SQ_DONE_LSB+:16];
        lim  = snap[`OMR_CTX_NPSN_LSB+:24];
        una1 = una0;
        if (ack_qp::at_or_before(una0, ub)) begin
            while (o.nrel < recs.size() && ack_qp::at_or_before(
                recs[o.nrel].end_psn(), ub
            )) begin
                sqd = recs[o.nrel].next_idx();
                lim = ack_qp::later(lim, recs[o.nrel].end_psn());
                o.nrel++;
            end
            una1 = ack_qp::at_or_before(ub, lim) ? ub : lim;
        end
        o.alt = ack_qp::at_or_before(una0, ub) && ub != una0 && una1 == una0 && o.nrel == 0;
        if (una1 != una0 || o.nrel != 0) begin
            o.mask[`OMR_CTXW_ACK]                           = 1'b1;
            o.w9[`OMR_CTX_UNA_PSN_LSB-64*`OMR_CTXW_ACK+:24] = una1;
            o.w9[`OMR_CTX_SQ_DONE_LSB-64*`OMR_CTXW_ACK+:16] = sqd;
        end
        if (nnak != 0) begin
            o.mask[`OMR_CTXW_COUNTS] = 1'b1;
            o.w15[`OMR_CTX_NAK_COUNT_LSB-64*`OMR_CTXW_COUNTS+:32] =
                32'(o.w15[`OMR_CTX_NAK_COUNT_LSB-64*`OMR_CTXW_COUNTS+:32] + nnak);
        end
        return o;
    endfunction

    // The specification reads two ways where a job's ub is after una_psn but lim holds una_psn
    // and nothing is released: "word 9 is written when the job acknowledged new packets" (a
    // write of the unchanged word 9, and its wake) or "a job that changed nothing writes
    // nothing". Both are accepted there (o.alt) and counted (n_nochange).
    function bit same(outcome_t o, bit [15:0] mask, bit [1023:0] wdata);
        if (o.alt && mask == (o.mask | (16'd1 << `OMR_CTXW_ACK))) begin
            if (wdata[64*`OMR_CTXW_ACK+:64] != o.w9) return 1'b0;
            if (mask[`OMR_CTXW_COUNTS] && wdata[64*`OMR_CTXW_COUNTS+:64] != o.w15) return 1'b0;
            return 1'b1;
        end
        if (o.mask != mask) return 1'b0;
        if (mask[`OMR_CTXW_ACK] && wdata[64*`OMR_CTXW_ACK+:64] != o.w9) return 1'b0;
        if (mask[`OMR_CTXW_COUNTS] && wdata[64*`OMR_CTXW_COUNTS+:64] != o.w15) return 1'b0;
        return 1'b1;
    endfunction

    static function string show(outcome_t o);
        return
            $sformatf("mask %04h w9 %016h w15 %016h (%0d released)", o.mask, o.w9, o.w15, o.nrel);
    endfunction

    // ----- Context port -----
    // A read of the QP's line was accepted: the QP's previous job (if its read was answered and
    // it wrote nothing) has ended, and held at least its first unattributed response.
    function void read_accepted(int unsigned q, longint unsigned cycle);
        ack_qp    p;
        outcome_t o;
        p = qp(q, "context read");
        if (p == null) return;
        p.n_reads++;
        if (p.snap_valid && p.rts) begin
            bit ok;
            ok = 1'b0;
            for (int unsigned st = 0; st <= p.n_opt && st < p.pend.size(); st++) begin
                if (outcome(p.snap, p.pend, st, st + 1, p.recs).mask == 0) begin
                    for (int i = 0; i <= st; i++) void'(p.pend.pop_front());
                    ok = 1'b1;
                    break;
                end
            end
            if (!ok && p.pend.size() == 0) begin
                omr_log::error("ACK_JOB", $sformatf(
                               "QP %0d: context read for a new job with no response left", q));
            end else if (!ok) begin
                o = outcome(p.snap, p.pend, 0, 1, p.recs);
                omr_log::error("ACK_NO_WRITE", $sformatf(
                               "QP %0d: job ended without a write; expected %s for %s",
                               q,
                               show(
                                   o
                               ),
                               p.pend[0].convert2string()
                               ));
                void'(p.pend.pop_front());
            end
            p.n_opt = 0;
        end
        p.snap_valid = 1'b0;
    endfunction

    function void read_answered(int unsigned q, bit [1023:0] line);
        ack_qp p;
        p = qp(q, "context response");
        if (p == null) return;
        p.snap       = line;
        p.snap_valid = 1'b1;
    endfunction

    // A write was accepted (first presented in cycle first): the QP's job holds the responses
    // that reached the job table before its write-back entered the request register, at most
    // 255 (Requester ACK handling, jobs and the merge rule; stalls). A header accepted in cycle
    // t reaches the job table in cycle t + 1 at the earliest (input register) and the write-back
    // entered the request register in cycle first - 1, so only responses accepted up to cycle
    // first - 3 can be in the job; one held at the input can reach the table later.
    function void write_accepted(int unsigned q, bit [15:0] mask, bit [1023:0] wdata,
                                 longint unsigned first, longint unsigned cycle);
        ack_qp       p;
        outcome_t    o;
        outcome_t    o1;
        int unsigned k;
        int unsigned kmax;
        int unsigned k_last;
        int unsigned st;
        bit          found;
        n_writes++;
        p = qp(q, "context write");
        if (p == null) return;
        if (mask == 0 || (mask & ~16'h8200) != 0) begin
            omr_log::error("ACK_MASK", $sformatf("QP %0d: context write mask %04h", q, mask));
        end
        if (!p.snap_valid) begin
            omr_log::error("ACK_WRITE_NO_READ", $sformatf(
                           "QP %0d: context write with no answered read before it", q));
            return;
        end
        // Responses that may have reached the job table: accepted up to cycle first - 3. The
        // first ones may still belong to the QP's previous job (n_opt, below); the job holds
        // pend[st .. k-1] for the shortest run that matches the write.
        kmax = 0;
        while (kmax < p.pend.size() && p.pend[kmax].accept_cycle + 3 <= first) kmax++;
        if (kmax == 0) begin
            omr_log::error("ACK_WRITE", $sformatf(
                           "QP %0d: context write (mask %04h w9 %016h w15 %016h) with no response",
                           q,
                           mask,
                           wdata[64*`OMR_CTXW_ACK+:64],
                           wdata[64*`OMR_CTXW_COUNTS+:64]
                           ));
            p.snap_valid = 1'b0;
            return;
        end
        found = 1'b0;
        for (st = 0; st <= p.n_opt && st < kmax && !found; st++) begin
            for (k = st + 1; k <= kmax && k - st <= 255; k++) begin
                o = outcome(p.snap, p.pend, st, k, p.recs);
                if (same(o, mask, wdata)) begin
                    found = 1'b1;
                    break;
                end
            end
            if (found) break;
        end
        if (!found) begin
            string rs;
            st = 0;
            k  = kmax;
            o  = outcome(p.snap, p.pend, 0, kmax, p.recs);
            rs = "";
            for (int i = 0; i < p.pend.size() && i < 6; i++) begin
                rs = {
                    rs,
                    $sformatf(
                        " [%s, accepted in cycle %0d]",
                        p.pend[i].convert2string(),
                        p.pend[i].accept_cycle
                    )
                };
            end
            omr_log::error("ACK_WRITE", $sformatf(
                           {
                               "QP %0d: context write mask %04h w9 %016h w15 %016h; expected %s ",
                               "from ",
                               "%0d responses; read una %06h next_psn %06h sq_done %04h, ",
                               "%0d records, first end %06h; write first presented in cycle %0d;%s"
                           },
                           q,
                           mask,
                           wdata[64*`OMR_CTXW_ACK+:64],
                           wdata[64*`OMR_CTXW_COUNTS+:64],
                           show(
                               o
                           ),
                           kmax,
                           p.snap[`OMR_CTX_UNA_PSN_LSB+:24],
                           p.snap[`OMR_CTX_NPSN_LSB+:24],
                           p.snap[`OMR_CTX_SQ_DONE_LSB+:16],
                           p.recs.size(),
                           (p.recs.size() != 0) ? p.recs[0].end_psn() : 24'd0,
                           first,
                           rs
                           ));
            o.nrel  = 0;
            p.n_opt = 0;
        end else begin
            // Later responses that would not change this write may belong to it or to the
            // QP's next job (a response held at the input behind another QP's)
            k_last = k;
            while (k_last < kmax && same(
                outcome(p.snap, p.pend, st, k_last + 1, p.recs), mask, wdata
            ))
            k_last++;
            p.n_opt = k_last - k;
        end
        if (found && k - st >= 2) begin
            n_jobs_merged++;
            o1 = outcome(p.snap, p.pend, st, st + 1, p.recs);
            if (!same(o1, mask, wdata)) n_merge_effect++;
        end
        if (o.alt && mask[`OMR_CTXW_ACK]) n_nochange++;
        if (mask[`OMR_CTXW_ACK]) begin
            bit [23:0] ub;
            ub = p.pend[st].ub();
            for (int i = st + 1; i < k; i++) ub = ack_qp::later(ub, p.pend[i].ub());
            if (wdata[`OMR_CTX_UNA_PSN_LSB+:24] != ub) n_limited++;
        end
        for (int i = 0; i < k; i++) void'(p.pend.pop_front());
        for (int i = 0; i < o.nrel; i++) begin
            ack_rec r;
            r = p.recs.pop_front();
            p.n_rel++;
            n_released++;
            if (r.signaled) p.n_rel_sig++;
        end
        if (p.n_cqe > p.n_rel_sig) begin
            omr_log::error("ACK_CQE_EARLY", $sformatf(
                           "QP %0d: %0d send CQEs seen, only %0d signaled WQEs released",
                           q,
                           p.n_cqe,
                           p.n_rel_sig
                           ));
        end
        p.snap_valid = 1'b0;
        if (mask[`OMR_CTXW_ACK]) begin
            n_w9++;
            push_qpn = int'(q);
        end
    endfunction

    // ----- Outputs -----
    function void cqe_seen(int unsigned q, bit [15:0] cqn, bit [63:0] wr_id, bit [31:0] byte_len,
                           bit [7:0] op, bit [7:0] status, bit [7:0] flags, bit [15:0] wqe_idx);
        ack_qp  p;
        ack_rec r;
        string  d;
        n_cqes++;
        p = qp(q, "send CQE");
        if (p == null) return;
        if (p.sig_q.size() == 0) begin
            omr_log::error("ACK_CQE_UNEXPECTED", $sformatf(
                           "QP %0d: send CQE wr_id %h idx %04h with no signaled WQE outstanding",
                           q,
                           wr_id,
                           wqe_idx
                           ));
            return;
        end
        r = p.sig_q.pop_front();
        p.n_cqe++;
        d = "";
        if (cqn != p.scq()) d = {d, $sformatf(" cqn %04h (expected %04h)", cqn, p.scq())};
        if (wr_id != r.wr_id) d = {d, $sformatf(" wr_id %h", wr_id)};
        if (byte_len != r.byte_len) d = {d, $sformatf(" byte_len %0d", byte_len)};
        if (op != r.cqe_op()) d = {d, $sformatf(" op %0d (expected %0d)", op, r.cqe_op())};
        if (status != `OMR_CQS_SUCCESS) d = {d, $sformatf(" status %0d", status)};
        if (flags != 8'd0) d = {d, $sformatf(" flags %02h", flags)};
        if (wqe_idx != r.wqe_idx) d = {d, $sformatf(" wqe_idx %04h", wqe_idx)};
        if (d != "") begin
            omr_log::error(
                "ACK_CQE", $sformatf(
                "QP %0d: send CQE differs:%s; expected the CQE of %s", q, d, r.convert2string()));
        end
        if (!p.rts || !ack_qp::at_or_before(r.end_psn(), p.max_ub_acc)) begin
            omr_log::error(
                "ACK_CQE_UNCOVERED", $sformatf(
                "QP %0d: send CQE for a WQE no accepted response covers: %s", q, r.convert2string()
                ));
        end
    endfunction

    function void drop_seen(int unsigned q);
        ack_qp p;
        n_drops++;
        p = qp(q, "QP-state drop report");
        if (p == null) return;
        p.n_drop++;
        if (p.rts) begin
            omr_log::error("ACK_DROP", $sformatf("QP %0d in ready-to-send: drop reported", q));
        end
        if (p.pend.size() == 0) begin
            omr_log::error("ACK_DROP", $sformatf("QP %0d: drop report with no response left", q));
        end else begin
            void'(p.pend.pop_front());
        end
    endfunction

    function void wake_seen(int unsigned q, longint unsigned cycle);
        n_wakes++;
        pop_qpn = int'(q);
    endfunction

    // Apply this cycle's wake and write-back to the wake FIFO model; valid and qpn are the wake
    // stream in this cycle, which shows the FIFO's head (valid while it holds an entry)
    function void end_cycle(longint unsigned cycle, bit valid, int unsigned qpn);
        int unsigned size0;
        bit          stays;
        size0 = wfifo.size();
        if (valid != (size0 != 0) || (valid && qpn != wfifo[0].qpn)) begin
            n_wake_diff++;
            if (n_wake_diff <= 5) begin
                omr_log::error("ACK_WAKE_STREAM", $sformatf(
                               "wake valid %0d QP %0d; the wake FIFO holds %0d entries%s",
                               valid,
                               qpn,
                               size0,
                               (size0 != 0) ? $sformatf(
                                   ", head QP %0d (write-back in cycle %0d)",
                                   wfifo[0].qpn,
                                   wfifo[0].cycle
                               ) : ""
                               ));
            end
        end
        stays = (size0 > 1) || (size0 == 1 && pop_qpn < 0);
        if (push_qpn >= 0 && pop_qpn >= 0 && size0 == 1 && wfifo[0].qpn == push_qpn) begin
            n_wake_race++;
        end
        if (pop_qpn >= 0) begin
            if (size0 == 0 || wfifo[0].qpn != pop_qpn) begin
                omr_log::error("ACK_WAKE", $sformatf(
                               "wake for QP %0d: expected %s",
                               pop_qpn,
                               (size0 == 0) ? "none (every word-9 write-back's wake was sent)" :
                                   $sformatf(
                                   "QP %0d (write-back accepted in cycle %0d) first",
                                   wfifo[0].qpn,
                                   wfifo[0].cycle
                               )
                               ));
            end
        end
        if (push_qpn >= 0) begin
            if (size0 != 0 && stays && wfifo[$].qpn == push_qpn) n_wake_merged++;
            else wfifo.push_back('{int'(push_qpn), cycle});
        end
        if (pop_qpn >= 0 && size0 != 0) void'(wfifo.pop_front());
        push_qpn = -1;
        pop_qpn  = -1;
    endfunction

    // ----- End of test -----
    function void final_check(int unsigned evt_count[8]);
        int unsigned exp_rel;
        int unsigned exp_cqe;
        if (wfifo.size() != 0) begin
            omr_log::error("ACK_WAKE_LOST", $sformatf(
                           "%0d word-9 write-backs without a wake, first QP %0d (cycle %0d)",
                           wfifo.size(),
                           wfifo[0].qpn,
                           wfifo[0].cycle
                           ));
        end
        exp_rel = 0;
        exp_cqe = 0;
        foreach (qps[q]) begin
            ack_qp p;
            p = qps[q];
            if (!p.rts) begin
                if (p.pend.size() != 0 || p.n_drop != p.n_rsp) begin
                    omr_log::error("ACK_DROP_MISSING", $sformatf(
                                   "QP %0d not in ready-to-send: %0d responses, %0d drops",
                                   q,
                                   p.n_rsp,
                                   p.n_drop
                                   ));
                end
                if (p.una() != p.una_init || p.sq_done() != p.sqd_init ||
                    p.nak_count() != p.nak_init) begin
                    omr_log::error("ACK_DROP_WRITE", $sformatf(
                                   "QP %0d not in ready-to-send: acknowledgement state changed", q
                                   ));
                end
                continue;
            end
            // Responses never attributed: together they must change nothing
            if (p.pend.size() != 0) begin
                outcome_t o;
                for (int unsigned st = 0; st <= p.n_opt && st < p.pend.size(); st++) begin
                    o = outcome(p.line, p.pend, st, p.pend.size(), p.recs);
                    if (o.mask == 0) break;
                end
                if (o.mask != 0) begin
                    omr_log::error("ACK_LEFT", $sformatf(
                                   "QP %0d: %0d responses never written back; expected %s",
                                   q,
                                   p.pend.size(),
                                   show(
                                       o
                                   )
                                   ));
                end
            end
            exp_rel += p.ind_rel;
            for (int i = 0; i < p.ind_rel; i++) exp_cqe += p.all_recs[i].signaled;
            if (p.una() != p.ind_una) begin
                omr_log::error("ACK_FINAL_UNA", $sformatf(
                               "QP %0d: una_psn %06h, expected %06h", q, p.una(), p.ind_una));
            end
            if (p.sq_done() != ((p.ind_rel == 0) ? p.sqd_init : p.all_recs[p.ind_rel-1].next_idx()))
            begin
                omr_log::error("ACK_FINAL_SQ_DONE", $sformatf(
                               "QP %0d: sq_done %04h, %0d WQEs released of %0d",
                               q,
                               p.sq_done(),
                               p.ind_rel,
                               p.all_recs.size()
                               ));
            end
            if (p.nak_count() != 32'(p.nak_init + p.ind_nak)) begin
                omr_log::error("ACK_FINAL_NAK", $sformatf(
                               "QP %0d: nak_count %0d, expected %0d",
                               q,
                               p.nak_count(),
                               32'(p.nak_init + p.ind_nak)
                               ));
            end
            begin
                int unsigned sig_left;
                sig_left = 0;
                for (int i = p.ind_rel; i < p.all_recs.size(); i++) begin
                    sig_left += p.all_recs[i].signaled;
                end
                if (p.n_rel != p.ind_rel || p.n_cqe != p.n_rel_sig || p.sig_q.size() != sig_left)
                begin
                    omr_log::error("ACK_FINAL_CQE", $sformatf(
                                   {
                                       "QP %0d: %0d WQEs released by matched writes, %0d covered; ",
                                       "%0d send CQEs for %0d signaled released; ",
                                       "%0d signaled left, ",
                                       "%0d expected"
                                   },
                                   q,
                                   p.n_rel,
                                   p.ind_rel,
                                   p.n_cqe,
                                   p.n_rel_sig,
                                   p.sig_q.size(),
                                   sig_left
                                   ));
                end
            end
        end
        check_evt(evt_count[0], n_ack, "0 ACK accepted");
        check_evt(evt_count[1], n_nak, "1 NAK accepted");
        check_evt(evt_count[2], n_rnr, "2 RNR NAK accepted");
        check_evt(evt_count[3], n_drop_exp, "3 QP-state drop");
        check_evt(evt_count[4], exp_rel, "4 WQE released");
        check_evt(evt_count[5], exp_cqe, "5 send CQE requested");
        check_evt(evt_count[6], n_other, "6 other header dropped");
        if (n_drops != n_drop_exp) begin
            omr_log::error("ACK_DROP_COUNT", $sformatf(
                           "%0d QP-state drop reports, expected %0d", n_drops, n_drop_exp));
        end
    endfunction

    protected function void check_evt(int unsigned seen, int unsigned exp, string what);
        if (seen != exp) begin
            omr_log::error("ACK_EVT", $sformatf(
                           "event %s: %0d pulses, expected %0d", what, seen, exp));
        end
    endfunction
endclass
