// desc_dma: the DMA engine's read client as the descriptor cache sees it. Accepts refill
// requests with random ready, checks each against the send queues (64-byte aligned, whole
// segments, at most one cell, inside one QP's ring without crossing its end, never past the
// QP's producer index), and returns the data in request order after a random latency: packed
// beats, last on the final one, the request's tag, the ring contents at delivery time (a stale
// refill may see a reused slot), err on random beats (whole 64-byte segments then carry it).
// hold stops deliveries (the race and deny tests use it); force_err_qpn puts an error on segment
// force_err_seg of that QP's next refill. Records every refill (desc_refill) and counts, per QP,
// the refills with an error on some segment.
class desc_dma #(
    int DATA_W = 512
) extends omr_component;
    localparam int DB = DATA_W / 8;
    localparam int BPS = 64 / DB;  // beats per segment
    localparam int MAX_WQE_SEGS = 5;

    virtual tb_desc_if #(.DATA_W(DATA_W)) vif;
    desc_sq sqs[int unsigned];  // by QPN
    int unsigned sets;  // a QP's set is its QPN modulo sets (with one way, its cell)
    int unsigned slots;
    longint unsigned cycle;
    // Settings
    int unsigned ready_pct;
    int unsigned beat_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned err_ppm;  // per segment
    bit hold;
    int force_err_qpn;  // -1: none
    int unsigned force_err_seg;
    // State
    desc_refill pend[$];  // accepted, data not all delivered
    desc_refill all[$];
    protected bit dvalid;
    protected longint unsigned ready_at;
    int unsigned n_req;
    int unsigned n_races;
    int unsigned n_err_segs;
    int unsigned n_segs;
    int unsigned max_out;
    protected int unsigned err_refills[int unsigned];

    function new(string name, virtual tb_desc_if #(.DATA_W(DATA_W)) vif, int unsigned sets,
                 int unsigned slots);
        super.new(name);
        this.vif      = vif;
        this.sets     = sets;
        this.slots    = slots;
        ready_pct     = 100;
        beat_pct      = 100;
        lat_min       = 5;
        lat_max       = 20;
        err_ppm       = 0;
        hold          = 1'b0;
        force_err_qpn = -1;
        force_err_seg = 0;
        dvalid        = 1'b0;
        ready_at      = 0;
        n_req         = 0;
        n_races       = 0;
        n_err_segs    = 0;
        n_segs        = 0;
        max_out       = 0;
        cycle         = 0;
    endfunction

    function bit idle();
        return pend.size() == 0;
    endfunction

    function int unsigned err_refills_of(int unsigned q);
        return err_refills.exists(q) ? err_refills[q] : 0;
    endfunction

    function void kill();
        pend.delete();
        dvalid = 1'b0;
    endfunction

    protected function void classify(desc_refill r);
        foreach (sqs[q]) begin
            int s;
            s = sqs[q].slot_of(r.addr);
            if (s >= 0) begin
                r.qpn  = int'(q);
                r.slot = s;
                return;
            end
        end
    endfunction

    protected function void check_req(desc_refill r);
        desc_sq      sq;
        int unsigned pi_slot;
        int unsigned ahead;
        if (r.addr[5:0] != 0 || r.len == 0 || r.len % 64 != 0 || r.len > 64 * slots) begin
            omr_log::error("DESC_REFILL_SHAPE", $sformatf(
                           "%s: not whole segments of at most one cell", r.convert2string()));
        end
        if (r.qpn < 0) begin
            omr_log::error("DESC_REFILL_ADDR", $sformatf(
                           "%s: address outside every send queue", r.convert2string()));
            return;
        end
        sq = sqs[r.qpn];
        if (r.slot + int'(r.nseg) > int'(sq.ring_size())) begin
            omr_log::error("DESC_REFILL_RING_END", $sformatf(
                           "%s: crosses the end of the ring of %0d segments",
                           r.convert2string(),
                           sq.ring_size()
                           ));
        end
        // Segments from the refill's first slot up to the producer index, in ring order. The
        // address gives the SQ index only modulo the ring size: the first index is sq_pi - ahead
        // (reads past the producer index if ahead < nseg), or one ring earlier, which the cache
        // may still refill from if it is at or after the start of the WQE before the consumer
        // index (a window end left behind the consumer index by a refill error on the last
        // segment of a WQE longer than the cell); that reading is taken when it applies
        pi_slot = int'(sq.sq_pi) & (sq.ring_size() - 1);
        ahead   = (pi_slot - r.slot) & (sq.ring_size() - 1);
        if (sq.pending_segs() + MAX_WQE_SEGS >= ahead + sq.ring_size()) begin
            ahead = ahead + sq.ring_size();
        end
        if (r.nseg > ahead) begin
            omr_log::error("DESC_REFILL_PAST_PI", $sformatf(
                           "%s: reads %0d segments, only %0d posted from its slot (sq_pi %0d)",
                           r.convert2string(),
                           r.nseg,
                           ahead,
                           sq.sq_pi
                           ));
        end
    endfunction

    function void sample ();
        if (vif.rst) begin
            kill();
            return;
        end
        if (vif.rd_req_valid && vif.rd_req_ready) begin
            desc_refill r;
            r           = new();
            r.addr      = 64'(vif.rd_req_addr);
            r.len       = int'(vif.rd_req_len);
            r.tag       = vif.rd_req_tag;
            r.nseg      = r.len / 64;
            r.seg_err   = new[(r.nseg == 0) ? 1 : r.nseg];
            r.acc_cycle = cycle;
            classify(r);
            check_req(r);
            // A refill of another QP of the same set behind a refill whose data has not
            // started (with one way: the cell was taken over while the earlier refill was on
            // its way)
            foreach (pend[i]) begin
                if (!pend[i].started && pend[i].qpn >= 0 && r.qpn >= 0 &&
                    pend[i].qpn != r.qpn &&
                    (pend[i].qpn % int'(sets)) == (r.qpn % int'(sets))) begin
                    pend[i].raced = 1'b1;
                end
            end
            if (pend.size() == 0) ready_at = cycle + 64'(rng.range(lat_min, lat_max));
            pend.push_back(r);
            all.push_back(r);
            n_req++;
            if (pend.size() > max_out) max_out = pend.size();
        end
        if (dvalid && vif.rd_data_valid && vif.rd_data_ready) begin
            desc_refill r;
            r      = pend[0];
            dvalid = 1'b0;
            if (!r.started && r.raced) n_races++;
            r.started = 1'b1;
            r.beats_sent++;
            if (r.beats_sent == r.nseg * BPS) begin
                r.done_cycle = cycle;
                void'(pend.pop_front());
                if (pend.size() != 0) ready_at = cycle + 64'(rng.range(0, lat_max / 4));
            end
        end
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.rd_req_ready  <= 1'b0;
            vif.rd_data_valid <= 1'b0;
            return;
        end
        vif.rd_req_ready <= rng.percent(ready_pct);
        if (!dvalid && !hold && pend.size() != 0 && cycle >= ready_at && rng.percent(
                beat_pct
            )) begin
            desc_refill               r;
            bit          [DATA_W-1:0] d;
            int unsigned              seg;
            int unsigned              sub;
            bit          [     511:0] s;
            r   = pend[0];
            seg = r.beats_sent / BPS;
            sub = r.beats_sent % BPS;
            if (sub == 0 && r.qpn >= 0) begin
                bit any;
                any = 1'b0;
                foreach (r.seg_err[k]) if (k < seg && r.seg_err[k]) any = 1'b1;
                r.seg_err[seg] = rng.ppm(err_ppm);
                if (force_err_qpn == r.qpn && seg == 0) r.forced = 1'b1;
                if (r.forced && seg == force_err_seg) begin
                    r.seg_err[seg] = 1'b1;
                    force_err_qpn  = -1;
                end
                n_segs++;
                if (r.seg_err[seg]) n_err_segs++;
                if (r.seg_err[seg] && !any) begin
                    if (!err_refills.exists(r.qpn)) err_refills[r.qpn] = 0;
                    err_refills[r.qpn]++;
                end
            end
            if (r.qpn >= 0) begin
                desc_sq      q;
                int unsigned k;
                q = sqs[r.qpn];
                k = q.ring_size() - 1;
                k = (r.slot + seg) & k;
                s = q.ring[k];
            end else begin
                s = '0;
            end
            d = s[sub*DATA_W+:DATA_W];
            vif.rd_data_data <= d;
            vif.rd_data_last <= (r.beats_sent + 1 == r.nseg * BPS);
            vif.rd_data_tag  <= r.tag;
            vif.rd_data_err  <= r.seg_err[seg];
            dvalid = 1'b1;
        end
        vif.rd_data_valid <= dvalid;
    endfunction
endclass
