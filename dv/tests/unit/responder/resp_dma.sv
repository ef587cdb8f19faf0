// resp_dma: the DMA engine's scatter write client as the responder sees it (architecture
// document, DMA write client): requests and data accepted with random ready and independently
// (data may come before its request), one response per request in request order after a
// random latency, SLVERR/DECERR on some responses. Each completed write (request and all its
// packed beats, last on the final one) is checked against the model's next placement: address,
// length and bytes, and the tag equal to the request count modulo 256.
// Error responses: at most one per QP until the QP is re-created, on at most ERR_QPS QPs at a
// time (the responder's scatter-error table holds 4), ten times as often on writes of a
// message with immediate (so that a receive CQE waits for the failed write). From the moment
// an error is chosen the source holds the QP's new headers (model.hold), and the error
// response is presented only while no header of the QP is presented, so the responder takes
// it with every header of the QP accepted before it and none after it until its NAK is seen;
// if a header of the QP stays presented for ERR_WAIT cycles the response goes out without
// the error. When the responder takes an error response the model is told
// (scatter_error).
class resp_dma #(
    int DATA_W = 512
) extends omr_component;
    localparam int DB = DATA_W / 8;
    typedef struct {
        longint unsigned addr;
        int unsigned len;
        bit [7:0] tag;
    } req_t;
    typedef struct {
        bit [7:0] tag;
        longint unsigned due;
        bit err;
        int unsigned qpn;
        int unsigned idx;  // request number since the reset
    } rsp_t;
    localparam int unsigned ERR_QPS = 2;
    localparam int unsigned ERR_WAIT = 64;

    virtual tb_resp_if #(.DATA_W(DATA_W)) vif;
    resp_model model;
    longint unsigned cycle;
    int unsigned req_ready_pct;
    int unsigned data_ready_pct;
    int unsigned err_pct;
    protected req_t reqs[$];
    protected bit [DATA_W-1:0] beats[$];
    protected bit lasts[$];
    protected rsp_t rsps[$];
    protected bit bvalid;
    protected rsp_t cur_rsp;  // the response presented while bvalid
    protected int unsigned err_wait;
    int unsigned n_req;  // since the last reset (the tag count)
    int unsigned n_total;
    int unsigned n_err;
    int unsigned n_placed_bytes;
    int unsigned n_err_cancel;  // errors not given: a header of the QP stayed presented
    protected int unsigned req_idx[$];  // request number of each queued request

    function new(string name, virtual tb_resp_if #(.DATA_W(DATA_W)) vif, resp_model model);
        super.new(name);
        this.vif       = vif;
        this.model     = model;
        req_ready_pct  = 80;
        data_ready_pct = 80;
        err_pct        = 0;
        bvalid         = 1'b0;
        n_req          = 0;
        n_total        = 0;
        n_err          = 0;
        n_placed_bytes = 0;
        n_err_cancel   = 0;
        err_wait       = 0;
        cycle          = 0;
    endfunction

    // An error may be chosen for a write of this QP: ready-to-send, no error of its own yet
    // (until re-created), and fewer than ERR_QPS QPs held or failed
    protected function bit may_fail(int unsigned qpn);
        int unsigned n;
        if (model.hold.exists(qpn) || model.qps[qpn].rsp_err) return 1'b0;
        n = model.hold.size();
        foreach (model.qps[q]) if (model.qps[q].rsp_err && !model.hold.exists(q)) n++;
        return n < ERR_QPS;
    endfunction

    function bit idle();
        return reqs.size() == 0 && beats.size() == 0 && rsps.size() == 0 && !bvalid;
    endfunction

    protected function void match();
        while (reqs.size() != 0 && beats.size() >= (reqs[0].len + DB - 1) / DB) begin
            req_t               r;
            int unsigned        nb;
            resp_model::place_t w;
            rsp_t               b;
            r     = reqs.pop_front();
            b.idx = req_idx.pop_front();
            nb    = (r.len + DB - 1) / DB;
            if (model.exp_place.size() == 0) begin
                omr_log::error("RESP_WR_UNEXPECTED", $sformatf(
                               "write addr 0x%012h len %0d: no placement expected", r.addr, r.len));
                for (int unsigned k = 0; k < nb; k++) begin
                    void'(beats.pop_front());
                    void'(lasts.pop_front());
                end
                continue;
            end
            w = model.exp_place.pop_front();
            if (r.addr != w.addr || r.len != w.len) begin
                omr_log::error("RESP_WR_REQ", $sformatf(
                               "write addr 0x%012h len %0d, expected addr 0x%012h len %0d for %s",
                               r.addr,
                               r.len,
                               w.addr,
                               w.len,
                               w.pkt.convert2string()
                               ));
            end
            for (int unsigned k = 0; k < nb; k++) begin
                bit [DATA_W-1:0] d;
                bit              l;
                d = beats.pop_front();
                l = lasts.pop_front();
                if (l != (k + 1 == nb)) begin
                    omr_log::error("RESP_WR_LAST", $sformatf(
                                   "write of %0d beats: last=%0d on beat %0d", nb, l, k));
                end
                for (int unsigned j = 0; j < DB; j++) begin
                    int unsigned o;
                    o = k * DB + j;
                    if (o < w.len && o < r.len && d[8*j+:8] !== w.data[o]) begin
                        omr_log::error("RESP_WR_DATA", $sformatf(
                                       "%s: payload byte %0d is 0x%02h, expected 0x%02h",
                                       w.pkt.convert2string(),
                                       o,
                                       d[8*j+:8],
                                       w.data[o]
                                       ));
                        break;
                    end
                end
            end
            n_placed_bytes += r.len;
            b.tag = r.tag;
            b.due = cycle + 64'(rng.range(5, 60));
            b.qpn = w.pkt.qpn;
            b.err = 1'b0;
            if (err_pct != 0 && may_fail(
                    b.qpn
                ) && rng.percent(
                    w.pkt.is_imm() ? 10 * err_pct : err_pct
                )) begin
                b.err             = 1'b1;
                model.hold[b.qpn] = 1'b1;
            end
            rsps.push_back(b);
        end
    endfunction

    function void sample ();
        if (vif.rst) begin
            n_req = 0;
            reqs.delete();
            req_idx.delete();
            beats.delete();
            lasts.delete();
            rsps.delete();
            bvalid = 1'b0;
            return;
        end
        if (vif.wr_req_valid && vif.wr_req_ready) begin
            req_t r;
            r.addr = 64'(vif.wr_req_addr);
            r.len  = int'(vif.wr_req_len);
            r.tag  = vif.wr_req_tag;
            if (r.tag != 8'(n_req)) begin
                omr_log::error(
                    "RESP_WR_TAG", $sformatf(
                    "write request %0d has tag %0d, not the request count modulo 256", n_req, r.tag
                    ));
            end
            req_idx.push_back(n_req);
            n_req++;
            n_total++;
            reqs.push_back(r);
        end
        if (vif.wr_data_valid && vif.wr_data_ready) begin
            beats.push_back(vif.wr_data_data);
            lasts.push_back(vif.wr_data_last);
        end
        match();
        if (bvalid && vif.wr_rsp_ready) begin
            bvalid = 1'b0;
            if (cur_rsp.err) model.scatter_error(cur_rsp.qpn, cur_rsp.idx);
        end
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.wr_req_ready  <= 1'b0;
            vif.wr_data_ready <= 1'b0;
            vif.wr_rsp_valid  <= 1'b0;
            return;
        end
        vif.wr_req_ready  <= rng.percent(req_ready_pct);
        vif.wr_data_ready <= rng.percent(data_ready_pct);
        if (!bvalid && rsps.size() != 0 && rsps[0].due <= cycle) begin
            // an error response waits while a header of its QP is presented (see above)
            if (rsps[0].err && model.src_cur_qpn == int'(rsps[0].qpn)) begin
                err_wait++;
                if (err_wait >= ERR_WAIT) begin
                    rsps[0].err = 1'b0;
                    model.hold.delete(rsps[0].qpn);
                    n_err_cancel++;
                end
            end
            if (!rsps[0].err || model.src_cur_qpn != int'(rsps[0].qpn)) begin
                rsp_t b;
                b        = rsps.pop_front();
                err_wait = 0;
                vif.wr_rsp_tag <= b.tag;
                vif.wr_rsp_err <= b.err;
                if (b.err) n_err++;
                cur_rsp = b;
                bvalid  = 1'b1;
            end
        end
        vif.wr_rsp_valid <= bvalid;
    endfunction
endclass
