// ack_ctx: the context cache as the ACK handling's client port sees it (Architecture, context
// cache client port): lines by QPN (held in the ack_qp objects); a request takes effect when
// accepted (a read returns the line as it is then, a masked write updates only its words, so a
// read after the client's own write returns the written data); read responses after a random
// latency, in request order per QP and in any order across QPs (tag as requested). Requests
// are accepted with probability ready_pct. Checks: read tags name a job slot (below NJOBS) with
// no other read in flight, s_ctx_rsp_ready is high whenever a response is presented, every
// write has the mask of words 9 and 15 exactly. Each write is handed to the model in the cycle
// it is accepted (before it is applied), each read response when it is presented. A test may
// hold the read responses of a QP (hold[qpn] set): they are presented once it is cleared.
class ack_ctx extends omr_component;
    typedef struct {
        int unsigned qpn;
        bit [7:0] tag;
        bit [1023:0] data;
        longint unsigned due;
    } rsp_t;

    virtual tb_ack_if vif;
    ack_model model;
    int unsigned njobs;
    longint unsigned cycle;
    int unsigned ready_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned slow_pct;  // share of reads with lat_slow extra cycles
    int unsigned lat_slow;
    bit hold[int unsigned];  // QPs whose read responses are held
    protected rsp_t pend[$];
    protected longint unsigned last_due[int unsigned];
    protected bit tag_busy[int unsigned];
    protected bit rvalid;
    protected bit req_seen;
    protected longint unsigned req_first;
    int unsigned n_rd;
    int unsigned n_wr;
    int unsigned n_ooo;  // responses returned ahead of an older one of another QP
    longint unsigned last_wr_cycle;

    function new(string name, virtual tb_ack_if vif, ack_model model, int unsigned njobs);
        super.new(name);
        this.vif      = vif;
        this.model    = model;
        this.njobs    = njobs;
        ready_pct     = 100;
        lat_min       = 8;
        lat_max       = 8;
        slow_pct      = 0;
        lat_slow      = 0;
        rvalid        = 1'b0;
        req_seen      = 1'b0;
        n_rd          = 0;
        n_wr          = 0;
        n_ooo         = 0;
        last_wr_cycle = 0;
        cycle         = 0;
    endfunction

    function bit idle();
        return pend.size() == 0 && !rvalid;
    endfunction

    // A read of QP q accepted and not yet answered
    function bit reading(int unsigned q);
        foreach (pend[i]) if (pend[i].qpn == q) return 1'b1;
        return 1'b0;
    endfunction

    function void sample ();
        if (vif.rst) begin
            pend.delete();
            rvalid   = 1'b0;
            req_seen = 1'b0;
            return;
        end
        if (rvalid && !vif.ctx_rsp_ready) begin
            omr_log::error("ACK_CTX_RSP_READY", "s_ctx_rsp_ready low with a response presented");
        end
        if (vif.ctx_req_valid && !req_seen) begin
            req_seen  = 1'b1;
            req_first = cycle;
        end
        if (vif.ctx_req_valid && vif.ctx_req_ready) begin
            int unsigned q;
            ack_qp       p;
            q        = int'(vif.ctx_req_qpn);
            req_seen = 1'b0;
            p        = model.qp(q);
            if (p != null && vif.ctx_req_write) begin
                n_wr++;
                last_wr_cycle = cycle;
                if (vif.ctx_req_wmask != 16'h8200) begin
                    omr_log::error(
                        "ACK_CTX_MASK", $sformatf(
                        "QP %0d write mask %04h, words 9 and 15 expected", q, vif.ctx_req_wmask));
                end
                model.write_accepted(q, vif.ctx_req_wdata[64*9+:64], vif.ctx_req_wdata[64*15+:64],
                                     cycle);
                for (int w = 0; w < 16; w++) begin
                    if (vif.ctx_req_wmask[w]) p.line[64*w+:64] = vif.ctx_req_wdata[64*w+:64];
                end
            end else if (p != null) begin
                rsp_t        r;
                int unsigned lat;
                int unsigned t;
                n_rd++;
                t = int'(vif.ctx_req_tag);
                if (t >= njobs || (tag_busy.exists(t) && tag_busy[t])) begin
                    omr_log::error("ACK_CTX_TAG", $sformatf(
                                   "context read tag %0d: not a free job slot (%0d slots)", t, njobs
                                   ));
                end
                tag_busy[t] = 1'b1;
                lat         = rng.range(lat_min, lat_max);
                if (rng.percent(slow_pct)) lat += lat_slow;
                r.qpn  = q;
                r.tag  = vif.ctx_req_tag;
                r.data = p.line;
                r.due  = cycle + lat;
                // responses of one QP in request order
                if (last_due.exists(q) && r.due <= last_due[q]) r.due = last_due[q] + 1;
                last_due[q] = r.due;
                pend.push_back(r);
            end
        end
        if (rvalid) begin
            // the response presented in this cycle is taken (ready is always high)
            rvalid = 1'b0;
        end
    endfunction

    function void drive();
        int best;
        best = -1;
        if (!vif.rst && !rvalid) begin
            foreach (pend[i]) begin
                if (pend[i].due <= cycle && !(hold.exists(
                        pend[i].qpn
                    ) && hold[pend[i].qpn]) && (best < 0 || pend[i].due < pend[best].due))
                    best = i;
            end
        end
        if (best >= 0) begin
            if (best != 0) n_ooo++;
            vif.ctx_rsp_valid <= 1'b1;
            vif.ctx_rsp_tag   <= pend[best].tag;
            vif.ctx_rsp_data  <= pend[best].data;
            tag_busy[int'(pend[best].tag)] = 1'b0;
            model.read_answered(pend[best].qpn, pend[best].data, cycle);
            pend.delete(best);
            rvalid = 1'b1;
        end else begin
            vif.ctx_rsp_valid <= 1'b0;
        end
        vif.ctx_req_ready <= !vif.rst && rng.percent(ready_pct);
    endfunction
endclass
