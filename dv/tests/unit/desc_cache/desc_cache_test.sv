// desc_cache_test: unit test of omr_desc_cache (Descriptor cache document; Architecture,
// "WQE response" and "Doorbell hint"; requirements: descriptor cache). The segmenter side
// (desc_seg_drv) asks for WQEs of QPs whose send queues (desc_sq) firmware fills and hints; the
// DMA read client (desc_dma) answers refills from the rings. QPs are chosen so that more share
// each set than it has cells (QPN = set + k x sets). Phases:
//   ordered - one request at a time: the reference model (desc_model) predicts every answer
//             (hit at once, hit after waiting for the landing, hit 0, err), every refill request
//             (address, length or none, in DMA order, a woken request's second refill included),
//             the cell each request takes and the counter events; random WQE sizes (0..16 SGEs;
//             in boot-25g a 5-segment WQE is one longer than the cell), thresholds, DMA errors,
//             doorbell hints (current, stale, for QPs that own no cell), takeovers;
//   hint    - prefetch: a hint fills the owner's cell and the next request is a hit without
//             waiting, at the hit latency; a stale producer index and a hint of a QP that owns
//             no cell start nothing; a request for the first WQE of a hint's refill still on its
//             way waits for the landing and is answered then, with no refill of its own;
//   error   - a refill error answered once with err, not refetched, the next request refetches;
//   deny    - a set whose every cell holds a waiting request: another QP of the set is refused
//             past the bound of 255 and takes no cell; then the bound itself: with every cell of
//             the set owned by a QP whose refill failed (unused), a QP refused 255 times takes a
//             cell on its 256th request;
//   race    - QP A's refill is held in the DMA model while QP B of the same set takes A's cell
//             over and waits (with one way A asks again and is answered hit 0, not lost); A's
//             data then returns and is dropped, B is answered with its own data; A then takes a
//             cell back and is answered with its own; the run fails unless the race is reached
//             (B's refill accepted behind A's before A's data);
//   credit  - (enclosure-100g) 16 requests wait in 16 cells with the 16 refill credits in use: a
//             17th that needs a refill is answered hit 0 at once, a hit of another cell passes
//             them, then all 16 are answered with their data;
//   notice  - a QP created again (notice) with new WQEs at the same SQ indices is answered with
//             them after a refill, never from its predecessor's window; a notice while a request
//             waits in the cell for a refill held in the DMA model ends the window: the request
//             is answered hit 0 before the refill returns, the refill's segments are dropped
//             and the new life's request is answered with its new WQE; a notice in the cycle
//             after a new request of the QP is accepted (the notice served while that request
//             takes a cell), and one or two cycles later: the request is answered hit 0; with
//             more than one way, the same with the notice of another QP of the set driven two
//             cycles earlier, which ends a cell that the request's cell choice does not see yet
//             and the notice's would give; in boot-25g a notice while a WQE longer than the cell
//             waits for its tail segment (held): the response completes with the tail, which is
//             not written into the cell;
//   wide    - as many QPs as cells, several per set with QPNs equal in their low cell-index bits:
//             after each took a cell, every doorbell hint refills and every request is a hit
//             without waiting or a refill of its own; then 1,024 QPs (all 64 in boot-25g) in
//             turn, a hint before each request: every request takes over a used cell and waits
//             for one refill, none is refused;
//   random  - requests of many QPs in flight with hints, DMA latency 20..200 (then 20..600),
//             backpressure on every stream, DMA errors: every hit is checked against the send
//             queue, every refill against the rings, every request answered, every QP drains;
//             answers out of request order and waiting requests passed by hits of other sets
//             are counted and required; refills of two QPs of one set in flight counted; then
//             the same over the 1,024 QPs of the wide phase with a hint at every doorbell and up
//             to 16 requests in flight (the segmenter's turns);
//   reset   - a reset under random traffic, then random traffic again.
// With +phase=cwait only the credit wait phase runs (enclosure-100g; boot-25g's 8 cells cannot
// hold all 16 refill credits with a cell left free for another QP's request):
//   cwait   - 16 doorbell-hint refills held in the DMA model use every refill credit, and no
//             request waits; then 17 QPs of other sets ask for WQEs that need a refill (takeovers
//             of invalid cells): the first 16 wait for a credit (no answer, no refill), the 17th
//             finds the 16 waiting places full and is answered hit 0; once the held refills
//             return, each freed credit starts the refill of the oldest waiting request (refill
//             order at the DMA port is the order the requests began to wait), and each of the 16
//             is answered once, a hit with its WQE (the send queue's contents); then, with the
//             credits held again, a request waiting for a credit across its QP's notice is not
//             answered until the credits come back, then answered hit 0 without a refill.
// Expected values come from the send queues and the reference model, never from the design.
class desc_cache_test #(
    int DATA_W = 512
) extends omr_test;
    localparam longint unsigned SQ_REGION = 64'h0000_0000_4000_0000;
    // cycles a QP with work may go without a WQE handed in the random phases (eight times as
    // long in the many-QP phase: its QPs are drawn at random among 1,024, or 64 over 8 cells in
    // boot-25g, where most requests find their cell held and are answered hit 0)
    localparam longint unsigned STARVE_LIMIT = 40000;
    protected longint unsigned starve_limit = STARVE_LIMIT;
    localparam longint unsigned ANSWER_LIMIT = 20000;  // cycles a request may stay unanswered
    localparam int unsigned HIT_LATENCY = 2;  // request to first beat (Descriptor cache document)
    localparam int unsigned HINT_LATENCY = 4;  // hint to refill request at the DMA port (same)
    localparam int unsigned BPS = 64 / (DATA_W / 8);  // beats per segment

    virtual tb_desc_if #(.DATA_W(DATA_W)) vif;
    int unsigned num_qp;
    int unsigned cells;
    int unsigned slots;
    int unsigned ways;
    int unsigned sets;
    desc_sq sq[$];
    desc_sq by_qpn[int unsigned];
    desc_dma #(DATA_W) dma;
    desc_seg_drv #(DATA_W) drv;
    desc_model model;
    longint unsigned cycle;
    int unsigned n_evt[8];
    // Ordered mode: refills seen at the DMA port matched to the model's predictions
    typedef struct {
        desc_model::refill_t p;
        desc_refill r;
        int unsigned landed;
    } landing_t;
    protected bit ordered_on;
    protected int unsigned n_matched;
    protected landing_t to_land[$];
    // Doorbell hints to drive, one per cycle
    typedef struct {
        int unsigned qpn;
        bit [15:0]   sq_pi;
    } hint_t;
    protected hint_t hint_q[$];
    protected int unsigned notice_q[$];  // QP notices to drive, one per cycle
    // Random phase state
    protected bit random_on;
    protected bit busy[int unsigned];
    protected longint unsigned retry_at[int unsigned];
    protected int unsigned post_left;
    protected int unsigned max_out;
    protected int unsigned consume_pct;
    protected int unsigned hint_pct;
    int unsigned n_model_checked;
    int unsigned n_race_directed;
    int unsigned n_prefetch_hit;
    int unsigned n_wait_infl;  // requests that waited for a refill in flight and were answered
    int unsigned n_notice_checked;  // QPs created again answered with their new WQEs
    int unsigned n_notice_woken;  // waiting requests a notice woke, answered hit 0
    int unsigned n_notice_same;  // notices served while their QP's new request took a cell
    int unsigned n_notice_later;  // notices one or two cycles after such a request
    int unsigned n_notice_tail;  // WQEs longer than the cell completed across a notice
    longint unsigned notice_cycle;  // the cycles the last two notices were driven
    longint unsigned notice_prev;
    int unsigned n_notice_stale;  // same, with a notice of another QP of the set just before
    desc_sq wide[$];  // the QPs of the many-QP phases
    int unsigned n_hints;
    int unsigned max_hit_lat;
    longint unsigned last_hint_cycle;
    int unsigned max_hint_lat;
    int unsigned n_late_taken;  // optional refills of replays decided after the last landing
    int unsigned n_late_passed;  // optional refills not issued (the replay came earlier)
    protected bit only_cwait;  // +phase=cwait: the credit wait phase alone

    function new(virtual omr_clk_if ci, virtual tb_desc_if #(.DATA_W(DATA_W)) vif,
                 int unsigned num_qp, int unsigned cells, int unsigned slots, int unsigned ways);
        super.new("desc_cache_test", ci, 8000000);
        this.vif    = vif;
        this.num_qp = num_qp;
        this.cells  = cells;
        this.slots  = slots;
        this.ways   = ways;
        this.sets   = cells / ways;
        env         = new("env");
        dma         = new("dma", vif, sets, slots);
        drv         = new("drv", vif, slots, sets);
        drv.dma     = dma;
        model       = new("model", cells, slots, ways);
        cycle       = 0;
        foreach (n_evt[i]) n_evt[i] = 0;
        ordered_on       = 1'b0;
        n_matched        = 0;
        random_on        = 1'b0;
        post_left        = 0;
        max_out          = 4;
        consume_pct      = 85;
        hint_pct         = 0;
        n_model_checked  = 0;
        n_race_directed  = 0;
        n_prefetch_hit   = 0;
        n_wait_infl      = 0;
        n_notice_checked = 0;
        n_notice_woken   = 0;
        n_notice_same    = 0;
        n_notice_later   = 0;
        n_notice_tail    = 0;
        n_notice_stale   = 0;
        notice_prev      = 0;
        notice_cycle     = 0;
        n_hints          = 0;
        max_hit_lat      = 0;
        n_late_taken     = 0;
        max_hint_lat     = 0;
        last_hint_cycle  = 0;
        n_late_passed    = 0;
        only_cwait       = 1'b0;
        build_queues();
    endfunction

    // ways + 2 QPs on each of the first six sets (QPN = set + k x sets: more QPs than the set
    // has cells), one QP alone on each of the next sets up to 20 (enclosure-100g) or 8 (boot-25g
    // direct-mapped), so that refills of many cells are in flight at once; rings of 16 to 128
    // segments (small rings wrap often and put refills against the ring end)
    protected function void build_queues();
        int unsigned c_used;
        c_used = (sets > 20) ? 20 : ((sets > 8) ? 8 : sets);
        for (int unsigned c = 0; c < c_used; c++) begin
            int unsigned nq;
            nq = (c < 6) ? ways + 2 : 1;
            for (int unsigned k = 0; k < nq; k++) begin
                void'(make_sq(c + k * sets));
            end
        end
    endfunction

    // The send queue of a QP, made if the test has none yet
    protected function desc_sq make_sq(int unsigned q, bit listed = 1'b1);
        desc_sq s;
        if (by_qpn.exists(q)) return by_qpn[q];
        s = new($sformatf("sq%0d", q), q, SQ_REGION + 64'(q) * 64'h10_0000, rng.range(4, 7));
        if (listed) sq.push_back(s);
        by_qpn[q]  = s;
        dma.sqs[q] = s;
        return s;
    endfunction

    // ----- Per-cycle activity: monitors, model, traffic, then drives -----
    protected task tick();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            dma.cycle = cycle;
            drv.cycle = cycle;
            dma.sample();
            drv.sample();
            if (!vif.rst) begin
                for (int b = 0; b < 8; b++) if (vif.evt[b]) n_evt[b]++;
            end
            if (ordered_on) ordered_sync();
            if (random_on) random_step();
            drive_hint();
            drive_notice();
            dma.drive();
            drv.drive();
        end
    endtask

    protected function void drive_hint();
        if (vif.rst || hint_q.size() == 0) begin
            vif.hint_valid <= 1'b0;
            return;
        end
        begin
            hint_t h;
            h               = hint_q.pop_front();
            last_hint_cycle = cycle;
            vif.hint_valid <= 1'b1;
            vif.hint_qpn   <= 16'(h.qpn);
            vif.hint_sq_pi <= h.sq_pi;
            n_hints++;
        end
    endfunction

    protected function void drive_notice();
        if (vif.rst || notice_q.size() == 0) begin
            vif.qp_new_valid <= 1'b0;
            return;
        end
        notice_prev  = notice_cycle;
        notice_cycle = cycle;
        vif.qp_new_valid <= 1'b1;
        vif.qp_new_qpn   <= 16'(notice_q.pop_front());
    endfunction

    protected function void send_hint(int unsigned qpn, bit [15:0] sq_pi);
        hint_t h;
        h.qpn   = qpn;
        h.sq_pi = sq_pi;
        hint_q.push_back(h);
    endfunction

    // ----- Firmware -----
    protected function int unsigned rand_nsge();
        int unsigned p;
        p = rng.range(0, 99);
        if (p < 45) return rng.range(0, 2);  // one segment
        if (p < 85) return rng.range(3, 14);  // two to four segments
        return rng.range(15, 16);  // five segments
    endfunction

    protected function void post_some(desc_sq s, int unsigned n);
        for (int unsigned i = 0; i < n; i++) begin
            if (rng.percent(3)) void'(s.post(1, rng.range(6, 9)));  // nseg field out of range
            else void'(s.post(rand_nsge()));
        end
    endfunction

    // ----- Ordered mode: checked against the model -----
    protected task wait_quiet();
        int unsigned quiet;
        int unsigned n0;
        quiet = 0;
        n0    = dma.n_req;
        while (quiet < 40) begin
            @(posedge clk_vif.clk);
            if (vif.rd_req_valid || vif.rsp_valid || dma.n_req != n0 ||
                !(dma.hold || dma.idle()) || hint_q.size() != 0 || notice_q.size() != 0) begin
                quiet = 0;
                n0    = dma.n_req;
            end else begin
                quiet++;
            end
        end
    endtask

    // Each cycle: refills newly seen at the DMA port against the model's predictions (an
    // optional prediction that does not come is passed over), then the landings, segment by
    // segment in DMA order, as their data is delivered
    protected function void ordered_sync();
        while (n_matched < dma.all.size()) begin
            desc_refill a;
            a = dma.all[n_matched];
            n_matched++;
            while (model.pred.size() != 0 && model.pred[0].optional &&
                   (model.pred[0].addr != a.addr || model.pred[0].len != a.len)) begin
                void'(model.pred.pop_front());
                n_late_passed++;
            end
            if (model.pred.size() == 0) begin
                omr_log::error("DESC_MODEL_REFILL", $sformatf(
                               "%s: the model expects no refill", a.convert2string()));
            end else begin
                landing_t l;
                l.p      = model.pred.pop_front();
                l.r      = a;
                l.landed = 0;
                if (l.p.optional) begin
                    model.confirm(l.p);
                    n_late_taken++;
                end
                if (a.addr != l.p.addr || a.len != l.p.len) begin
                    omr_log::error("DESC_MODEL_REFILL", $sformatf(
                                   "%s, model expects addr 0x%012h len %0d",
                                   a.convert2string(),
                                   l.p.addr,
                                   l.p.len
                                   ));
                end
                to_land.push_back(l);
            end
        end
        while (to_land.size() != 0) begin
            while (to_land[0].landed < to_land[0].r.nseg &&
                   to_land[0].r.beats_sent >= (to_land[0].landed + 1) * BPS) begin
                model.land(to_land[0].p, to_land[0].landed,
                           to_land[0].r.seg_err[to_land[0].landed]);
                to_land[0].landed++;
            end
            if (to_land[0].landed < to_land[0].r.nseg) break;
            void'(to_land.pop_front());
        end
    endfunction

    // Refills the model predicted that never came (optional ones are dropped)
    protected function void check_no_pending(string where);
        while (model.pred.size() != 0) begin
            desc_model::refill_t p;
            p = model.pred.pop_front();
            if (p.optional) n_late_passed++;
            else begin
                omr_log::error(
                    "DESC_MODEL_REFILL", $sformatf(
                    "%s: refill addr 0x%012h len %0d expected, not issued", where, p.addr, p.len));
            end
        end
    endfunction

    protected function void check_answer(desc_wreq r);
        desc_model::expect_t e;
        bit                  bad;
        n_model_checked++;
        if (model.waiting(r)) begin
            omr_log::error("DESC_MODEL_HIT", $sformatf(
                           "%s: answered hit=%0d err=%0d, the model still has it waiting",
                           r.convert2string(),
                           r.hit,
                           r.err
                           ));
            return;
        end
        e   = model.exp_ans[r.id];
        bad = 1'b0;
        case (e.ans)
            desc_model::ANS_HIT: bad = !r.hit || r.err || r.beats != e.beats;
            desc_model::ANS_MISS: bad = r.hit || r.err || r.beats != 1;
            default: bad = r.hit || !r.err || r.beats != 1;
        endcase
        if (bad) begin
            omr_log::error("DESC_MODEL_HIT", $sformatf(
                           "%s: hit=%0d err=%0d with %0d beats, model expects %s with %0d%s",
                           r.convert2string(),
                           r.hit,
                           r.err,
                           r.beats,
                           e.ans.name(),
                           e.beats,
                           e.direct ? "" : " (after waiting)"
                           ));
        end
        // a hit at its first decision is answered at the hit latency (no wait, no refill)
        if (e.ans == desc_model::ANS_HIT && e.direct && r.presented) begin
            int unsigned lat;
            lat = int'(r.first_cycle - r.acc_cycle);
            if (lat > max_hit_lat) max_hit_lat = lat;
            if (lat > HIT_LATENCY) begin
                omr_log::error("DESC_HIT_LATENCY", $sformatf(
                               "%s: hit answered %0d cycles after acceptance, expected %0d",
                               r.convert2string(),
                               lat,
                               HIT_LATENCY
                               ));
            end
        end
    endfunction

    // Start a request without waiting for its answer
    protected function desc_wreq issue_req(desc_sq s);
        desc_wreq r;
        r = new(s, s.ci);
        model.request(r);
        drv.todo.push_back(r);
        omr_log::debug("DESC_REQ", $sformatf(
                       "%s: model %s",
                       r.convert2string(),
                       model.waiting(
                           r
                       ) ? "waits" : model.exp_ans[r.id].ans.name()
                       ));
        return r;
    endfunction

    protected task wait_done(desc_wreq r, string where);
        longint unsigned t0;
        t0 = cycle;
        while (!r.done && cycle - t0 < ANSWER_LIMIT) @(posedge clk_vif.clk);
        if (!r.done) begin
            omr_log::error("DESC_RSP_LOST", $sformatf(
                           "%s: %s not answered in %0d cycles (%s)",
                           where,
                           r.convert2string(),
                           ANSWER_LIMIT,
                           drv.state()
                           ));
        end
    endtask

    // One request for the WQE at the QP's consumer index, answered and checked
    protected task ordered_req(desc_sq s, output desc_wreq r, input int unsigned cpct = 85);
        r = issue_req(s);
        wait_done(r, "ordered");
        wait_quiet();
        check_answer(r);
        check_no_pending(r.convert2string());
        if (r.hit && rng.percent(cpct)) s.consume(cycle);
    endtask

    // A doorbell hint, checked against the model; returns whether a refill was issued
    protected task ordered_hint(int unsigned qpn, bit [15:0] sq_pi, output bit filled);
        int unsigned n0;
        bit          exp;
        n0  = dma.n_req;
        exp = model.hint(qpn, sq_pi);
        send_hint(qpn, sq_pi);
        wait_quiet();
        check_no_pending($sformatf("hint QP %0d sq_pi %0d", qpn, sq_pi));
        filled = (dma.n_req != n0);
        // hint seen by the cache (the cycle after it is driven) to the refill request accepted
        // (the DMA model is always ready in ordered mode)
        if (filled && dma.ready_pct >= 100) begin
            int unsigned lat;
            lat = int'(dma.all[n0].acc_cycle - (last_hint_cycle + 1));
            if (lat > max_hint_lat) max_hint_lat = lat;
            if (lat > HINT_LATENCY) begin
                omr_log::error("DESC_HINT_LATENCY", $sformatf(
                               "hint QP %0d: refill request %0d cycles after it, expected %0d",
                               qpn,
                               lat,
                               HINT_LATENCY
                               ));
            end
        end
        if (filled != exp) begin
            omr_log::error("DESC_HINT", $sformatf(
                           "hint QP %0d sq_pi %0d: %0d refills, model expects %0d",
                           qpn,
                           sq_pi,
                           dma.n_req - n0,
                           exp
                           ));
        end
    endtask

    protected function void check_events(
        string where, int unsigned e0[8], int unsigned req0, int unsigned hit0, int unsigned miss0,
        int unsigned rf0, int unsigned to0, int unsigned wr0, int unsigned dr0, int unsigned er0);
        int unsigned got[8];
        int unsigned exp[8];
        for (int b = 0; b < 8; b++) got[b] = n_evt[b] - e0[b];
        exp[0] = drv.n_req - req0;
        exp[1] = drv.n_hit - hit0;
        exp[2] = drv.n_miss - miss0;
        exp[3] = model.n_takeover - to0;
        exp[4] = dma.n_req - rf0;
        exp[5] = model.n_written - wr0;
        exp[6] = model.n_dropped - dr0;
        exp[7] = model.n_err - er0;
        foreach (exp[b]) begin
            if (got[b] != exp[b]) begin
                omr_log::error(
                    "DESC_EVT", $sformatf(
                    "%s: event %0d counted %0d times, expected %0d", where, b, got[b], exp[b]));
            end
        end
    endfunction

    protected task phase_ordered(int unsigned n);
        int unsigned e0[8];
        int unsigned req0, hit0, miss0, rf0, to0, wr0, dr0, er0, w0, ew0, rw0, ea0, hf0, hn0;
        desc_wreq r;
        bit       filled;
        e0            = n_evt;
        req0          = drv.n_req;
        hit0          = drv.n_hit;
        miss0         = drv.n_miss;
        rf0           = dma.n_req;
        to0           = model.n_takeover;
        wr0           = model.n_written;
        dr0           = model.n_dropped;
        er0           = model.n_err;
        w0            = model.n_waits;
        ew0           = model.n_early_wake;
        rw0           = model.n_rewait;
        ea0           = model.n_err_ans;
        hf0           = model.n_hint_fill;
        hn0           = model.n_hint_none;
        dma.ready_pct = 100;
        dma.beat_pct  = 100;
        dma.lat_min   = 5;
        dma.lat_max   = 30;
        dma.err_ppm   = 30000;
        drv.ready_pct = 70;
        for (int unsigned i = 0; i < n; i++) begin
            desc_sq s;
            if (i % 50 == 0) begin
                model.thresh = rng.range(1, slots + 1);
                vif.thresh <= 4'(model.thresh);
                @(posedge clk_vif.clk);
            end
            s = sq[rng.range(0, sq.size()-1)];
            if (s.pending_segs() < 2 * slots) begin
                post_some(s, rng.range(1, 4));
                // the doorbell's hint: current, or (rarely) an older producer index
                if (rng.percent(40)) ordered_hint(s.qpn, s.sq_pi, filled);
                else if (rng.percent(8))
                    ordered_hint(s.qpn, 16'(s.sq_pi - 16'(rng.range(1, 3))), filled);
            end
            if (s.pending_segs() == 0) continue;
            ordered_req(s, r);
        end
        dma.err_ppm = 0;
        check_events("ordered", e0, req0, hit0, miss0, rf0, to0, wr0, dr0, er0);
        omr_log::info("DESC_PHASE", $sformatf(
                      {
                          "ordered: %0d requests, %0d hits, %0d takeovers, %0d refused, ",
                          "%0d waited (%0d woken early, %0d waited again), %0d err answers, ",
                          "hints %0d filled %0d not, %0d segments written, %0d dropped, ",
                          "%0d with errors; replays woken early: %0d late threshold refills ",
                          "issued, %0d not"
                      },
                      drv.n_req - req0,
                      drv.n_hit - hit0,
                      model.n_takeover - to0,
                      model.n_denied,
                      model.n_waits - w0,
                      model.n_early_wake - ew0,
                      model.n_rewait - rw0,
                      model.n_err_ans - ea0,
                      model.n_hint_fill - hf0,
                      model.n_hint_none - hn0,
                      model.n_written - wr0,
                      model.n_dropped - dr0,
                      model.n_err - er0,
                      n_late_taken,
                      n_late_passed
                      ));
        if (model.n_waits == w0 || model.n_rewait == rw0 || model.n_err_ans == ea0 ||
            model.n_hint_fill == hf0) begin
            omr_log::error("DESC_NOT_REACHED", $sformatf(
                           "ordered: waits %0d, waits again %0d, err answers %0d, hint fills %0d",
                           model.n_waits - w0,
                           model.n_rewait - rw0,
                           model.n_err_ans - ea0,
                           model.n_hint_fill - hf0
                           ));
        end
    endtask

    // Requests for the QP's next WQE until one hits (a refused QP takes the cell after at most
    // 255 refusals); returns the number of requests
    protected task own_cell(desc_sq s, output int unsigned n, input int unsigned cpct = 0);
        desc_wreq r;
        n = 0;
        do begin
            ordered_req(s, r, cpct);
            n++;
        end while (!r.hit && n < 300);
        if (!r.hit)
            omr_log::error("DESC_NO_HIT", $sformatf("QP %0d: no hit in %0d requests", s.qpn, n));
    endtask

    // A QP starts over on single-segment WQEs at its producer index, owns its cell with them
    // and has used it
    protected task fresh_owner(desc_sq s, int unsigned nwqe);
        int unsigned n;
        s.ci = s.sq_pi;
        for (int unsigned i = 0; i < nwqe; i++) void'(s.post(1));
        own_cell(s, n);
    endtask

    // Prefetch from doorbell hints
    protected task phase_hint();
        desc_sq             a;
        desc_wreq           r;
        bit                 filled;
        bit          [15:0] pi_prev;
        bit          [15:0] pi_hold;
        int unsigned        n0;
        int unsigned        n_hint_infl;
        n_hint_infl  = 0;
        dma.err_ppm  = 0;
        model.thresh = 1;
        vif.thresh <= 4'd1;
        for (int unsigned k = 0; k < 4; k++) begin
            a = by_qpn[3+(k%2)];
            // a owns the cell; its one WQE handed, nothing more posted
            fresh_owner(a, 1);
            a.consume(cycle);
            // the doorbell of two new WQEs: the hint fills the cell ...
            void'(a.post(1));
            pi_prev = a.sq_pi;
            void'(a.post(rng.range(0, 6)));
            ordered_hint(a.qpn, a.sq_pi, filled);
            if (!filled)
                omr_log::error("DESC_HINT", $sformatf("QP %0d: hint started no refill", a.qpn));
            // ... and the request is a hit without waiting (no refill between)
            n0 = dma.n_req;
            ordered_req(a, r, 100);
            if (!r.hit || dma.n_req != n0 || !model.exp_ans[r.id].direct) begin
                omr_log::error("DESC_PREFETCH", $sformatf(
                               "%s: hit=%0d after %0d refills, model direct=%0d",
                               r.convert2string(),
                               r.hit,
                               dma.n_req - n0,
                               model.exp_ans[r.id].direct
                               ));
            end else begin
                n_prefetch_hit++;
            end
            // the producer index of the earlier doorbell (the window already reaches it, since
            // the hint's refill brought at least the first WQE) starts nothing
            ordered_hint(a.qpn, pi_prev, filled);
            if (filled)
                omr_log::error("DESC_HINT_STALE", $sformatf(
                               "QP %0d: a stale producer index started a refill", a.qpn));
            // a hint of a QP of the same set that owns no cell does nothing
            ordered_hint(a.qpn + sets * (ways + 3), 16'(a.sq_pi + 16'd3), filled);
            if (filled)
                omr_log::error(
                    "DESC_HINT_OWNER", $sformatf(
                    "QP %0d: hint of a QP without a cell filled one", a.qpn + sets * (ways + 3)));
            // a hint while the cell's refill is on its way (held in the DMA model) is dropped
            dma.hold = 1'b1;
            pi_hold  = a.sq_pi;
            void'(a.post(1));
            ordered_hint(a.qpn, a.sq_pi, filled);
            if (filled) begin
                void'(a.post(1));
                ordered_hint(a.qpn, a.sq_pi, filled);
                if (filled)
                    omr_log::error("DESC_HINT_INFL", $sformatf(
                                   "QP %0d: hint refilled with a refill in flight", a.qpn));
                n_hint_infl++;
                // the segmenter asks for the first WQE of that refill while it is on its way:
                // the request waits for the landing and is answered then, with no refill of its
                // own (Descriptor cache document: owner outside the window, refill in flight)
                while (a.ci != pi_hold) a.consume(cycle);
                n0 = dma.n_req;
                r  = issue_req(a);
                repeat (100) @(posedge clk_vif.clk);
                if (!model.waiting(r) || r.done || dma.n_req != n0) begin
                    omr_log::error("DESC_WAIT_INFL", $sformatf(
                                   "%s: answered=%0d with the refill held, %0d refills, model %s",
                                   r.convert2string(),
                                   r.done,
                                   dma.n_req - n0,
                                   model.waiting(
                                       r
                                   ) ? "waits" : "answers"
                                   ));
                end
                dma.hold = 1'b0;
                wait_done(r, "hint wait");
                wait_quiet();
                check_answer(r);
                check_no_pending("hint wait");
                if (!r.hit || dma.n_req != n0) begin
                    omr_log::error("DESC_WAIT_INFL", $sformatf(
                                   "%s: hit=%0d after the landing, %0d refills (expected 0)",
                                   r.convert2string(),
                                   r.hit,
                                   dma.n_req - n0
                                   ));
                end else begin
                    n_wait_infl++;
                end
                if (r.hit) a.consume(cycle);
            end
            dma.hold = 1'b0;
            wait_quiet();
            ordered_req(a, r, 100);
        end
        if (n_hint_infl == 0 || n_wait_infl == 0) begin
            omr_log::error("DESC_NOT_REACHED", $sformatf(
                           "hints meeting a refill in flight %0d, requests waiting on one %0d",
                           n_hint_infl,
                           n_wait_infl
                           ));
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc hint: %0d prefetched hits without waiting; worst hit latency %0d ",
                 "cycles (document: 2), worst hint to refill request %0d cycles (document: 4)"},
                    n_prefetch_hit, max_hit_lat, max_hint_lat));
    endtask

    // A refill error answered once with err, not refetched; the next request refetches
    protected task phase_error();
        desc_sq      a;
        desc_wreq    r;
        int unsigned n0;
        int unsigned e0;
        for (int unsigned k = 0; k < 3; k++) begin
            a = by_qpn[1+k*sets];
            fresh_owner(a, 1);
            a.consume(cycle);
            // the next WQE is not in the cell: the request waits for a refill that fails
            void'(a.post(1));
            void'(a.post(1));
            dma.force_err_qpn = int'(a.qpn);
            dma.force_err_seg = 0;
            n0                = dma.n_req;
            e0                = drv.n_err;
            ordered_req(a, r, 0);
            // wait_quiet in ordered_req leaves 40 cycles for a refetch; none may come
            repeat (200) @(posedge clk_vif.clk);
            if (!r.err || drv.n_err != e0 + 1 || dma.n_req != n0 + 1) begin
                omr_log::error("DESC_ERR_ONCE", $sformatf(
                               "%s: err=%0d, %0d err answers, %0d refills (expected one each)",
                               r.convert2string(),
                               r.err,
                               drv.n_err - e0,
                               dma.n_req - n0
                               ));
            end
            // asked again, the WQE is refetched once and handed
            ordered_req(a, r, 100);
            if (!r.hit)
                omr_log::error("DESC_ERR_REFETCH", $sformatf(
                               "%s: no hit after the refetch", r.convert2string()));
        end
    endtask

    // The QPs of g (at most ways per set) each own a cell of their set and have used it. The
    // windows of other QPs in those sets are dropped first by QP notices (an unused window of
    // another QP is kept against takeovers until its bound, so members could otherwise evict
    // each other); a takeover can still evict an earlier member, so members without a cell ask
    // again.
    protected task own_set(desc_sq g[$], string where);
        bit all_own;
        bit member  [int unsigned];
        bit seen    [int unsigned];
        bit dropped;
        foreach (g[i]) member[g[i].qpn] = 1'b1;
        foreach (g[i]) begin
            int unsigned st;
            st = g[i].qpn % sets;
            if (seen.exists(st)) continue;
            seen[st] = 1'b1;
            for (int unsigned w = 0; w < ways; w++) begin
                int unsigned c;
                int unsigned oq;
                c  = st * ways + w;
                oq = model.rec[c].owner * sets + st;
                if (model.rec[c].valid && !member.exists(oq)) ordered_notice(oq, dropped);
            end
        end
        for (int unsigned pass = 0; pass < 6; pass++) begin
            all_own = 1'b1;
            foreach (g[i]) begin
                if (pass == 0 || model.owner_cell(g[i].qpn) < 0) begin
                    fresh_owner(g[i], 1);
                    g[i].consume(cycle);
                end
            end
            foreach (g[i]) if (model.owner_cell(g[i].qpn) < 0) all_own = 1'b0;
            if (all_own) break;
        end
        if (!all_own) begin
            omr_log::error("DESC_SETUP", $sformatf(
                           "%s: the %0d QPs do not all hold a cell of their set", where, g.size()));
        end
    endtask

    // A QP notice, checked against the model; returns whether the model drops a window
    protected task ordered_notice(int unsigned qpn, output bit dropped);
        dropped = model.notice(qpn);
        notice_q.push_back(qpn);
        wait_quiet();
    endtask

    // A cell with a waiting request is never taken over; the bound on refusals of an unused cell.
    // g: the ways QPs that fill set 2, b: one more QP of that set.
    protected task phase_deny();
        desc_sq      g        [$];
        desc_sq      b;
        desc_wreq    w        [$];
        desc_wreq    r;
        int unsigned n;
        int unsigned d0;
        int unsigned t0;
        int unsigned rf0;
        int unsigned refused;
        int unsigned answered;
        bit          dropped;
        for (int unsigned k = 0; k < ways; k++) g.push_back(by_qpn[2+k*sets]);
        b            = by_qpn[2+ways*sets];
        dma.err_ppm  = 0;
        model.thresh = 1;
        vif.thresh <= 4'd1;
        // every cell of the set is owned by a member of g that has used it; each member's next
        // WQE is not in its cell and waits for a refill held in the DMA model
        own_set(g, "deny");
        dma.hold = 1'b1;
        foreach (g[i]) begin
            void'(g[i].post(1));
            rf0 = dma.n_req;
            r   = issue_req(g[i]);
            t0  = cycle;
            while (dma.n_req == rf0 && cycle - t0 < 2000) @(posedge clk_vif.clk);
            if (!model.waiting(r)) begin
                omr_log::error("DESC_DENY", $sformatf(
                               "%s: the model does not wait", r.convert2string()));
            end
            w.push_back(r);
        end
        if (b.pending_segs() == 0) void'(b.post(1));
        // b is refused for as long as they wait, past the bound: no cell of the set is free
        t0      = n_evt[3];
        refused = 0;
        for (int unsigned i = 0; i < 260; i++) begin
            ordered_req(b, r, 0);
            if (!r.hit && !r.err) refused++;
        end
        answered = 0;
        foreach (w[i]) if (w[i].done) answered++;
        if (refused != 260 || n_evt[3] != t0 || answered != 0) begin
            omr_log::error("DESC_DENY_WAIT", $sformatf(
                           {
                               "QP %0d refused %0d of 260 times, %0d takeovers, %0d of the %0d ",
                               "waiting requests answered"
                           },
                           b.qpn,
                           refused,
                           n_evt[3] - t0,
                           answered,
                           w.size()
                           ));
        end
        // the refills land: each waiting request is answered with its own WQE; then b takes a
        // used cell at its first request
        dma.hold = 1'b0;
        foreach (w[i]) wait_done(w[i], "deny");
        wait_quiet();
        check_no_pending("deny");
        foreach (w[i]) begin
            check_answer(w[i]);
            if (!w[i].hit)
                omr_log::error("DESC_DENY_WAIT", $sformatf(
                               "%s: not a hit after its refill landed", w[i].convert2string()));
            else w[i].sq.consume(cycle);
        end
        own_cell(b, n, 100);
        if (n != 1)
            omr_log::error("DESC_DENY_WAIT", $sformatf(
                           "QP %0d: %0d requests to take a used cell", b.qpn, n));
        // The bound: the set's windows are dropped by QP notices, each member of g takes a cell
        // and its refill fails (err answer, the cell not used); b is refused until the bound
        // lets it take a cell
        foreach (g[i]) ordered_notice(g[i].qpn, dropped);
        ordered_notice(b.qpn, dropped);
        foreach (g[i]) begin
            g[i].ci = g[i].sq_pi;
            void'(g[i].post(1));
            dma.force_err_qpn = int'(g[i].qpn);
            dma.force_err_seg = 0;
            ordered_req(g[i], r, 0);
            if (!r.err)
                omr_log::error("DESC_DENY", $sformatf("%s: err expected", r.convert2string()));
        end
        dma.force_err_qpn = -1;
        if (b.pending_segs() == 0) void'(b.post(1));
        d0 = model.n_denied;
        own_cell(b, n);
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc deny: QP %0d needed %0d requests to take a cell of its set, all ",
                 "%0d owned by QPs that had not used them (%0d refusals; the bound is 255), ",
                 "refused %0d times while a request waited in every cell of the set"}, b.qpn, n,
                    ways, n - 1, refused));
        if (n != 256 || model.n_denied - d0 != 255) begin
            omr_log::error("DESC_DENY", $sformatf(
                           "%0d requests, model %0d refusals", n, model.n_denied - d0));
        end
    endtask

    // The reassignment race on the cell of QP a, which QP b of the same set takes over (a's
    // cell is the victim b's request is decided on)
    protected task race_once(desc_sq a, desc_sq b);
        desc_wreq        r;
        desc_wreq        rb;
        int unsigned     n;
        int unsigned     races0;
        int unsigned     drop0;
        int unsigned     evt6_0;
        int unsigned     n0;
        longint unsigned t0;
        model.thresh = slots;
        vif.thresh <= 4'(slots);
        dma.err_ppm = 0;
        // a starts over on single-segment WQEs (its window restarts there)
        a.ci        = a.sq_pi;
        while (a.pending_segs() < 2 * slots) void'(a.post(1));
        if (b.pending_segs() == 0) void'(b.post(1));
        // a owns the cell with a full window, and has used it
        own_cell(a, n);
        a.consume(cycle);
        // The next WQE: a hit that starts a refill (fewer than slots segments ahead); hold it
        dma.hold = 1'b1;
        n0       = dma.n_req;
        ordered_req(a, r, 0);
        if (dma.n_req != n0 + 1) begin
            omr_log::error(
                "DESC_RACE", $sformatf(
                "QP %0d: no refill held after its hit (%0d refills)", a.qpn, dma.n_req - n0));
        end
        // b takes the cell while a's refill is on its way, with its window starting at the SQ
        // index of a's held refill: a stale segment would be the next one of b's window, so
        // only the owner and sequence checks can keep it out. b waits for its refill, queued
        // behind a's in the DMA model.
        b.ci = b.sq_pi;
        if (to_land.size() != 0) b.restart_at(to_land[to_land.size()-1].p.first);
        void'(b.post(1));
        void'(b.post(1));
        races0 = dma.n_races;
        drop0  = model.n_dropped;
        evt6_0 = n_evt[6];
        if (model.pick(b.qpn) != model.owner_cell(a.qpn)) begin
            omr_log::error(
                "DESC_SETUP", $sformatf(
                "race: QP %0d's request is not decided on the cell of QP %0d", b.qpn, a.qpn));
        end
        rb = issue_req(b);
        t0 = cycle;
        while (dma.n_req != n0 + 2 && cycle - t0 < 2000) @(posedge clk_vif.clk);
        if (!model.waiting(rb) || dma.n_req != n0 + 2) begin
            omr_log::error("DESC_RACE", $sformatf(
                           "%s: no takeover refill behind the held one", rb.convert2string()));
        end
        // a, whose cell was taken, asks again: answered (hit 0, the cell is held), not lost.
        // With more than one way a would take another cell of the set and wait for a refill
        // that the DMA model holds, so it asks only after the landing (below).
        if (ways == 1) begin
            ordered_req(a, r, 0);
            if (r.hit)
                omr_log::error("DESC_RACE", $sformatf(
                               "QP %0d: hit in a cell taken by a waiting QP", a.qpn));
        end
        dma.hold = 1'b0;
        wait_done(rb, "race");
        wait_quiet();
        check_answer(rb);
        check_no_pending("race");
        if (!rb.hit)
            omr_log::error("DESC_RACE", $sformatf(
                           "%s: not a hit after taking the cell", rb.convert2string()));
        if (dma.n_races == races0) begin
            omr_log::error(
                "DESC_RACE_NOT_REACHED", $sformatf(
                "QPs %0d/%0d: the held refill was not overtaken by a takeover", a.qpn, b.qpn));
        end
        if (n_evt[6] - evt6_0 == 0 || n_evt[6] - evt6_0 != model.n_dropped - drop0) begin
            omr_log::error("DESC_RACE_DROP", $sformatf(
                           "QPs %0d/%0d: %0d stale segments dropped, model expects %0d",
                           a.qpn,
                           b.qpn,
                           n_evt[6] - evt6_0,
                           model.n_dropped - drop0
                           ));
        end
        // b hits again at once with its own data; a takes the used cell back, waits and is
        // answered with its own
        ordered_req(b, r, 0);
        if (!r.hit) omr_log::error("DESC_RACE", $sformatf("QP %0d: no hit in its own cell", b.qpn));
        ordered_req(a, r, 0);
        if (!r.hit || model.exp_ans[r.id].direct)
            omr_log::error("DESC_RACE", $sformatf(
                           "%s: expected a hit after taking the cell back", r.convert2string()));
        n_race_directed++;
    endtask

    // The 16 refill credits used up by requests waiting in 16 cells (enclosure-100g only: boot-25g
    // has 8 cells, one refill of the current owner each): the 17th request that needs a refill is
    // answered hit 0 at once, and a hit of another cell is answered without waiting, while the 16
    // wait; then every waiting request is answered with its data
    protected task phase_credit();
        desc_wreq        r;
        desc_wreq        w   [$];
        desc_sq          h;
        int unsigned     rf0;
        longint unsigned t0;
        if (sets < 20) begin
            omr_log::info("DESC_PHASE", "credit: not run (fewer than 20 sets with QPs)");
            return;
        end
        dma.err_ppm  = 0;
        model.thresh = 1;
        vif.thresh <= 4'd1;
        // the owners of cells 0 to 19 hold their handed WQE; cell 19's stays to be asked again
        for (int unsigned c = 0; c < 20; c++) begin
            fresh_owner(by_qpn[c], 1);
            if (c != 19) by_qpn[c].consume(cycle);
        end
        h        = by_qpn[19];
        dma.hold = 1'b1;
        for (int unsigned c = 0; c < 17; c++) begin
            void'(by_qpn[c].post(1));
            rf0 = dma.n_req;
            r   = issue_req(by_qpn[c]);
            if (c < 16) begin
                t0 = cycle;
                while (dma.n_req == rf0 && cycle - t0 < 2000) @(posedge clk_vif.clk);
                w.push_back(r);
            end else begin
                wait_done(r, "credit");
                wait_quiet();
                check_answer(r);
                if (r.hit || r.err || dma.n_req != rf0) begin
                    omr_log::error("DESC_CREDIT", $sformatf(
                                   "%s: hit=%0d err=%0d, %0d refills, with 16 refills in flight",
                                   r.convert2string(),
                                   r.hit,
                                   r.err,
                                   dma.n_req - rf0
                                   ));
                end
            end
        end
        // a hit of another cell passes the 16 waiting requests
        ordered_req(h, r, 100);
        if (!r.hit || !model.exp_ans[r.id].direct) begin
            omr_log::error("DESC_CREDIT", $sformatf(
                           "%s: no hit at once while 16 requests wait", r.convert2string()));
        end
        foreach (w[i]) begin
            if (w[i].done) begin
                omr_log::error("DESC_CREDIT", $sformatf(
                               "%s: answered before its refill landed", w[i].convert2string()));
            end
        end
        dma.hold = 1'b0;
        foreach (w[i]) wait_done(w[i], "credit");
        wait_quiet();
        check_no_pending("credit");
        foreach (w[i]) begin
            check_answer(w[i]);
            if (!w[i].hit)
                omr_log::error("DESC_CREDIT", $sformatf(
                               "%s: no hit after waiting", w[i].convert2string()));
            else w[i].sq.consume(cycle);
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc credit: %0d requests waited with the 16 refill credits in use, ",
                 "the 17th answered hit 0, a hit of another cell passed them"}, w.size()));
    endtask

    // A request sent without the reference model (the credit wait phase checks its answers
    // itself): the WQE at the QP's consumer index
    protected function desc_wreq issue_unmodelled(desc_sq s);
        desc_wreq r;
        r = new(s, s.ci);
        drv.todo.push_back(r);
        return r;
    endfunction

    // The credit wait (Descriptor cache document, "Credit wait" and "Waiting requests"): every
    // refill credit held by a doorbell-hint refill whose data the DMA model holds, so that no
    // request waits when the first request that needs a refill comes. Owners of the hint cells
    // are QPs 32 to 47 (sets 32 to 47), the requesters QPs 1 to 17 (sets 1 to 17), each of which
    // finds an invalid cell of its set to take over.
    localparam int unsigned CREDITS = 16;  // refill credits (Descriptor cache document)
    localparam int unsigned WAIT_MAX = 16;  // waiting requests at most (same)
    localparam int unsigned CWAIT_SETTLE = 40;  // cycles a request is given to be answered
    protected task phase_cwait();
        desc_sq          own   [$];
        desc_sq          wq    [$];
        desc_wreq        w     [$];
        desc_wreq        r;
        desc_wreq        extra;
        int unsigned     rf0;
        int unsigned     n_ans [int unsigned];
        longint unsigned t0;
        longint unsigned t_rel;
        if (sets < 48) begin
            omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                           "%0d sets: the credit wait cannot be reached (it needs 48)", sets));
            return;
        end
        dma.err_ppm   = 0;
        dma.ready_pct = 100;
        dma.beat_pct  = 100;
        dma.lat_min   = 5;
        dma.lat_max   = 20;
        drv.ready_pct = 100;
        vif.thresh <= 4'd1;
        // each owner takes a cell with a one-segment WQE and is handed it (the cell is used)
        for (int unsigned i = 0; i < CREDITS; i++) begin
            desc_sq s;
            s    = make_sq(32 + i, 0);
            s.ci = s.sq_pi;
            void'(s.post(0));
            r = issue_unmodelled(s);
            wait_done(r, "cwait owner");
            if (!r.hit || r.err) begin
                omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                               "%s: hit=%0d err=%0d, expected a hit after its refill",
                               r.convert2string(),
                               r.hit,
                               r.err
                               ));
            end
            s.consume(cycle);
            own.push_back(s);
        end
        repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
        if (!dma.idle()) omr_log::error("DESC_CWAIT_SETUP", "refills still on their way");
        // the doorbell of one more WQE of each owner: its hint refills the cell; the data is held
        dma.hold = 1'b1;
        foreach (own[i]) begin
            void'(own[i].post(0));
            rf0 = dma.n_req;
            send_hint(own[i].qpn, own[i].sq_pi);
            t0 = cycle;
            while (dma.n_req == rf0 && cycle - t0 < CWAIT_SETTLE) @(posedge clk_vif.clk);
            if (dma.n_req == rf0) begin
                omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                               "hint QP %0d sq_pi %0d: no refill", own[i].qpn, own[i].sq_pi));
            end
        end
        if (dma.pend.size() != CREDITS) begin
            omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                           "%0d refills held, expected %0d (every credit)", dma.pend.size(), CREDITS
                           ));
        end
        drv.done_q.delete();
        // 17 requests of other QPs, one at a time, each needing a refill: the first 16 wait for
        // a credit (no answer, no refill while the credits are held); the 17th finds the 16
        // waiting places full and is answered hit 0
        rf0 = dma.n_req;
        for (int unsigned k = 0; k <= WAIT_MAX; k++) begin
            desc_sq s;
            s = make_sq(1 + k, 0);
            // a WQE clear of the ring end, so that one refill brings it all
            if ((int'(s.sq_pi) & (s.ring_size() - 1)) + 5 > s.ring_size()) begin
                s.restart_at(16'((int'(s.sq_pi) | (s.ring_size() - 1)) + 1));
            end else begin
                s.ci = s.sq_pi;
            end
            void'(s.post(rand_nsge()));
            wq.push_back(s);
            r = issue_unmodelled(s);
            if (k < WAIT_MAX) begin
                w.push_back(r);
                repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
                if (r.done || !drv.acc.exists(r.tag) || dma.n_req != rf0) begin
                    omr_log::error("DESC_CWAIT_ANSWERED", $sformatf(
                                   {
                                       "%s (waiting request %0d): answered=%0d hit=%0d ",
                                       "accepted=%0d, %0d refills, with no refill credit free: ",
                                       "expected to wait for a credit"
                                   },
                                   r.convert2string(),
                                   k + 1,
                                   r.done,
                                   r.hit,
                                   drv.acc.exists(
                                       r.tag
                                   ) || r.done,
                                   dma.n_req - rf0
                                   ));
                end
            end else begin
                extra = r;
                wait_done(r, "cwait 17th");
                if (!r.done || r.hit || r.err || dma.n_req != rf0) begin
                    omr_log::error("DESC_CWAIT_FULL", $sformatf(
                                   {
                                       "%s with 16 requests waiting: answered=%0d hit=%0d ",
                                       "err=%0d, %0d refills: expected hit 0 and no refill"
                                   },
                                   r.convert2string(),
                                   r.done,
                                   r.hit,
                                   r.err,
                                   dma.n_req - rf0
                                   ));
                end
            end
        end
        // the held refills return: each credit freed goes to the oldest waiting request
        t_rel    = cycle;
        dma.hold = 1'b0;
        foreach (w[i]) wait_done(w[i], "cwait");
        repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
        if (dma.n_req - rf0 != WAIT_MAX) begin
            omr_log::error("DESC_CWAIT_REFILLS", $sformatf(
                           "%0d refills for the %0d waiting requests, expected one each",
                           dma.n_req - rf0,
                           WAIT_MAX
                           ));
        end
        for (int unsigned k = 0; k < WAIT_MAX && rf0 + k < dma.all.size(); k++) begin
            desc_refill a;
            a = dma.all[rf0+k];
            if (a.qpn != int'(wq[k].qpn) || a.slot != (int'(wq[k].ci) & (wq[k].ring_size() - 1))) begin
                omr_log::error("DESC_CWAIT_ORDER", $sformatf(
                               "refill %0d after the credits freed: %s, expected QP %0d slot %0d",
                               k + 1,
                               a.convert2string(),
                               wq[k].qpn,
                               int'(wq[k].ci) & (wq[k].ring_size() - 1)
                               ));
            end
        end
        // each answered once, a hit with its WQE (the data is checked beat by beat against the
        // send queue by the segmenter driver); nothing else answered
        while (drv.done_q.size() != 0) begin
            r = drv.done_q.pop_front();
            if (!n_ans.exists(r.id)) n_ans[r.id] = 0;
            n_ans[r.id]++;
        end
        foreach (w[i]) begin
            if (!w[i].done || !w[i].hit || w[i].err || !n_ans.exists(
                    w[i].id
                ) || n_ans[w[i].id] != 1) begin
                omr_log::error("DESC_CWAIT_HIT", $sformatf(
                               "%s: answered %0d times, hit=%0d err=%0d: expected one hit",
                               w[i].convert2string(),
                               n_ans.exists(
                                   w[i].id
                               ) ? n_ans[w[i].id] : 0,
                               w[i].hit,
                               w[i].err
                               ));
            end else begin
                w[i].sq.consume(cycle);
            end
        end
        if (n_ans.size() != WAIT_MAX + 1 || !n_ans.exists(extra.id) || n_ans[extra.id] != 1) begin
            omr_log::error(
                "DESC_CWAIT_ANSWERS", $sformatf(
                "%0d requests answered, expected %0d, each once", n_ans.size(), WAIT_MAX + 1));
        end
        // the refused 17th asks again with credits free: it takes a cell and is handed its WQE
        r = issue_unmodelled(extra.sq);
        wait_done(r, "cwait 17th again");
        if (!r.hit || r.err) begin
            omr_log::error("DESC_CWAIT_FULL", $sformatf(
                           "%s: hit=%0d err=%0d asked again with credits free, expected a hit",
                           r.convert2string(),
                           r.hit,
                           r.err
                           ));
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc cwait: %0d requests waited for a refill credit with the 16 ",
                 "credits held by hint refills, refilled in the order they began to wait and ",
                 "answered with their WQEs %0d cycles after the held refills were let go; the ",
                 "17th answered hit 0"}, w.size(), cycle - t_rel - CWAIT_SETTLE));
    endtask

    // A QP notice while a request waits for a refill credit (Descriptor cache document, "QP
    // notice"): the request stays held and is replayed only when a credit is handed to it; its
    // replay finds the record invalid and is answered hit 0, with no refill. The 16 credits are
    // held again by doorbell-hint refills of the credit wait phase's owners (QPs 32 to 47); the
    // requester is QP 18 (set 18, whose cells no earlier request took).
    protected task phase_cwait_notice();
        desc_sq          q;
        desc_wreq        r;
        int unsigned     rf0;
        longint unsigned t0;
        dma.hold = 1'b1;
        for (int unsigned i = 0; i < CREDITS; i++) begin
            desc_sq s;
            s = make_sq(32 + i, 0);
            void'(s.post(0));
            rf0 = dma.n_req;
            send_hint(s.qpn, s.sq_pi);
            t0 = cycle;
            while (dma.n_req == rf0 && cycle - t0 < CWAIT_SETTLE) @(posedge clk_vif.clk);
            if (dma.n_req == rf0) begin
                omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                               "hint QP %0d sq_pi %0d: no refill", s.qpn, s.sq_pi));
            end
        end
        if (dma.pend.size() != CREDITS) begin
            omr_log::error("DESC_CWAIT_SETUP", $sformatf(
                           "%0d refills held, expected %0d (every credit)", dma.pend.size(), CREDITS
                           ));
        end
        q = make_sq(18, 0);
        if ((int'(q.sq_pi) & (q.ring_size() - 1)) + 5 > q.ring_size()) begin
            q.restart_at(16'((int'(q.sq_pi) | (q.ring_size() - 1)) + 1));
        end else begin
            q.ci = q.sq_pi;
        end
        void'(q.post(rand_nsge()));
        rf0 = dma.n_req;
        r   = issue_unmodelled(q);
        repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
        if (r.done || !drv.acc.exists(r.tag) || dma.n_req != rf0) begin
            omr_log::error("DESC_CWAIT_ANSWERED", $sformatf(
                           {
                               "%s: answered=%0d hit=%0d, %0d refills, with no refill credit ",
                               "free: expected to wait for a credit"
                           },
                           r.convert2string(),
                           r.done,
                           r.hit,
                           dma.n_req - rf0
                           ));
        end
        // the notice ends the window the takeover gave it; the request waits on for its credit
        notice_q.push_back(q.qpn);
        repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
        if (r.done) begin
            omr_log::error("DESC_CWAIT_NOTICE", $sformatf(
                           {
                               "%s: answered hit=%0d err=%0d after the notice with every credit ",
                               "held: expected to stay until a credit is handed to it"
                           },
                           r.convert2string(),
                           r.hit,
                           r.err
                           ));
        end
        // the credits come back: the replay is answered hit 0 and starts no refill
        dma.hold = 1'b0;
        wait_done(r, "cwait notice");
        repeat (CWAIT_SETTLE) @(posedge clk_vif.clk);
        if (!r.done || r.hit || r.err || dma.n_req != rf0) begin
            omr_log::error("DESC_CWAIT_NOTICE", $sformatf(
                           {
                               "%s: answered=%0d hit=%0d err=%0d, %0d refills after the credits ",
                               "came back: expected hit 0 and no refill (its window was ended)"
                           },
                           r.convert2string(),
                           r.done,
                           r.hit,
                           r.err,
                           dma.n_req - rf0
                           ));
        end
        // asked again, the QP takes a cell and is handed its WQE
        r = issue_unmodelled(q);
        wait_done(r, "cwait notice again");
        if (!r.hit || r.err) begin
            omr_log::error("DESC_CWAIT_NOTICE", $sformatf(
                           "%s: hit=%0d err=%0d asked again with credits free, expected a hit",
                           r.convert2string(),
                           r.hit,
                           r.err
                           ));
        end
        $display("MEASURE desc cwait notice: a request waiting for a credit across a notice ",
                 "answered hit 0 without a refill when the credits came back, then a hit");
    endtask

    // In each of sets 0 to 2, twice: every cell of the set owned by a QP that has used it
    // (ways QPs of the set other than b), then b takes over the cell its request is decided on
    // while the owner's refill is on its way
    protected task phase_race();
        for (int unsigned c = 0; c < 3; c++) begin
            for (int unsigned j = 1; j <= 2; j++) begin
                desc_sq g [$];
                desc_sq b;
                int     v;
                b = by_qpn[c+j*sets];
                for (int unsigned k = 0; k < ways + 2 && g.size() < ways; k++) begin
                    if (k != j) g.push_back(by_qpn[c+k*sets]);
                end
                own_set(g, "race");
                v = int'(model.pick(b.qpn));
                if (!model.rec[v].valid) begin
                    omr_log::error("DESC_SETUP", $sformatf(
                                   "race: QP %0d's victim cell %0d is not owned", b.qpn, v));
                    continue;
                end
                race_once(by_qpn[c+model.rec[v].owner*sets], b);
            end
        end
        $display("MEASURE desc race: %0d directed reassignment races reached and checked",
                 n_race_directed);
    endtask

    // QP notice (Descriptor cache document, "QP notice"). Four cases, each checked against the
    // model, with the phase's counter events (hit 0, takeovers, refills, segments written and
    // dropped) against the model's at the end.
    protected task phase_notice();
        desc_sq      a;
        desc_sq      b;
        int unsigned e0[8];
        int unsigned req0, hit0, miss0, rf0, to0, wr0, dr0, er0, nd0;
        a            = by_qpn[5];
        b            = by_qpn[5+sets];
        e0           = n_evt;
        req0         = drv.n_req;
        hit0         = drv.n_hit;
        miss0        = drv.n_miss;
        rf0          = dma.n_req;
        to0          = model.n_takeover;
        wr0          = model.n_written;
        dr0          = model.n_dropped;
        er0          = model.n_err;
        nd0          = model.n_notice_drop;
        dma.err_ppm  = 0;
        dma.lat_min  = 5;
        dma.lat_max  = 30;
        model.thresh = 1;
        vif.thresh <= 4'd1;
        @(posedge clk_vif.clk);
        for (int unsigned k = 0; k < 3; k++) begin
            notice_window(a);
            notice_waiting(a);
            notice_same_cycle(b, k);
            if (ways > 1) notice_stale_choice(b);
        end
        if (slots < 5) begin
            for (int unsigned k = 0; k < 2; k++) notice_long_tail(a);
        end
        check_events("notice", e0, req0, hit0, miss0, rf0, to0, wr0, dr0, er0);
        if (n_notice_checked == 0 || n_notice_woken == 0 || n_notice_same == 0 ||
            (slots < 5 && n_notice_tail == 0) || (ways > 1 && n_notice_stale == 0)) begin
            omr_log::error("DESC_NOT_REACHED", $sformatf(
                           {
                               "notice: %0d QPs created again, %0d waiting requests woken, ",
                               "%0d notices in the cycle of a takeover (%0d after another QP's ",
                               "notice), %0d long WQEs completed"
                           },
                           n_notice_checked,
                           n_notice_woken,
                           n_notice_same,
                           n_notice_stale,
                           n_notice_tail
                           ));
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc notice: %0d QPs created again answered with their own WQEs, %0d ",
                 "waiting requests woken by a notice and answered hit 0 with their refill held, ",
                 "%0d notices served while their QP's new request took a cell (%0d of them with ",
                 "another QP's notice ending a cell of the set in the request's cell choice cycle) ",
                 "and %0d one or two cycles later (each request answered hit 0), %0d WQEs longer ",
                 "than the cell ",
                 "completed with their tail across a notice; %0d segments dropped, %0d windows ",
                 "ended"}, n_notice_checked, n_notice_woken, n_notice_same + n_notice_stale,
                    n_notice_stale, n_notice_later, n_notice_tail, model.n_dropped - dr0,
                    model.n_notice_drop - nd0));
    endtask

    // The QP's window holds its next WQEs (the first handed, none consumed); the notice ends it;
    // firmware writes the new life's WQEs at the same SQ indices (other contents): the request is
    // answered with them after a refill (the segments' check against the send queue fails on the
    // earlier window's contents)
    protected task notice_window(desc_sq a);
        desc_wreq           r;
        bit                 dropped;
        bit          [15:0] idx0;
        int unsigned        n0;
        fresh_owner(a, 3);
        idx0 = a.ci;
        ordered_notice(a.qpn, dropped);
        if (!dropped) begin
            omr_log::error("DESC_NOTICE", $sformatf(
                           "QP %0d: the model keeps the window after the notice", a.qpn));
        end
        a.restart_at(idx0);
        for (int unsigned i = 0; i < 3; i++) void'(a.post(rng.range(0, 2)));
        n0 = dma.n_req;
        ordered_req(a, r, 100);
        if (!r.hit || model.exp_ans[r.id].direct || dma.n_req == n0) begin
            omr_log::error("DESC_NOTICE", $sformatf(
                           "%s: hit=%0d, %0d refills: expected a hit after a refill",
                           r.convert2string(),
                           r.hit,
                           dma.n_req - n0
                           ));
        end else begin
            n_notice_checked++;
        end
    endtask

    // A notice while the QP's request waits in its cell for a refill that the DMA model holds:
    // the window ends and the request, woken by the notice, is answered hit 0 with the refill
    // still held (no refill of its own); the refill, let go, brings the earlier life's segments,
    // which are dropped; firmware then writes the new life's WQEs at the same SQ indices and the
    // next request is answered with them after a refill of its own
    localparam int unsigned NOTICE_WAKE_LIMIT = 200;  // cycles from the notice to the answer
    protected task notice_waiting(desc_sq a);
        desc_wreq               r;
        desc_wreq               r2;
        bit                     dropped;
        bit              [15:0] idx0;
        int unsigned            n0;
        int unsigned            wr0;
        int unsigned            dr0;
        int unsigned            ev5;
        int unsigned            ev6;
        longint unsigned        t0;
        void'(a.post(1));
        while (a.ci != 16'(a.sq_pi - 16'd1)) a.consume(cycle);
        idx0     = a.ci;
        dma.hold = 1'b1;
        n0       = dma.n_req;
        r        = issue_req(a);
        t0       = cycle;
        while (dma.n_req == n0 && !r.done && cycle - t0 < ANSWER_LIMIT) @(posedge clk_vif.clk);
        if (!model.waiting(r) || r.done || dma.n_req != n0 + 1) begin
            omr_log::error("DESC_SETUP", $sformatf(
                           "notice: %s answered=%0d, %0d refills, model %s: expected to wait",
                           r.convert2string(),
                           r.done,
                           dma.n_req - n0,
                           model.waiting(
                               r
                           ) ? "waits" : "answers"
                           ));
        end
        ordered_notice(a.qpn, dropped);
        if (!dropped || model.waiting(r)) begin
            omr_log::error("DESC_NOTICE", $sformatf(
                           "%s: the model keeps the window (%0d) or the request waiting (%0d)",
                           r.convert2string(),
                           !dropped,
                           model.waiting(
                               r
                           )
                           ));
        end
        // answered while the refill is still held: the notice, not a landing, woke it
        t0 = cycle;
        while (!r.done && cycle - t0 < NOTICE_WAKE_LIMIT) @(posedge clk_vif.clk);
        if (!r.done || r.hit || r.err || dma.n_req != n0 + 1) begin
            omr_log::error("DESC_NOTICE_WAIT", $sformatf(
                           {
                               "%s: answered=%0d hit=%0d err=%0d, %0d refills, %0d cycles after ",
                               "the notice with its refill held: expected hit 0 (woken by the ",
                               "notice) and no refill"
                           },
                           r.convert2string(),
                           r.done,
                           r.hit,
                           r.err,
                           dma.n_req - n0,
                           cycle - t0
                           ));
        end else begin
            n_notice_woken++;
        end
        // the earlier life's refill returns: each segment dropped, none written; the request is
        // answered once (if not yet) and checked against the model
        wr0      = model.n_written;
        dr0      = model.n_dropped;
        ev5      = n_evt[5];
        ev6      = n_evt[6];
        dma.hold = 1'b0;
        wait_done(r, "notice while waiting");
        wait_quiet();
        check_answer(r);
        check_no_pending("notice while waiting");
        if (model.n_written != wr0 || model.n_dropped == dr0 || n_evt[5] != ev5 ||
            n_evt[6] - ev6 != model.n_dropped - dr0) begin
            omr_log::error("DESC_NOTICE_DROP", $sformatf(
                           {
                               "QP %0d: the ended window's refill: %0d segments written and %0d ",
                               "dropped (events 5, 6), model %0d and %0d"
                           },
                           a.qpn,
                           n_evt[5] - ev5,
                           n_evt[6] - ev6,
                           model.n_written - wr0,
                           model.n_dropped - dr0
                           ));
        end
        // the new life: other WQEs at the same SQ indices, answered with their contents
        a.restart_at(idx0);
        void'(a.post(rng.range(0, 6)));
        n0 = dma.n_req;
        ordered_req(a, r2, 100);
        if (!r2.hit || model.exp_ans[r2.id].direct || dma.n_req == n0) begin
            omr_log::error("DESC_NOTICE_WAIT", $sformatf(
                           "%s: hit=%0d, %0d refills: expected a hit after a refill of its own",
                           r2.convert2string(),
                           r2.hit,
                           dma.n_req - n0
                           ));
        end
    endtask

    // QP b, with no cell, asks for a WQE that makes it take a cell and wait for its refill; the
    // notice of b is driven in the cycle the request is accepted (k = 0: the notice is served
    // while the request, in stage 2, takes the cell, which the one-cycle-old cell choice does not
    // show yet) or k cycles later: the window ends, the request is woken and answered hit 0; the
    // takeover's refill is issued and its segments dropped. Then b takes a cell and is answered
    // with its WQE.
    protected task notice_same_cycle(desc_sq b, int unsigned k);
        desc_wreq    r;
        bit          dropped;
        int          v;
        int unsigned d;
        int unsigned n;
        if (model.owner_cell(b.qpn) >= 0) ordered_notice(b.qpn, dropped);
        // the cell b's request is decided on is free to take: its owner's window is ended
        v = int'(model.pick(b.qpn));
        if (model.rec[v].valid) ordered_notice(model.rec[v].owner * sets + b.qpn % sets, dropped);
        b.ci = b.sq_pi;
        void'(b.post(rng.range(0, 6)));
        r = issue_req(b);
        if (!model.waiting(r)) begin
            omr_log::error(
                "DESC_SETUP", $sformatf(
                "notice: %s does not take a cell and wait in the model", r.convert2string()));
        end
        repeat (k) @(posedge clk_vif.clk);
        void'(model.notice(b.qpn));
        notice_q.push_back(b.qpn);
        wait_done(r, "notice at a takeover");
        wait_quiet();
        check_answer(r);
        check_no_pending("notice at a takeover");
        d = int'(notice_cycle + 1 - r.acc_cycle);
        if (r.acc_cycle > notice_cycle + 1 || d != k) begin
            omr_log::error("DESC_SETUP", $sformatf(
                           "notice: %s accepted in cycle %0d, its notice driven in %0d: not %0d",
                           r.convert2string(),
                           r.acc_cycle,
                           notice_cycle,
                           k
                           ));
        end else if (!r.hit && !r.err) begin
            if (k == 0) n_notice_same++;
            else n_notice_later++;
        end
        own_cell(b, n, 100);
    endtask

    // (more than one way) Every cell of b's set is owned and used by another QP, so b's request
    // takes over the cell v its cell choice gives; the notice of the owner X of another cell w of
    // the set is driven two cycles before b's request and b's notice: X's notice ends w in stage 2
    // in the cycle b's request is in stage 1, so b's cell choice does not see it and b takes v,
    // while the cell choice of b's notice, a cycle later, sees w invalid and would give w. The
    // notice must take the cell of b's request in stage 2 (v): b's request is answered hit 0.
    protected task notice_stale_choice(desc_sq b);
        desc_sq      g       [$];
        desc_wreq    r;
        bit          dropped;
        int unsigned v;
        int unsigned w;
        int unsigned x;
        int unsigned n;
        for (int unsigned k = 0; k < ways + 2 && g.size() < ways; k++) begin
            int unsigned q;
            q = b.qpn % sets + k * sets;
            if (q != b.qpn && by_qpn.exists(q)) g.push_back(by_qpn[q]);
        end
        own_set(g, "notice");
        if (model.owner_cell(b.qpn) >= 0) ordered_notice(b.qpn, dropped);
        v = model.pick(b.qpn);
        w = (v / ways) * ways + (v % ways + 1) % ways;
        if (!model.rec[v].valid || !model.rec[v].used || !model.rec[w].valid) begin
            omr_log::error(
                "DESC_SETUP", $sformatf(
                "notice: cells %0d and %0d of QP %0d's set are not both owned and used", v, w, b.qpn
                ));
            return;
        end
        x    = model.rec[w].owner * sets + b.qpn % sets;
        b.ci = b.sq_pi;
        void'(b.post(rng.range(0, 6)));
        r = new(b, b.ci);
        void'(model.notice(x));
        model.request_in(r, v);
        if (!model.waiting(r)) begin
            omr_log::error(
                "DESC_SETUP", $sformatf(
                "notice: %s does not take cell %0d and wait in the model", r.convert2string(), v));
        end
        void'(model.notice(b.qpn));
        notice_q.push_back(x);
        repeat (2) @(posedge clk_vif.clk);
        drv.todo.push_back(r);
        notice_q.push_back(b.qpn);
        wait_done(r, "notice after another QP's notice");
        wait_quiet();
        check_answer(r);
        check_no_pending("notice after another QP's notice");
        if (r.acc_cycle != notice_cycle + 1 || notice_prev + 2 != notice_cycle) begin
            omr_log::error("DESC_SETUP", $sformatf(
                           {
                               "notice: %s accepted in cycle %0d, its notice driven in %0d, the ",
                               "notice of QP %0d in %0d: expected the request accepted in the ",
                               "cycle after its notice, two cycles after the other"
                           },
                           r.convert2string(),
                           r.acc_cycle,
                           notice_cycle,
                           x,
                           notice_prev
                           ));
        end else if (!r.hit && !r.err) begin
            n_notice_stale++;
        end
        own_cell(b, n, 100);
    endtask

    // (boot-25g: a WQE of 5 segments is one longer than the cell) The QP's request for such a WQE
    // waits for a refill of the cell's segments; its replay is a hit, whose response sends the
    // cell's segments and then waits for the tail segment from a refill that the DMA model
    // holds; a notice then ends the window: the response still completes with the tail (the
    // model answers a hit of 5 beats, the segment driver checks each against the send queue);
    // the tail is not written into the cell (event 5); the new life's request at the same SQ
    // indices is answered after a refill of its own
    protected task notice_long_tail(desc_sq a);
        desc_wreq               r;
        desc_wreq               r2;
        bit                     dropped;
        bit              [15:0] idx0;
        int unsigned            n0;
        int unsigned            wr0;
        int unsigned            ev5;
        longint unsigned        t0;
        // a WQE clear of the ring end, so that one refill brings the cell's segments
        if ((int'(a.sq_pi) & (a.ring_size() - 1)) + 5 > a.ring_size()) begin
            a.restart_at(16'((int'(a.sq_pi) | (a.ring_size() - 1)) + 1));
        end else begin
            a.ci = a.sq_pi;
        end
        idx0 = a.ci;
        void'(a.post(15));
        n0 = dma.n_req;
        r  = issue_req(a);
        t0 = cycle;
        while (dma.n_req < n0 + 2 && !r.done && cycle - t0 < ANSWER_LIMIT) @(posedge clk_vif.clk);
        // the tail's refill is issued: hold its data (its latency is at least lat_min cycles)
        dma.hold = 1'b1;
        t0       = cycle;
        while (!r.presented && cycle - t0 < 200) @(posedge clk_vif.clk);
        repeat (40) @(posedge clk_vif.clk);
        if (dma.n_req != n0 + 2 || r.done || !r.presented || !model.exp_ans.exists(
                r.id
            ) || !model.exp_ans[r.id].long_wqe) begin
            omr_log::error("DESC_SETUP", $sformatf(
                           {
                               "notice: %s: %0d refills, answered=%0d, first beat presented=%0d: ",
                               "expected a WQE longer than the cell waiting for its tail"
                           },
                           r.convert2string(),
                           dma.n_req - n0,
                           r.done,
                           r.presented
                           ));
        end
        ordered_notice(a.qpn, dropped);
        if (!dropped) begin
            omr_log::error("DESC_NOTICE", $sformatf(
                           "QP %0d: the model keeps the window of the long WQE", a.qpn));
        end
        wr0      = model.n_written;
        ev5      = n_evt[5];
        dma.hold = 1'b0;
        wait_done(r, "long WQE across a notice");
        wait_quiet();
        check_answer(r);
        check_no_pending("long WQE across a notice");
        if (!r.hit || r.beats != 5 || n_evt[5] != ev5 || model.n_written != wr0) begin
            omr_log::error("DESC_NOTICE_TAIL", $sformatf(
                           {
                               "%s: hit=%0d with %0d beats, %0d segments written (event 5): ",
                               "expected the 5 segments, the tail not written into the cell"
                           },
                           r.convert2string(),
                           r.hit,
                           r.beats,
                           n_evt[5] - ev5
                           ));
        end else begin
            n_notice_tail++;
        end
        a.restart_at(idx0);
        void'(a.post(rng.range(0, 2)));
        n0 = dma.n_req;
        ordered_req(a, r2, 100);
        if (!r2.hit || model.exp_ans[r2.id].direct || dma.n_req == n0) begin
            omr_log::error("DESC_NOTICE_TAIL", $sformatf(
                           "%s: hit=%0d, %0d refills: expected a hit after a refill of its own",
                           r2.convert2string(),
                           r2.hit,
                           dma.n_req - n0
                           ));
        end
    endtask

    // Prefetch over many QPs, one request at a time against the model.
    // (1) as many QPs as there are cells, QPNs base + set + j x stride (j < ways; stride a
    // multiple of the cell count, so that a cell chosen by the low QPN bits would be shared by
    // all j): each takes a cell, then every round each QP's doorbell hint refills its cell and
    // every request is a hit without waiting and without a refill of its own (storage that
    // follows the active QPs, Descriptor cache document, "Storage arithmetic").
    // (2) 1,024 QPs in enclosure-100g (16 per set of 4 cells), all 64 in boot-25g, in turn, a
    // doorbell hint before each request: a QP's window is taken by others of its set before its
    // next turn, so its hint finds no cell and is dropped, and every request takes over a cell
    // whose owner has used it and waits for one refill; no request is refused.
    protected task phase_wide();
        desc_sq          a       [$];
        desc_sq          q       [$];
        desc_wreq        r;
        bit              filled;
        int unsigned     base;
        int unsigned     stride;
        int unsigned     n_wide;
        int unsigned     n_req;
        int unsigned     n_pref;
        int unsigned     n_fill;
        int unsigned     n_wait;
        int unsigned     n_miss;
        int unsigned     n_hfill;
        int unsigned     rf0;
        int unsigned     rf_wide;
        longint unsigned t0;
        dma.err_ppm   = 0;
        dma.ready_pct = 100;
        dma.lat_min   = 5;
        dma.lat_max   = 30;
        model.thresh  = 1;
        vif.thresh <= 4'd1;
        base   = (num_qp > 4096) ? 2048 : 16;
        stride = (num_qp > 4096) ? 1024 : 32;
        for (int unsigned j = 0; j < ways; j++) begin
            for (int unsigned c = 0; c < sets; c++) a.push_back(make_sq(base + c + j * stride, 0));
        end
        // in a random order (doorbells come in any order)
        for (int unsigned i = a.size() - 1; i > 0; i--) begin
            desc_sq      t;
            int unsigned k;
            k    = rng.range(0, i);
            t    = a[i];
            a[i] = a[k];
            a[k] = t;
        end
        own_set(a, "prefetch");
        n_req  = 0;
        n_pref = 0;
        n_fill = 0;
        for (int unsigned round = 0; round < 3; round++) begin
            foreach (a[i]) begin
                void'(a[i].post(rng.range(0, 2)));
                if (rng.percent(30)) void'(a[i].post(rng.range(0, 2)));
                ordered_hint(a[i].qpn, a[i].sq_pi, filled);
                if (filled) n_fill++;
            end
            rf0 = dma.n_req;
            foreach (a[i]) begin
                ordered_req(a[i], r, 100);
                n_req++;
                if (r.hit && model.exp_ans[r.id].direct) n_pref++;
            end
            if (dma.n_req != rf0) begin
                omr_log::error(
                    "DESC_WIDE_PREFETCH", $sformatf(
                    "round %0d: %0d refills by the requests, expected none", round, dma.n_req - rf0
                    ));
            end
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc prefetch %0d QPs (%0d per set, QPNs equal in their low %0d bits ",
                 "%0d at a time): %0d of %0d hints refilled, %0d of %0d requests hits without ",
                 "waiting (expected all)"}, a.size(), ways, $clog2(cells), ways, n_fill,
                    3 * a.size(), n_pref, n_req));
        if (n_fill != 3 * a.size() || n_pref != n_req) begin
            omr_log::error("DESC_WIDE_PREFETCH", $sformatf(
                           "%0d of %0d hints refilled, %0d of %0d requests hit without waiting",
                           n_fill,
                           3 * a.size(),
                           n_pref,
                           n_req
                           ));
        end
        // (2)
        n_wide = (num_qp > 4096) ? 1024 : num_qp;
        for (int unsigned i = 0; i < n_wide; i++) begin
            q.push_back(make_sq((num_qp > 4096) ? 8192 + i : i, 0));
        end
        foreach (q[i]) q[i].ci = q[i].sq_pi;
        n_req   = 0;
        n_wait  = 0;
        n_miss  = 0;
        n_hfill = 0;
        rf_wide = dma.n_req;
        t0      = cycle;
        for (int unsigned round = 0; round < 2; round++) begin
            foreach (q[i]) begin
                void'(q[i].post(rng.range(0, 2)));
                ordered_hint(q[i].qpn, q[i].sq_pi, filled);
                if (filled) n_hfill++;
                ordered_req(q[i], r, 100);
                n_req++;
                if (!r.hit) n_miss++;
                else if (!model.exp_ans[r.id].direct) n_wait++;
                // a QP that was refused comes back until it is handed its WQE
                while (!r.hit && q[i].pending_segs() != 0) begin
                    ordered_req(q[i], r, 100);
                    n_req++;
                end
            end
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc wide %0d QPs in turn over %0d cells: %0d requests, %0d answered ",
                 "after waiting for a refill, %0d refused, %0d hints refilled, %0d refills ",
                 "(%0.2f per request), %0d cycles"}, n_wide, cells, n_req, n_wait, n_miss, n_hfill,
                    dma.n_req - rf_wide, real'(dma.n_req - rf_wide) / real'(n_req), cycle - t0));
        if (n_miss != 0 || n_wait != n_req) begin
            omr_log::error(
                "DESC_WIDE", $sformatf(
                "%0d requests: %0d refused, %0d waited (expected all)", n_req, n_miss, n_wait));
        end
        wide = q;
    endtask

    // Many QPs at once: the random phase over the wide QP set of phase_wide, a hint with every
    // doorbell, up to 16 requests in flight (the segmenter's turns)
    protected task phase_wide_random(int unsigned n_posts);
        desc_sq keep[$];
        keep         = sq;
        sq           = wide;
        starve_limit = 8 * STARVE_LIMIT;
        phase_random(n_posts, 1'b0, 200, 16, 100);
        starve_limit = STARVE_LIMIT;
        sq           = keep;
    endtask

    // ----- Random mode: many requests in flight -----
    protected function void random_step();
        // firmware posts; most doorbells hint, a few with an older producer index
        if (post_left != 0 && rng.percent(30)) begin
            desc_sq s;
            s = sq[rng.range(0, sq.size()-1)];
            if (s.pending_segs() + 5 <= s.ring_size()) begin
                post_some(s, 1);
                post_left--;
                if (rng.percent(hint_pct)) send_hint(s.qpn, s.sq_pi);
                else if (rng.percent(5)) send_hint(s.qpn, 16'(s.sq_pi - 16'(rng.range(1, 4))));
            end
        end
        // answered requests
        while (drv.done_q.size() != 0) begin
            desc_wreq r;
            r              = drv.done_q.pop_front();
            busy[r.sq.qpn] = 1'b0;
            if (r.hit && r.idx == r.sq.ci && rng.percent(consume_pct)) r.sq.consume(cycle);
            else retry_at[r.sq.qpn] = cycle + 64'(rng.range(0, 24));
        end
        // every accepted request is answered
        foreach (drv.acc[t]) begin
            if (cycle - drv.acc[t].acc_cycle == ANSWER_LIMIT) begin
                omr_log::error(
                    "DESC_RSP_LOST", $sformatf(
                    "%s: not answered in %0d cycles", drv.acc[t].convert2string(), ANSWER_LIMIT));
            end
        end
        // new requests
        if (drv.in_flight() < max_out && rng.percent(60)) begin
            desc_sq s;
            s = sq[rng.range(0, sq.size()-1)];
            if (!busy[s.qpn] && s.pending_segs() != 0 && cycle >= retry_at[s.qpn]) begin
                desc_wreq r;
                r           = new(s, s.ci);
                busy[s.qpn] = 1'b1;
                drv.todo.push_back(r);
            end
        end
        // starvation
        foreach (sq[i]) begin
            if (sq[i].pending_segs() != 0 && cycle - sq[i].last_progress > starve_limit) begin
                omr_log::error("DESC_STARVED", $sformatf(
                               "QP %0d: no WQE handed for %0d cycles (ci %0d, sq_pi %0d)",
                               sq[i].qpn,
                               cycle - sq[i].last_progress,
                               sq[i].ci,
                               sq[i].sq_pi
                               ));
                sq[i].last_progress = cycle;
            end
        end
    endfunction

    protected function void random_reset_state();
        foreach (sq[i]) begin
            busy[sq[i].qpn]     = 1'b0;
            retry_at[sq[i].qpn] = 0;
            sq[i].last_progress = cycle;
        end
    endfunction

    protected function bit drained();
        foreach (sq[i]) if (sq[i].pending_segs() != 0) return 1'b0;
        return post_left == 0 && drv.idle() && dma.idle();
    endfunction

    protected task phase_random(int unsigned n_posts, bit with_reset, int unsigned lat_max = 200,
                                int unsigned outstanding = 4, int unsigned hints = 50);
        longint unsigned t0;
        string           what;
        int unsigned     races0;
        int unsigned     h0;
        int unsigned     rf0;
        int unsigned     ooo0;
        int unsigned     wp0;
        races0        = dma.n_races;
        rf0           = dma.n_req;
        h0            = drv.n_hit;
        ooo0          = drv.n_ooo_hit;
        wp0           = drv.n_wait_passed;
        dma.ready_pct = 70;
        dma.beat_pct  = 80;
        dma.lat_min   = 20;
        dma.lat_max   = lat_max;
        dma.err_ppm   = 20000;
        drv.ready_pct = 70;
        max_out       = outstanding;
        hint_pct      = hints;
        vif.thresh <= 4'(rng.range(1, slots));
        random_reset_state();
        // answers of the ordered phases are not this phase's (their SQ indices can come again)
        drv.done_q.delete();
        post_left = n_posts;
        t0        = cycle;
        random_on = 1'b1;
        if (with_reset) begin
            repeat (rng.range(1500, 4000)) @(posedge clk_vif.clk);
            omr_log::info("DESC_PHASE", $sformatf("reset under traffic at cycle %0d", cycle));
            clk_vif.pulse_reset(rng.range(2, 12));
            drv.kill();
            dma.kill();
            hint_q.delete();
            model.reset();
            to_land.delete();
            random_reset_state();
        end
        while (!drained()) begin
            @(posedge clk_vif.clk);
            if (cycle - t0 > 600000) begin
                omr_log::error("DESC_RANDOM_HANG", "random phase did not drain");
                break;
            end
        end
        random_on   = 1'b0;
        dma.err_ppm = 0;
        repeat (50) @(posedge clk_vif.clk);
        what = with_reset ? " with reset" : "";
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc random%s: %0d hits in %0d cycles, %0d refills (at most %0d ",
                 "in flight at the DMA port), %0d reassignment races reached, %0d hits out of ",
                 "request order, %0d hits after hits of other cells passed them"}, what,
                    drv.n_hit - h0, cycle - t0, dma.n_req - rf0, dma.max_out, dma.n_races - races0,
                    drv.n_ooo_hit - ooo0, drv.n_wait_passed - wp0));
    endtask

    virtual task body();
        fork
            tick();
        join_none
        vif.thresh <= 4'd4;
        model.thresh = 4;
        if ($test$plusargs("debug")) omr_log::verbosity = 2;
        begin
            string ph;
            if ($value$plusargs("phase=%s", ph)) only_cwait = (ph == "cwait");
        end
        // the power-on reset, then the record clear
        while (clk_vif.rst !== 1'b1) @(posedge clk_vif.clk);
        while (clk_vif.rst !== 1'b0 || vif.init_done !== 1'b1) @(posedge clk_vif.clk);
        repeat (2) @(posedge clk_vif.clk);
        if (only_cwait) begin
            phase_cwait();
            phase_cwait_notice();
            return;
        end
        n_matched  = dma.all.size();
        ordered_on = 1'b1;
        phase_ordered(600);
        phase_hint();
        phase_error();
        phase_deny();
        phase_race();
        phase_credit();
        phase_notice();
        phase_wide();
        ordered_on = 1'b0;
        phase_random(1500, 1'b0);
        // long DMA latency and more requests in flight: up to the 16 refills in flight
        phase_random(600, 1'b0, 600, 8);
        phase_wide_random(2000);
        phase_random(600, 1'b1);
    endtask

    virtual function void final_check();
        $display(
            "%s",
            $sformatf(
                {"MEASURE desc: %0d requests (%0d hits, %0d hit 0 of which %0d err, %0d hits of ",
                 "WQEs longer than a cell), %0d checked against the model, %0d refill segments ",
                 "(%0d with DMA errors), %0d hints"}, drv.n_req, drv.n_hit, drv.n_miss, drv.n_err,
                    drv.n_trunc, n_model_checked, dma.n_segs, dma.n_err_segs, n_hints));
        $display("MEASURE desc hits by segments: 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d", drv.n_hit_beats[1],
                 drv.n_hit_beats[2], drv.n_hit_beats[3], drv.n_hit_beats[4], drv.n_hit_beats[5]);
        if (dma.max_out > 16) begin
            omr_log::error("DESC_REFILL_CREDIT", $sformatf(
                           "%0d refills in flight at the DMA port, more than 16", dma.max_out));
        end
        // the reach checks below are the whole run's; the credit wait phase alone checks its own
        if (only_cwait) return;
        if (drv.n_hit_beats[(slots<5)?slots : 5] == 0) begin
            omr_log::error("DESC_NOT_REACHED", "no hit of a WQE of the largest size");
        end
        if (dma.n_races == 0) begin
            omr_log::error("DESC_RACE_NOT_REACHED", "no reassignment race was reached");
        end
        if (drv.n_ooo_hit == 0) begin
            omr_log::error("DESC_NOT_REACHED", "no hit answered out of request order");
        end
        if (drv.n_wait_passed == 0) begin
            omr_log::error("DESC_NOT_REACHED",
                           "no waiting request passed by a hit of another cell");
        end
        if (n_prefetch_hit == 0) begin
            omr_log::error("DESC_NOT_REACHED", "no prefetched hit");
        end
    endfunction
endclass
