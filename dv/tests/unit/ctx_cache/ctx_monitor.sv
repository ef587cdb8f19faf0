// ctx_monitor: observes the five client ports, the counter events, init_done and the DMA request
// handshakes once per cycle (values before the rising edge) and:
// - hands every accepted request to the scoreboard (acceptance order is the order of the model)
//   and every response to it (responses of an edge first: they belong to earlier acceptances);
// - checks one acceptance per cycle at most (the Context cache document: acceptance order is a
// total   order; MULTI_ACCEPT), every ready low until init_done (INIT_READY) and init_done within
//   init_limit cycles of reset (INIT_TIMEOUT);
// - checks that the cache holds valid and payload until accepted on its response ports and DMA
//   requests (HOLD_*);
// - counts, from the last reset on, accepted requests, stall cycles (a request valid and none
//   accepted) and each counter event, for the environment's consistency checks; and, from the
//   start, accepted requests per client and per QP (accepts), for the tests' preconditions;
// - samples coverage: each event pulse, each accepted request with its classification;
// - takes the QP error reports (m_qperr_*, the Context cache document, "Errors"): valid and
//   payload held until taken (HOLD), status OMR_CQS_LOC_DMA_ERR (QPERR_STATUS), each report one
//   the test announced with expect_qperr (QPERR_UNEXPECTED); reports taken counted per epoch.
class ctx_monitor extends omr_component;
    virtual ctx_client_if           cvif                       [5];
    virtual ctx_status_if           svif;
    virtual ctx_dma_if              dvif;
    ctx_client_driver               drv                        [5];
    ctx_scoreboard                  sb;
    ctx_coverage                    cov;
    ctx_model                       model;
    ctx_dma_responder               dma;
    longint unsigned                init_limit;
    // Epoch (since the last reset) figures
    longint unsigned                ep_start;
    longint unsigned                ep_accept;
    longint unsigned                ep_accept_rd;
    longint unsigned                ep_stall;
    longint unsigned                ep_rsp;
    longint unsigned                ep_evt                     [8];
    longint unsigned                ep_qperr;
    // QP error reports: announced and not yet seen, per QP; all reports seen (all epochs)
    int unsigned                    qperr_exp[int unsigned];
    longint unsigned                n_qperr;
    int unsigned                    qperr_log                  [$];
    bit                             init_seen;
    longint unsigned                init_cycles;
    // Requests accepted per client since the start (all epochs)
    longint unsigned                n_accept_client            [5];
    // Requests accepted per QP since the start (all epochs)
    longint unsigned                n_accept_qp[int unsigned];
    // Requests accepted while the QP's write-back had no response, per QP
    longint unsigned                race_accepts[int unsigned];
    // Previous-cycle values for the hold checks
    protected bit                   p_rsp_wait                 [5];
    protected bit          [   7:0] p_rsp_tag                  [5];
    protected bit          [1023:0] p_rsp_data                 [5];
    protected bit                   p_rd_wait;
    protected bit          [  47:0] p_rd_addr;
    protected bit          [  12:0] p_rd_len;
    protected bit          [   7:0] p_rd_tag;
    protected bit                   p_wr_wait;
    protected bit          [  47:0] p_wr_addr;
    protected bit          [  12:0] p_wr_len;
    protected bit          [   7:0] p_wr_tag;
    protected bit                   p_wd_wait;
    protected bit          [ 511:0] p_wd_data;
    protected bit                   p_wd_last;
    protected bit                   p_qe_wait;
    protected bit          [  15:0] p_qe_qpn;
    protected bit          [   7:0] p_qe_status;
    protected int unsigned          n_init_err;

    function new(string name);
        super.new(name);
        init_limit = 100000;
        foreach (n_accept_client[i]) n_accept_client[i] = 0;
        n_qperr = 0;
        new_epoch(0);
    endfunction

    function void new_epoch(longint unsigned cyc);
        ep_start     = cyc;
        ep_accept    = 0;
        ep_accept_rd = 0;
        ep_stall     = 0;
        ep_rsp       = 0;
        foreach (ep_evt[i]) ep_evt[i] = 0;
        ep_qperr    = 0;
        p_qe_wait   = 1'b0;
        init_seen   = 1'b0;
        init_cycles = 0;
        n_init_err  = 0;
        foreach (p_rsp_wait[i]) p_rsp_wait[i] = 1'b0;
        p_rd_wait = 1'b0;
        p_wr_wait = 1'b0;
        p_wd_wait = 1'b0;
    endfunction

    // The test announces a QP error report of qpn (a fill it made fail, a write-back it made fail
    // three times)
    function void expect_qperr(int unsigned qpn);
        qperr_exp[qpn] = qperr_exp.exists(qpn) ? qperr_exp[qpn] + 1 : 1;
    endfunction

    function int unsigned qperr_pending(int unsigned qpn);
        return qperr_exp.exists(qpn) ? qperr_exp[qpn] : 0;
    endfunction

    function int unsigned qperr_pending_all();
        int unsigned n;
        n = 0;
        foreach (qperr_exp[k]) n += qperr_exp[k];
        return n;
    endfunction

    protected function void take_qperr(longint unsigned cyc);
        int unsigned q;
        q = int'(svif.qperr_qpn);
        n_qperr++;
        ep_qperr++;
        qperr_log.push_back(q);
        if (svif.qperr_status != `OMR_CQS_LOC_DMA_ERR) begin
            omr_log::error("QPERR_STATUS", $sformatf(
                           "cycle %0d: QP error report of QP %0d with status %0d, expected %0d",
                           cyc,
                           q,
                           svif.qperr_status,
                           `OMR_CQS_LOC_DMA_ERR
                           ));
        end
        if (qperr_pending(q) == 0) begin
            omr_log::error(
                "QPERR_UNEXPECTED", $sformatf(
                "cycle %0d: QP error report of QP %0d, with no failed fill or write-back", cyc, q));
        end else begin
            qperr_exp[q]--;
            omr_log::info(name, $sformatf("cycle %0d: QP error report of QP %0d", cyc, q));
        end
    endfunction

    function longint unsigned races(int unsigned qpn);
        return race_accepts.exists(qpn) ? race_accepts[qpn] : 0;
    endfunction

    function longint unsigned accepts(int unsigned qpn);
        return n_accept_qp.exists(qpn) ? n_accept_qp[qpn] : 0;
    endfunction

    protected function void hold_error(string what, longint unsigned cyc);
        omr_log::error(
            "HOLD", $sformatf(
            "cycle %0d: %s: valid dropped or payload changed before the handshake", cyc, what));
    endfunction

    protected function void check_holds(longint unsigned cyc);
        for (int c = 0; c < 5; c++) begin
            if (p_rsp_wait[c] && (!cvif[c].rsp_valid || cvif[c].rsp_tag != p_rsp_tag[c] ||
                                  cvif[c].rsp_data != p_rsp_data[c])) begin
                hold_error($sformatf("client %0d response", c), cyc);
            end
            p_rsp_wait[c] = cvif[c].rsp_valid && !cvif[c].rsp_ready;
            p_rsp_tag[c]  = cvif[c].rsp_tag;
            p_rsp_data[c] = cvif[c].rsp_data;
        end
        if (p_rd_wait && (!dvif.rd_req_valid || dvif.rd_req_addr != p_rd_addr ||
                          dvif.rd_req_len != p_rd_len || dvif.rd_req_tag != p_rd_tag)) begin
            hold_error("DMA read request", cyc);
        end
        p_rd_wait = dvif.rd_req_valid && !dvif.rd_req_ready;
        p_rd_addr = dvif.rd_req_addr;
        p_rd_len  = dvif.rd_req_len;
        p_rd_tag  = dvif.rd_req_tag;
        if (p_wr_wait && (!dvif.wr_req_valid || dvif.wr_req_addr != p_wr_addr ||
                          dvif.wr_req_len != p_wr_len || dvif.wr_req_tag != p_wr_tag)) begin
            hold_error("DMA write request", cyc);
        end
        p_wr_wait = dvif.wr_req_valid && !dvif.wr_req_ready;
        p_wr_addr = dvif.wr_req_addr;
        p_wr_len  = dvif.wr_req_len;
        p_wr_tag  = dvif.wr_req_tag;
        if (p_wd_wait && (!dvif.wr_data_valid || dvif.wr_data_data != p_wd_data ||
                          dvif.wr_data_last != p_wd_last)) begin
            hold_error("DMA write data", cyc);
        end
        p_wd_wait = dvif.wr_data_valid && !dvif.wr_data_ready;
        p_wd_data = dvif.wr_data_data;
        p_wd_last = dvif.wr_data_last;
        if (p_qe_wait && (!svif.qperr_valid || svif.qperr_qpn != p_qe_qpn ||
                          svif.qperr_status != p_qe_status)) begin
            hold_error("QP error report", cyc);
        end
        p_qe_wait   = svif.qperr_valid && !svif.qperr_ready;
        p_qe_qpn    = svif.qperr_qpn;
        p_qe_status = svif.qperr_status;
    endfunction

    function void step(longint unsigned cyc);
        int     n_acc;
        bit     any_valid;
        ctx_req r;
        int     cls;
        // Initialization after reset
        if (!init_seen) begin
            if (svif.init_done) begin
                init_seen   = 1'b1;
                init_cycles = cyc - ep_start;
                omr_log::info(name, $sformatf("init_done %0d cycles after reset", init_cycles));
            end else if (cyc - ep_start == init_limit) begin
                omr_log::error("INIT_TIMEOUT", $sformatf(
                               "init_done still low %0d cycles after reset", init_limit));
            end
        end
        check_holds(cyc);
        if (svif.qperr_valid && svif.qperr_ready) take_qperr(cyc);
        // Responses
        for (int c = 0; c < 5; c++) begin
            if (cvif[c].rsp_valid && cvif[c].rsp_ready) begin
                sb.response(c, cvif[c].rsp_tag, cvif[c].rsp_data, cyc);
                drv[c].on_response(cvif[c].rsp_tag);
                ep_rsp++;
            end
        end
        // Acceptances
        n_acc     = 0;
        any_valid = 1'b0;
        for (int c = 0; c < 5; c++) begin
            if (!svif.init_done && cvif[c].req_ready && n_init_err < 5) begin
                n_init_err++;
                omr_log::error("INIT_READY", $sformatf(
                               "cycle %0d: client %0d ready high before init_done", cyc, c));
            end
            any_valid |= cvif[c].req_valid;
            if (cvif[c].req_valid && cvif[c].req_ready) begin
                n_acc++;
                r = drv[c].cur;
                if (r == null || 32'(cvif[c].req_qpn) != r.qpn || cvif[c].req_tag != r.tag ||
                    cvif[c].req_write != r.write) begin
                    omr_log::error(
                        "TB_DRIVER", $sformatf(
                        "cycle %0d: client %0d accepted a request the driver does not hold", cyc, c
                        ));
                    continue;
                end
                if (!model.loaded(r.qpn)) cls = ctx_coverage::CLS_COLD;
                else if (dma.fill_outstanding(r.qpn)) cls = ctx_coverage::CLS_FILL;
                else if (dma.wb_outstanding(r.qpn)) cls = ctx_coverage::CLS_WB;
                else cls = ctx_coverage::CLS_OTHER;
                if (cls == ctx_coverage::CLS_WB) begin
                    race_accepts[r.qpn] = races(r.qpn) + 1;
                end
                cov.sample_req(c, r.write, cls);
                sb.accept(r, cyc);
                drv[c].on_accept();
                ep_accept++;
                n_accept_client[c]++;
                n_accept_qp[r.qpn] = accepts(r.qpn) + 1;
                if (!r.write) ep_accept_rd++;
            end
        end
        if (n_acc > 1) begin
            omr_log::error("MULTI_ACCEPT", $sformatf(
                           "cycle %0d: %0d client requests accepted in one cycle", cyc, n_acc));
        end
        if (any_valid && n_acc == 0) ep_stall++;
        // Counter events
        for (int b = 0; b < 8; b++) begin
            if (svif.evt[b]) begin
                ep_evt[b]++;
                cov.sample_evt(b);
            end
        end
    endfunction

    virtual function void report();
        if (qperr_pending_all() != 0) begin
            omr_log::error("QPERR_MISSING", $sformatf(
                           "%0d QP error reports announced and never taken", qperr_pending_all()));
        end
        super.report();
    endfunction
endclass
