// ack_mem: DRAM holding the send queues, and the DMA read client (Architecture, DMA read
// client) as the ACK handling's WQE re-reads see it. Accepts requests with random ready and
// checks each: 64-byte aligned, whole segments, at most READ_SEGS of them, inside one QP's ring
// without crossing its end, tag below NJOBS with no other request of that tag in flight.
// Returns the data in request order after a random latency: packed beats of DATA_W bits, last
// on the final one, the request's tag, the ring contents at delivery; data valid with
// probability beat_pct, held while s_rd_data_ready is low. force_err_qpn puts err on every beat
// of that QP's next request (an AXI error on the re-read).
class ack_mem extends omr_component;
    typedef struct {
        bit [47:0] addr;
        int unsigned nbytes;
        bit [7:0] tag;
        int qpn;
        longint unsigned due;
        int unsigned beat;
        bit err;
    } req_t;

    virtual tb_ack_if vif;
    int unsigned data_w;
    int unsigned njobs;
    int unsigned read_segs;
    longint unsigned cycle;
    bit [511:0] seg[longint unsigned];  // by address / 64
    ack_qp qps[int unsigned];
    int unsigned ready_pct;
    int unsigned beat_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    int force_err_qpn;
    protected req_t pend[$];
    protected bit tag_busy[int unsigned];
    protected bit dvalid;
    int unsigned n_req;
    int unsigned n_beats;
    int unsigned n_err_req;
    longint unsigned n_segs;

    function new(string name, virtual tb_ack_if vif, int unsigned data_w, int unsigned njobs,
                 int unsigned read_segs);
        super.new(name);
        this.vif       = vif;
        this.data_w    = data_w;
        this.njobs     = njobs;
        this.read_segs = read_segs;
        ready_pct      = 100;
        beat_pct       = 100;
        lat_min        = 10;
        lat_max        = 30;
        force_err_qpn  = -1;
        dvalid         = 1'b0;
        n_req          = 0;
        n_beats        = 0;
        n_err_req      = 0;
        n_segs         = 0;
        cycle          = 0;
    endfunction

    function bit idle();
        return pend.size() == 0;
    endfunction

    function void write_seg(bit [63:0] addr, bit [511:0] d);
        seg[longint'(addr>>6)] = d;
    endfunction

    protected function int find_qp(bit [47:0] a, int unsigned nbytes);
        foreach (qps[q]) begin
            longint unsigned lo;
            longint unsigned hi;
            lo = longint'(qps[q].sq_base);
            hi = lo + (longint'(64) << qps[q].sq_log);
            if (longint'(a) >= lo && longint'(a) < hi) begin
                if (longint'(a) + nbytes > hi) begin
                    omr_log::error("ACK_RD_REQ", $sformatf(
                                   "re-read %h + %0d crosses the end of QP %0d's ring", a, nbytes, q
                                   ));
                end
                return int'(q);
            end
        end
        return -1;
    endfunction

    function void sample ();
        if (vif.rst) begin
            pend.delete();
            tag_busy.delete();
            dvalid = 1'b0;
            return;
        end
        if (vif.rd_req_valid && vif.rd_req_ready) begin
            req_t        r;
            int unsigned t;
            r.addr   = vif.rd_req_addr;
            r.nbytes = int'(vif.rd_req_len);
            r.tag    = vif.rd_req_tag;
            t        = int'(r.tag);
            n_req++;
            if (r.addr[5:0] != 0 || r.nbytes == 0 || r.nbytes % 64 != 0 ||
                r.nbytes > 64 * read_segs) begin
                omr_log::error("ACK_RD_REQ", $sformatf(
                               "re-read %h len %0d: not whole 64-byte segments, at most %0d",
                               r.addr,
                               r.nbytes,
                               read_segs
                               ));
            end
            if (t >= njobs || (tag_busy.exists(t) && tag_busy[t])) begin
                omr_log::error("ACK_RD_TAG", $sformatf(
                               "re-read tag %0d: not a job slot without a request in flight", t));
            end
            tag_busy[t] = 1'b1;
            r.qpn       = find_qp(r.addr, r.nbytes);
            if (r.qpn < 0) begin
                omr_log::error("ACK_RD_REQ", $sformatf("re-read %h outside every send queue", r.addr
                               ));
            end
            n_segs += r.nbytes / 64;
            r.err = r.qpn >= 0 && r.qpn == force_err_qpn;
            if (r.err) begin
                force_err_qpn = -1;
                n_err_req++;
            end
            r.due = cycle + rng.range(lat_min, lat_max);
            if (pend.size() != 0 && r.due < pend[$].due) r.due = pend[$].due;
            r.beat = 0;
            pend.push_back(r);
        end
        if (dvalid && vif.rd_data_ready) begin
            n_beats++;
            pend[0].beat++;
            if (pend[0].beat * data_w >= pend[0].nbytes * 8) begin
                tag_busy[int'(pend[0].tag)] = 1'b0;
                void'(pend.pop_front());
            end
            dvalid = 1'b0;
        end else if (dvalid) begin
            dvalid = 1'b1;  // held
        end
    endfunction

    function void drive();
        if (!dvalid && pend.size() != 0 && pend[0].due <= cycle && rng.percent(beat_pct)) begin
            bit          [511:0] d;
            int unsigned         off;
            off = pend[0].beat * data_w / 8;
            d   = '0;
            for (int unsigned b = 0; b < data_w / 8; b++) begin
                longint unsigned         a;
                bit              [511:0] s;
                a         = longint'(pend[0].addr) + off + b;
                s         = seg.exists(a >> 6) ? seg[a>>6] : '0;
                d[8*b+:8] = s[8*(a%64)+:8];
            end
            vif.rd_data_valid <= 1'b1;
            vif.rd_data_data  <= d;
            vif.rd_data_tag   <= pend[0].tag;
            vif.rd_data_err   <= pend[0].err;
            vif.rd_data_last  <= (pend[0].beat + 1) * data_w >= pend[0].nbytes * 8;
            dvalid = 1'b1;
        end else if (!dvalid) begin
            vif.rd_data_valid <= 1'b0;
        end
        vif.rd_req_ready <= !vif.rst && rng.percent(ready_pct);
    endfunction
endclass
