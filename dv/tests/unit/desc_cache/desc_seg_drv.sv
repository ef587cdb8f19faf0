// desc_seg_drv: the segmenter side of the descriptor cache. Presents the WQE requests queued by
// the test (todo) with unique tags, keeps the accepted ones by tag, takes responses with random
// ready and checks each against the send queue. Responses may come out of request order
// (Architecture, "WQE response"): the first beat's tag picks the outstanding request, the beats
// of one response are back to back with that tag. hit 0 is one beat with last; err only with
// hit 0, and only for a QP one of whose refills the DMA model answered with an error since its
// last err answer. A hit is nseg beats (nseg from the control segment, 0 or above 5 counting as
// 1; the test's send queues always hold whole WQEs), each equal to the segment posted at that SQ
// index, last on the final beat. A WQE longer than the cell gets its last segment from a refill:
// zeros if the DMA answered that segment with an error. Counts answers that overtook a request
// accepted earlier, and requests answered as hits after a hit of another set, accepted later,
// passed them. Completed requests go to the done queue for the test.
class desc_seg_drv #(
    int DATA_W = 512
) extends omr_component;
    virtual tb_desc_if #(.DATA_W(DATA_W)) vif;
    int unsigned slots;
    int unsigned sets;  // a QP's set is its QPN modulo sets (with one way, its cell)
    longint unsigned cycle;
    int unsigned ready_pct;
    desc_wreq todo[$];  // to present, in order
    desc_wreq acc[bit [7:0]];  // accepted, response outstanding, by tag
    desc_wreq done_q[$];  // answered, for the test
    protected desc_wreq cur;  // presented on the request port
    protected desc_wreq rsp;  // response under way (first beat taken, last not yet)
    protected int unsigned beat;
    protected bit [7:0] next_tag;
    protected longint unsigned acc_count;
    int unsigned n_req;
    int unsigned n_hit;
    int unsigned n_miss;  // hit 0, err included
    int unsigned n_err;
    int unsigned n_trunc;  // hits of WQEs longer than a cell
    int unsigned n_ooo;  // answers that overtook a request accepted earlier
    int unsigned n_ooo_hit;  // of which hits of another QP, data checked
    int unsigned n_wait_passed;  // hits after a hit of another set passed them
    int unsigned err_ans[int unsigned];  // err answers by QPN
    desc_dma #(DATA_W) dma;  // refill records: error flags, refills with errors by QPN
    int unsigned n_hit_beats[9];  // hits by number of beats

    function new(string name, virtual tb_desc_if #(.DATA_W(DATA_W)) vif, int unsigned slots,
                 int unsigned sets);
        super.new(name);
        this.vif      = vif;
        this.slots    = slots;
        this.sets     = sets;
        ready_pct     = 100;
        cur           = null;
        rsp           = null;
        beat          = 0;
        next_tag      = 8'(rng.range(0, 255));
        acc_count     = 0;
        n_req         = 0;
        n_hit         = 0;
        n_miss        = 0;
        n_err         = 0;
        n_trunc       = 0;
        n_ooo         = 0;
        n_ooo_hit     = 0;
        n_wait_passed = 0;
        foreach (n_hit_beats[i]) n_hit_beats[i] = 0;
        cycle = 0;
    endfunction

    function bit idle();
        return cur == null && todo.size() == 0 && acc.size() == 0;
    endfunction

    function int unsigned in_flight();
        return todo.size() + acc.size() + ((cur != null) ? 1 : 0);
    endfunction

    function int unsigned outstanding();
        return acc.size();
    endfunction

    function string state();
        string s;
        s = $sformatf(
            "presented %s, %0d to present, next tag 0x%02h, outstanding:",
            (cur == null) ? "none" : cur.convert2string(),
            todo.size(),
            next_tag
        );
        foreach (acc[t]) s = {s, " ", acc[t].convert2string()};
        return s;
    endfunction

    function void kill();
        todo.delete();
        acc.delete();
        cur  = null;
        rsp  = null;
        beat = 0;
        err_ans.delete();
    endfunction

    // The latest refill of this QP that started at the ring slot of idx: its first segment had
    // a DMA error
    protected function bit refill_err(desc_sq sq, bit [15:0] idx);
        int slot;
        slot = int'(idx) & (sq.ring_size() - 1);
        if (dma == null) return 1'b0;
        for (int i = dma.all.size() - 1; i >= 0; i--) begin
            if (dma.all[i].qpn == int'(sq.qpn) && dma.all[i].slot == slot &&
                dma.all[i].beats_sent != 0) begin
                return dma.all[i].seg_err[0];
            end
        end
        return 1'b0;
    endfunction

    // A response's end: counts, order against the other outstanding requests
    protected function void answered(desc_wreq r);
        bit overtook;
        r.beats      = beat;
        r.done       = 1'b1;
        r.done_cycle = cycle;
        acc.delete(r.tag);
        overtook = 1'b0;
        foreach (acc[t]) begin
            if (acc[t].acc_seq < r.acc_seq) begin
                overtook = 1'b1;
                if (r.hit && (acc[t].sq.qpn % sets) != (r.sq.qpn % sets)) acc[t].passed = 1'b1;
            end
        end
        if (overtook) begin
            n_ooo++;
            if (r.hit) n_ooo_hit++;
        end
        if (r.hit) begin
            n_hit++;
            if (r.passed) n_wait_passed++;
            if (desc_model::nseg_field(r.sq.expected(r.idx)) > slots) n_trunc++;
            n_hit_beats[beat]++;
        end else begin
            n_miss++;
        end
        if (r.err) begin
            int unsigned q;
            q = r.sq.qpn;
            n_err++;
            if (!err_ans.exists(q)) err_ans[q] = 0;
            err_ans[q]++;
            if (dma != null && err_ans[q] > dma.err_refills_of(q)) begin
                omr_log::error("DESC_RSP_ERR_SPURIOUS", $sformatf(
                               "%s: err answer %0d of QP %0d, only %0d of its refills had errors",
                               r.convert2string(),
                               err_ans[q],
                               q,
                               dma.err_refills_of(
                                   q
                               )
                               ));
            end
        end
        done_q.push_back(r);
        rsp  = null;
        beat = 0;
    endfunction

    protected function void check_beat();
        desc_wreq    r;
        int unsigned need;
        if (rsp == null) begin
            if (!acc.exists(vif.rsp_tag)) begin
                omr_log::error(
                    "DESC_RSP_TAG", $sformatf(
                    "response beat with tag 0x%02h, no outstanding request has it", vif.rsp_tag));
                return;
            end
            rsp     = acc[vif.rsp_tag];
            beat    = 0;
            rsp.hit = vif.rsp_hit;
            rsp.err = vif.rsp_err;
        end else if (vif.rsp_tag !== rsp.tag) begin
            omr_log::error("DESC_RSP_TAG", $sformatf(
                           "%s: response beat %0d has tag 0x%02h inside this response",
                           rsp.convert2string(),
                           beat,
                           vif.rsp_tag
                           ));
        end
        r = rsp;
        if (vif.rsp_err && (vif.rsp_hit || !vif.rsp_last || beat != 0)) begin
            omr_log::error("DESC_RSP_ERR", $sformatf(
                           "%s: err with hit=%0d last=%0d on beat %0d (err is hit 0, one beat)",
                           r.convert2string(),
                           vif.rsp_hit,
                           vif.rsp_last,
                           beat
                           ));
        end
        if (!r.hit) begin
            if (vif.rsp_hit || !vif.rsp_last) begin
                omr_log::error("DESC_RSP_MISS", $sformatf(
                               "%s: miss answered with hit=%0d last=%0d on beat %0d",
                               r.convert2string(),
                               vif.rsp_hit,
                               vif.rsp_last,
                               beat
                               ));
            end
        end else begin
            bit [511:0] exp;
            need = desc_model::nseg_field(r.sq.expected(r.idx));
            exp  = r.sq.expected(16'(r.idx + 16'(beat)));
            if (beat >= slots && refill_err(r.sq, 16'(r.idx + 16'(beat)))) exp = '0;
            if (!vif.rsp_hit) begin
                omr_log::error("DESC_RSP_HIT", $sformatf(
                               "%s: beat %0d of a hit has hit=0", r.convert2string(), beat));
            end
            if (vif.rsp_seg !== exp) begin
                omr_log::error("DESC_RSP_DATA", $sformatf(
                               {
                                   "%s: segment %0d is %0h..%0h (QP/index signature ",
                                   "%0h), expected ",
                                   "signature %0h"
                               },
                               r.convert2string(),
                               beat,
                               vif.rsp_seg[511:480],
                               vif.rsp_seg[31:0],
                               (beat == 0) ? vif.rsp_seg[255:224] : vif.rsp_seg[511:480],
                               (beat == 0) ? exp[255:224] : exp[511:480]
                               ));
            end
            if (vif.rsp_last !== (beat + 1 == need)) begin
                omr_log::error("DESC_RSP_LAST", $sformatf(
                               "%s: last=%0d on beat %0d of a %0d-segment hit",
                               r.convert2string(),
                               vif.rsp_last,
                               beat,
                               need
                               ));
            end
        end
        beat++;
        if (vif.rsp_last || beat >= 8) answered(r);
    endfunction

    function void sample ();
        if (vif.rst) begin
            kill();
            return;
        end
        if (cur != null && vif.req_valid && vif.req_ready) begin
            cur.acc_cycle = cycle;
            cur.acc_seq   = acc_count;
            acc_count++;
            acc[cur.tag] = cur;
            cur          = null;
            n_req++;
        end
        // the first cycle a response is offered (the hit latency does not include backpressure)
        if (vif.rsp_valid && rsp == null && acc.exists(
                vif.rsp_tag
            ) && !acc[vif.rsp_tag].presented) begin
            acc[vif.rsp_tag].presented   = 1'b1;
            acc[vif.rsp_tag].first_cycle = cycle;
        end
        if (vif.rsp_valid && vif.rsp_ready) check_beat();
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.req_valid <= 1'b0;
            vif.rsp_ready <= 1'b0;
            return;
        end
        // a tag is never reused while a request with it is outstanding (fewer than 256 are)
        if (cur == null && todo.size() != 0) begin
            while (acc.exists(next_tag)) next_tag++;
            cur     = todo.pop_front();
            cur.tag = next_tag;
            next_tag++;
        end
        vif.req_valid <= (cur != null);
        if (cur != null) begin
            vif.req_qpn     <= 16'(cur.sq.qpn);
            vif.req_idx     <= cur.idx;
            vif.req_sq_pi   <= cur.sq_pi;
            vif.req_sq_base <= cur.sq.sq_base[47:0];
            vif.req_sq_log  <= 4'(cur.sq.sq_log);
            vif.req_tag     <= cur.tag;
        end
        vif.rsp_ready <= rng.percent(ready_pct);
    endfunction
endclass
