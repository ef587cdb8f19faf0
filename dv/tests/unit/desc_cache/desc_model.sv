// desc_model: reference model of the descriptor cache's cell records (Descriptor cache
// document: records, request decisions, waiting requests, doorbell hint, refill sizing,
// landing; Architecture, "WQE response" and "Doorbell hint"), written from the documents and
// used where events are ordered (one request at a time, each refill landed before the next
// request, or a refill held on purpose). It predicts each request's answer (hit with its beats,
// hit 0, err, or a wait answered when a landing wakes it), every refill request (address,
// length, in DMA order) and which landing segments are written, dropped or carry errors.
// Cells form sets of `ways` cells (cell c is way c mod ways of set c / ways); a QP's set is
// its low QPN bits and its owner tag the QPN bits above them. Its cell is the way whose valid
// owner tag matches; without a match the victim: the lowest invalid way, else the rotating way
// if its owner has used it and no request is held in it, else the lowest way that is so, else
// the rotating way; each set has its own rotating way number, which advances by one at every
// takeover in that set (with one way the cell is the low QPN bits). A replay and a landing keep
// their cell. An invalid way is a victim only when no request is held in it.
// A QP notice ends the window of the QP's cell in any state of the record; a request waiting in
// it is woken by the notice and its replay, finding the record invalid, is answered hit 0 (no
// refill, never err); the ended window's refill segments still on their way are dropped, but
// the tail of a WQE longer than the cell whose response is under way (decided as a hit at its
// first decision) is still sent.
// One point is left open by the documents' timing: a request woken by a landing before its
// refill's last segment is decided when its replay reaches stage 2, which may be before or
// after that last segment; only the threshold refill of the replay depends on it, so the model
// decides the answer at the wake and offers that refill as optional, taken when the DMA port
// shows it next.
class desc_model extends omr_component;
    typedef enum int {
        ANS_WAIT,
        ANS_HIT,
        ANS_MISS,
        ANS_ERR
    } ans_e;
    typedef struct {
        bit valid;
        int unsigned owner;
        bit [15:0] base;
        int unsigned count;
        bit infl;
        int unsigned seq;
        bit used;
        int unsigned deny;
        bit err;
        bit waits;  // a request waits in the record (woken or not)
        bit late;  // its replay was decided at an early wake: the late threshold refill is open
    } rec_t;
    typedef struct {
        longint unsigned addr;
        int unsigned len;
        int unsigned nseg;
        int unsigned cell_idx;
        int unsigned owner;
        int unsigned seq;
        bit [15:0] first;
        bit optional;
    } refill_t;
    typedef struct {
        ans_e ans;
        int unsigned beats;
        bit direct;  // answered at its first decision, without waiting
        bit long_wqe;  // a WQE one segment longer than the cell
    } expect_t;

    localparam int unsigned SEQ_MOD = 32;
    localparam int unsigned DENY_MAX = 255;
    localparam int unsigned CREDITS = 16;
    localparam int unsigned WAIT_MAX = 16;
    int unsigned cells;
    int unsigned slots;
    int unsigned ways;
    int unsigned sets;
    int unsigned rot[];  // the rotating way of each set
    rec_t rec[];
    desc_sq osq[];  // the owner's send queue (its sq_base and sq_log), learned from requests
    desc_wreq wreq[];  // the waiting request
    bit [15:0] late_pi[];  // producer index of the replay decided at an early wake
    int unsigned thresh;
    int unsigned infl_total;  // refills issued whose last segment has not landed
    int unsigned n_waiting;
    refill_t pred[$];  // refills predicted, in DMA order, not yet seen at the DMA port
    expect_t exp_ans[int unsigned];  // answers by request id
    // Counts of the document's events and of the rules reached
    int unsigned n_takeover;
    int unsigned n_written;
    int unsigned n_dropped;
    int unsigned n_err;
    int unsigned n_denied;
    int unsigned n_restart;
    int unsigned n_long;
    int unsigned n_waits;
    int unsigned n_rewait;  // a woken request that waits again
    int unsigned n_early_wake;
    int unsigned n_err_ans;
    int unsigned n_hint_fill;
    int unsigned n_hint_none;
    int unsigned n_notice_drop;  // notices that ended their QP's window
    int unsigned n_notice_wake;  // of which woke a request waiting in the cell

    function new(string name, int unsigned cells, int unsigned slots, int unsigned ways);
        super.new(name);
        this.cells = cells;
        this.slots = slots;
        this.ways  = ways;
        this.sets  = cells / ways;
        rot        = new[sets];
        rec        = new[cells];
        osq        = new[cells];
        wreq       = new[cells];
        late_pi    = new[cells];
        reset();
    endfunction

    function void reset();
        foreach (rec[i]) begin
            rec[i].valid = 1'b0;
            rec[i].owner = 0;
            rec[i].base  = 0;
            rec[i].count = 0;
            rec[i].infl  = 1'b0;
            rec[i].seq   = 0;
            rec[i].used  = 1'b0;
            rec[i].deny  = 0;
            rec[i].err   = 1'b0;
            rec[i].waits = 1'b0;
            rec[i].late  = 1'b0;
            osq[i]       = null;
            wreq[i]      = null;
        end
        infl_total = 0;
        n_waiting  = 0;
        foreach (rot[i]) rot[i] = 0;
        pred.delete();
        exp_ans.delete();
        n_takeover    = 0;
        n_written     = 0;
        n_dropped     = 0;
        n_err         = 0;
        n_denied      = 0;
        n_restart     = 0;
        n_long        = 0;
        n_waits       = 0;
        n_rewait      = 0;
        n_early_wake  = 0;
        n_err_ans     = 0;
        n_hint_fill   = 0;
        n_hint_none   = 0;
        n_notice_drop = 0;
        n_notice_wake = 0;
    endfunction

    // The QP's owner tag
    function int unsigned own_of(int unsigned qpn);
        return qpn / sets;
    endfunction

    // The cell whose valid owner tag is the QP's, or -1
    function int owner_cell(int unsigned qpn);
        int unsigned s0;
        s0 = (qpn % sets) * ways;
        for (int unsigned w = 0; w < ways; w++) begin
            if (rec[s0+w].valid && rec[s0+w].owner == own_of(qpn)) return int'(s0 + w);
        end
        return -1;
    endfunction

    // The cell a QP's request, hint or notice is decided on: its own, else the victim (an
    // invalid way only when nothing is held in it: after a QP notice a request may still wait
    // in an invalid record)
    function int unsigned pick(int unsigned qpn);
        int unsigned s0;
        int unsigned rw;
        int          c;
        s0 = (qpn % sets) * ways;
        rw = rot[qpn%sets];
        c  = owner_cell(qpn);
        if (c >= 0) return c;
        for (int unsigned w = 0; w < ways; w++) begin
            if (!rec[s0+w].valid && !rec[s0+w].waits) return s0 + w;
        end
        if (rec[s0+rw].used && !rec[s0+rw].waits) return s0 + rw;
        for (int unsigned w = 0; w < ways; w++) begin
            if (rec[s0+w].used && !rec[s0+w].waits) return s0 + w;
        end
        return s0 + rw;
    endfunction

    // Segments the control segment says the WQE has (0 and values above 5 count as 1)
    static function int unsigned nseg_field(bit [511:0] ctrl);
        int unsigned n;
        n = int'(ctrl[31:24]);
        return (n == 0 || n > 5) ? 1 : n;
    endfunction

    // The SQ holds segments past index e: sq_pi - e nonzero and below 2^15 (an older producer
    // index gives a difference with the top bit set and starts nothing)
    static function bit sq_past(bit [15:0] sq_pi, bit [15:0] e);
        bit [15:0] d;
        d = 16'(sq_pi - e);
        return d != 0 && d[15] == 1'b0;
    endfunction

    function bit credit();
        return infl_total < CREDITS;
    endfunction

    protected function bit [15:0] wend(int unsigned c);
        return 16'(rec[c].base + 16'(rec[c].count));
    endfunction

    // The refill from the window end of cell c with the owner's ring: n = min(free slots,
    // sq_pi - e, segments to the ring end); applied at once, or offered as optional
    protected function bit size_refill(int unsigned c, bit [15:0] sq_pi, bit optional = 1'b0);
        refill_t            p;
        bit          [15:0] e;
        int unsigned        n;
        int unsigned        to_pi;
        int unsigned        to_end;
        desc_sq             sq;
        sq     = osq[c];
        e      = wend(c);
        to_pi  = int'(16'(sq_pi - e));
        to_end = sq.ring_size() - (int'(e) & (sq.ring_size() - 1));
        n      = slots - rec[c].count;
        if (to_pi < n) n = to_pi;
        if (to_end < n) n = to_end;
        if (n == 0 || !sq_past(sq_pi, e) || !credit()) return 1'b0;
        p.addr     = sq.sq_base + 64 * longint'(int'(e) & (sq.ring_size() - 1));
        p.len      = 64 * n;
        p.nseg     = n;
        p.cell_idx = c;
        p.owner    = rec[c].owner;
        p.seq      = (rec[c].seq + 1) % SEQ_MOD;
        p.first    = e;
        p.optional = optional;
        pred.push_back(p);
        if (!optional) confirm(p);
        return 1'b1;
    endfunction

    // A predicted refill issued: the record's sequence moves on and its error flag starts again
    // (err belongs to the current refill)
    function void confirm(refill_t p);
        rec[p.cell_idx].seq  = p.seq;
        rec[p.cell_idx].infl = 1'b1;
        rec[p.cell_idx].err  = 1'b0;
        infl_total++;
    endfunction

    protected function void answer(desc_wreq wr, ans_e a, int unsigned beats, bit direct,
                                   bit long_wqe = 1'b0);
        expect_t e;
        e.ans          = a;
        e.beats        = beats;
        e.direct       = direct;
        e.long_wqe     = long_wqe;
        exp_ans[wr.id] = e;
        if (a == ANS_ERR) n_err_ans++;
    endfunction

    protected function void wait_in(int unsigned c, desc_wreq wr, bit replay);
        if (n_waiting >= WAIT_MAX) begin
            answer(wr, ANS_MISS, 1, !replay);
            return;
        end
        rec[c].waits = 1'b1;
        wreq[c]      = wr;
        n_waiting++;
        n_waits++;
        if (replay) n_rewait++;
        answer(wr, ANS_WAIT, 0, 1'b0);
    endfunction

    // The WQE at idx is all in the window of cell c
    protected function bit all_in(int unsigned c, bit [15:0] idx, desc_sq sq);
        int unsigned off;
        off = int'(16'(idx - rec[c].base));
        return rec[c].valid && off < rec[c].count && off + nseg_field(
            sq.expected(idx)
        ) <= rec[c].count;
    endfunction

    // A request (new, or the replay of a woken one, in the cell it waited in) decided in stage 2;
    // fixed: a new request decided on cell c_replay, chosen before an event of its own cycle
    protected function void decide(desc_wreq wr, bit replay, int unsigned c_replay = 0,
                                   bit fixed = 1'b0);
        int unsigned        c;
        int unsigned        own;
        int unsigned        off;
        int unsigned        need;
        bit          [15:0] idx;
        bit          [15:0] sq_pi;
        desc_sq             sq;
        sq    = wr.sq;
        idx   = wr.idx;
        sq_pi = wr.sq_pi;
        c     = (replay || fixed) ? c_replay : pick(sq.qpn);
        own   = own_of(sq.qpn);
        if (replay) begin
            rec[c].waits = 1'b0;
            wreq[c]      = null;
            n_waiting--;
        end
        if (!(rec[c].valid && rec[c].owner == own)) begin
            // another QP owns the cell; a replay never takes it
            if (!replay && (!rec[c].valid || rec[c].used || rec[c].deny >= DENY_MAX) &&
                !rec[c].waits && credit() && sq_past(
                    sq_pi, idx
                )) begin
                rec[c].valid = 1'b1;
                rec[c].owner = own;
                rec[c].base  = idx;
                rec[c].count = 0;
                rec[c].used  = 1'b0;
                rec[c].deny  = 0;
                rec[c].infl  = 1'b0;
                rec[c].err   = 1'b0;
                rec[c].late  = 1'b0;
                osq[c]       = sq;
                n_takeover++;
                rot[c/ways] = (rot[c/ways] + 1) % ways;
                void'(size_refill(c, sq_pi));
                wait_in(c, wr, replay);
            end else begin
                if (!replay && rec[c].valid) begin
                    if (rec[c].deny < DENY_MAX) rec[c].deny++;
                    n_denied++;
                end
                answer(wr, ANS_MISS, 1, !replay);
            end
            return;
        end
        if (!replay && rec[c].waits) begin
            // a second request of the QP while one waits
            answer(wr, ANS_MISS, 1, 1'b1);
            return;
        end
        osq[c] = sq;
        if (replay && rec[c].err && !rec[c].infl && !all_in(c, idx, sq)) begin
            // the refill it waited for failed: answered once with err, not refetched
            rec[c].err = 1'b0;
            answer(wr, ANS_ERR, 1, 1'b0);
            return;
        end
        off = int'(16'(idx - rec[c].base));
        if (off < rec[c].count) begin
            need         = nseg_field(sq.expected(idx));
            // the owner is back inside its window: the bound on refusals starts again
            rec[c].deny  = 0;
            rec[c].base  = idx;
            rec[c].count = rec[c].count - off;
            if (need <= rec[c].count) begin
                rec[c].used = 1'b1;
                answer(wr, ANS_HIT, need, !replay);
                if (rec[c].count < thresh && !rec[c].infl && rec[c].count < slots) begin
                    void'(size_refill(c, sq_pi));
                end
            end else if (need > slots && rec[c].count == slots &&
                         int'(16'(sq_pi - idx)) >= need) begin
                // A WQE longer than the cell: the cell's segments, then the window restarts
                // after them with a refill whose first segment is the WQE's last one
                if (!credit()) begin
                    answer(wr, ANS_MISS, 1, !replay);
                    return;
                end
                rec[c].used  = 1'b1;
                rec[c].base  = 16'(idx + 16'(slots));
                rec[c].count = 0;
                n_long++;
                void'(size_refill(c, sq_pi));
                answer(wr, ANS_HIT, need, !replay, 1'b1);
            end else if (rec[c].infl) begin
                wait_in(c, wr, replay);
            end else if (rec[c].count < slots && int'(16'(sq_pi - idx)) >= need && size_refill(
                    c, sq_pi
                )) begin
                wait_in(c, wr, replay);
            end else begin
                answer(wr, ANS_MISS, 1, !replay);
            end
        end else if (rec[c].infl && off < slots) begin
            // the refill on its way brings it
            wait_in(c, wr, replay);
        end else if (credit() && sq_past(sq_pi, idx)) begin
            rec[c].base  = idx;
            rec[c].count = 0;
            rec[c].deny  = 0;
            rec[c].late  = 1'b0;
            n_restart++;
            void'(size_refill(c, sq_pi));
            wait_in(c, wr, replay);
        end else begin
            answer(wr, ANS_MISS, 1, !replay);
        end
    endfunction

    // A new WQE request
    function void request(desc_wreq wr);
        decide(wr, 1'b0);
    endfunction

    // A new WQE request decided on cell c, the cell choice of its stage 1 cycle (the copies show
    // the record writes of earlier cycles only, so a notice in stage 2 in that cycle is not seen)
    function void request_in(desc_wreq wr, int unsigned c);
        decide(wr, 1'b0, c, 1'b1);
    endfunction

    function bit waiting(desc_wreq wr);
        return !exp_ans.exists(wr.id) || exp_ans[wr.id].ans == ANS_WAIT;
    endfunction

    // A doorbell hint: the owner's refill past the window end when nothing is in flight
    function bit hint(int unsigned qpn, bit [15:0] sq_pi);
        int unsigned c;
        c = pick(qpn);
        if (rec[c].valid && rec[c].owner == own_of(
                qpn
            ) && !rec[c].infl && osq[c] != null && rec[c].count < slots && size_refill(
                c, sq_pi
            )) begin
            rec[c].late = 1'b0;
            n_hint_fill++;
            return 1'b1;
        end
        n_hint_none++;
        return 1'b0;
    endfunction

    // A QP notice (any write of the QP's context word 0): the window of the QP's cell ends,
    // whatever the record's state (valid, infl, err, used, count and deny cleared), so its
    // refill segments still on their way find the record invalid and are dropped. A request
    // waiting in the cell stays held; the notice wakes it (no landing of the dropped refill
    // would) and its replay, decided here, finds the record invalid: hit 0, no refill, never
    // err. Returns whether a window was ended.
    function bit notice(int unsigned qpn);
        int c;
        c = owner_cell(qpn);
        if (c < 0) return 1'b0;
        rec[c].valid = 1'b0;
        rec[c].infl  = 1'b0;
        rec[c].err   = 1'b0;
        rec[c].used  = 1'b0;
        rec[c].count = 0;
        rec[c].deny  = 0;
        rec[c].late  = 1'b0;
        osq[c]       = null;
        n_notice_drop++;
        if (rec[c].waits && wreq[c] != null) begin
            n_notice_wake++;
            decide(wreq[c], 1'b1, c);
        end
        return 1'b1;
    endfunction

    // A landed refill segment: written when the record still has its owner and sequence and it
    // is the window's next segment; an error segment is not written and marks the record; the
    // refill's last segment ends the refill in flight. A landing that completes the waiting WQE,
    // or the current refill's last segment, wakes the waiting request, whose replay is then
    // decided.
    function void land(refill_t p, int unsigned k, bit err);
        bit                 match;
        bit                 last;
        int unsigned        c;
        bit          [15:0] idx;
        c     = p.cell_idx;
        idx   = 16'(p.first + 16'(k));
        last  = (k + 1 == p.nseg);
        match = rec[c].valid && rec[c].owner == p.owner && rec[c].seq == p.seq;
        if (err) begin
            n_err++;
            if (match) rec[c].err = 1'b1;
        end else if (match && idx == wend(c) && rec[c].count < slots) begin
            rec[c].count++;
            n_written++;
        end else begin
            n_dropped++;
        end
        if (last) infl_total--;
        if (last && match) begin
            rec[c].infl = 1'b0;
            // the replay decided at an early wake may come after this segment: its threshold
            // refill is then issued
            if (rec[c].late) begin
                rec[c].late = 1'b0;
                if (rec[c].count < thresh && rec[c].count < slots && rec[c].valid &&
                    osq[c] != null) begin
                    void'(size_refill(c, late_pi[c], 1'b1));
                end
            end
        end
        if (match && rec[c].waits && wreq[c] != null) begin
            if (all_in(c, wreq[c].idx, wreq[c].sq) || last) begin
                desc_wreq wr;
                wr = wreq[c];
                if (!last) begin
                    n_early_wake++;
                    late_pi[c] = wr.sq_pi;
                end
                decide(wr, 1'b1, c);
                if (!last && exp_ans[wr.id].ans == ANS_HIT) rec[c].late = 1'b1;
            end
        end
    endfunction
endclass
