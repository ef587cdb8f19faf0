// ctx_dma_responder: memory behind the context cache's DMA read and write clients
// (the Architecture document, "DMA read client", "DMA write client"), on the backdoor DRAM.
// Reads: a request (128 bytes at cfg_ctx_base + 128 * qpn, the Context cache document) is answered
// with its bytes packed into DATA_W beats, tag on every beat, after rd_lat_fixed + 0..rd_lat_rand
// cycles, strictly in request order (the DMA engine returns a client's data in request order),
// with random gaps; at most max_rd_out requests outstanding; random ready.
// Writes: requests and data beats are taken with random ready (data may come before its
// request; beats belong to requests in request order, last on a request's final beat); the
// response comes wr_lat_fixed + 0..wr_lat_rand cycles after the request's last beat, in request
// order, with random gaps, unless the test holds back the responses of a QP (hold_line) or all
// of them (hold_all), for at most hold_limit cycles; wr_req_block holds back the write request
// of QP wr_req_block_qpn (and so every request behind it; the others are taken at most every
// other cycle, as ready is raised only for a request already seen waiting). A write reaches
// DRAM at its response handshake, the earliest point at which the cache may rely on it.
// Hazards of the memory system the cache must not depend on: a read of a line while a write of
// it has no response (read data would be undefined) is reported (DMA_RAW_HAZARD) and answered
// with random bytes; a second write of a line while one is outstanding (DMA_WAW_HAZARD) and a
// write-back of a line whose fill is outstanding (DMA_WB_DURING_FILL) are reported. A second
// fill of a QP (DMA_DUP_FILL) or of a set (DMA_SET_FILLS) while one is outstanding breaks the
// merging of misses and the one fill per set of the cache.
// Error injection: the next fill of a QP with err on every beat or on one random beat
// (inject_rd_err), the next write
// response of a QP with err, leaving DRAM unchanged (inject_wr_err). The read data of a QP's
// fills can be held back (hold_fill) for at most hold_limit cycles; the fills behind it wait too
// (request order). Per QP the responder counts fill requests (fill_requests) and write requests
// (wb_requests); a write request of a QP whose previous write was answered with an error is
// counted as a resend (ep_wr_retry). Every written-back line is
// checked against the reference model's line history when its last beat arrives.
class ctx_dma_responder extends omr_component;
    virtual ctx_dma_if vif;
    ctx_tb_cfg cfg;
    ctx_dram dram;
    ctx_model model;
    ctx_coverage cov;
    // Settings
    int unsigned rd_lat_fixed;
    int unsigned rd_lat_rand;
    int unsigned wr_lat_fixed;
    int unsigned wr_lat_rand;
    int unsigned rd_req_ready_pct;
    int unsigned rd_gap_pct;
    int unsigned wr_req_ready_pct;
    int unsigned wr_data_ready_pct;
    int unsigned wr_rsp_gap_pct;
    bit hold_all;
    int unsigned hold_limit;
    bit wr_req_block;  // hold back the write request of a QP
    int unsigned wr_req_block_qpn;  // that QP
    bit wr_req_waiting;  // a write request valid and not accepted
    int unsigned wr_req_wait_qpn;  // its QPN
    protected longint unsigned cur_cycle;
    protected bit hold_q[int unsigned];
    protected bit hold_rd_q[int unsigned];
    protected int unsigned rd_err_q[int unsigned];
    protected int unsigned wr_err_q[int unsigned];
    // State
    protected ctx_dma_job rd_q[$];  // reads, head returning data
    protected ctx_dma_job wd_q[$];  // writes waiting for data
    protected ctx_dma_job wr_q[$];  // writes waiting for response
    protected bit [511:0] early_data[$];
    protected bit early_last[$];
    protected bit rd_presenting;
    protected bit rsp_presenting;
    protected bit held_reported;
    int unsigned fill_inflight[int unsigned];
    int unsigned wb_pending[int unsigned];
    longint unsigned wb_req_count[int unsigned];
    longint unsigned wb_req_cycle[int unsigned];
    longint unsigned wb_done_cycle[int unsigned];
    longint unsigned rd_req_count[int unsigned];
    bit wr_last_err[int unsigned];
    // Statistics (since construction) and per-epoch handshake counts (since the last reset)
    longint unsigned n_rd;
    longint unsigned n_wr;
    longint unsigned n_wr_done;
    longint unsigned n_rd_err;
    longint unsigned n_wr_err;
    longint unsigned n_hazard;
    longint unsigned n_early_beats;
    longint unsigned n_resets;
    longint unsigned ep_rd;
    longint unsigned ep_wr;
    longint unsigned ep_err;
    longint unsigned ep_wr_retry;
    int unsigned max_rd_seen;
    int unsigned max_wr_seen;

    function new(string name, virtual ctx_dma_if vif, ctx_tb_cfg cfg, ctx_dram dram,
                 ctx_model model, ctx_coverage cov);
        super.new(name);
        this.vif          = vif;
        this.cfg          = cfg;
        this.dram         = dram;
        this.model        = model;
        this.cov          = cov;
        rd_lat_fixed      = 200;
        rd_lat_rand       = 40;
        wr_lat_fixed      = 200;
        wr_lat_rand       = 40;
        rd_req_ready_pct  = 80;
        rd_gap_pct        = 10;
        wr_req_ready_pct  = 80;
        wr_data_ready_pct = 80;
        wr_rsp_gap_pct    = 10;
        hold_all          = 1'b0;
        hold_limit        = 3000;
        wr_req_block      = 1'b0;
        wr_req_block_qpn  = 0;
        wr_req_waiting    = 1'b0;
        wr_req_wait_qpn   = 0;
        cur_cycle         = 0;
        n_rd              = 0;
        n_wr              = 0;
        n_wr_done         = 0;
        n_rd_err          = 0;
        n_wr_err          = 0;
        n_hazard          = 0;
        n_early_beats     = 0;
        n_resets          = 0;
        max_rd_seen       = 0;
        max_wr_seen       = 0;
        clear_state();
    endfunction

    // ----- Controls used by the tests -----
    function void set_latency(int unsigned rd_fixed, int unsigned rd_rand, int unsigned wr_fixed,
                              int unsigned wr_rand);
        rd_lat_fixed = rd_fixed;
        rd_lat_rand  = rd_rand;
        wr_lat_fixed = wr_fixed;
        wr_lat_rand  = wr_rand;
    endfunction

    function void set_backpressure(int unsigned ready_pct, int unsigned gap_pct);
        rd_req_ready_pct  = ready_pct;
        wr_req_ready_pct  = ready_pct;
        wr_data_ready_pct = ready_pct;
        rd_gap_pct        = gap_pct;
        wr_rsp_gap_pct    = gap_pct;
    endfunction

    function void hold_line(int unsigned qpn);
        hold_q[qpn] = 1'b1;
    endfunction

    function void release_line(int unsigned qpn);
        if (hold_q.exists(qpn)) hold_q.delete(qpn);
    endfunction

    function void hold_fill(int unsigned qpn);
        hold_rd_q[qpn] = 1'b1;
    endfunction

    function void release_fill(int unsigned qpn);
        if (hold_rd_q.exists(qpn)) hold_rd_q.delete(qpn);
    endfunction

    function void inject_rd_err(int unsigned qpn);
        rd_err_q[qpn] = rd_err_q.exists(qpn) ? rd_err_q[qpn] + 1 : 1;
    endfunction

    function void inject_wr_err(int unsigned qpn);
        wr_err_q[qpn] = wr_err_q.exists(qpn) ? wr_err_q[qpn] + 1 : 1;
    endfunction

    function bit fill_outstanding(int unsigned qpn);
        return fill_inflight.exists(qpn) && fill_inflight[qpn] != 0;
    endfunction

    function bit wb_outstanding(int unsigned qpn);
        return wb_pending.exists(qpn) && wb_pending[qpn] != 0;
    endfunction

    function bit fill_outstanding_any();
        return rd_q.size() != 0;
    endfunction

    function bit wb_outstanding_any();
        return wd_q.size() != 0 || wr_q.size() != 0;
    endfunction

    function longint unsigned fill_requests(int unsigned qpn);
        return rd_req_count.exists(qpn) ? rd_req_count[qpn] : 0;
    endfunction

    function longint unsigned wb_requests(int unsigned qpn);
        return wb_req_count.exists(qpn) ? wb_req_count[qpn] : 0;
    endfunction

    function bit idle();
        return rd_q.size() == 0 && wd_q.size() == 0 && wr_q.size() == 0 && early_data.size() == 0;
    endfunction

    function string state_string();
        return $sformatf(
            "%0d reads outstanding, %0d writes waiting for data, %0d waiting for response%s",
            rd_q.size(),
            wd_q.size(),
            wr_q.size(),
            (wr_q.size() != 0 && is_held(
                wr_q[0]
            )) ? " (head held)" : ""
        );
    endfunction

    // ----- Per-cycle activity, called by the environment after each rising edge -----
    function void step(longint unsigned cyc);
        cur_cycle = cyc;
        if (vif.rst) begin
            if (rd_q.size() != 0 || wd_q.size() != 0 || wr_q.size() != 0 || ep_rd != 0) begin
                n_resets++;
            end
            clear_state();
            drive_idle();
            return;
        end
        sample (cyc);
        drive(cyc);
    endfunction

    protected function void clear_state();
        rd_q.delete();
        wd_q.delete();
        wr_q.delete();
        wr_req_block   = 1'b0;
        wr_req_waiting = 1'b0;
        early_data.delete();
        early_last.delete();
        rd_presenting  = 1'b0;
        rsp_presenting = 1'b0;
        held_reported  = 1'b0;
        fill_inflight.delete();
        wb_pending.delete();
        hold_q.delete();
        hold_rd_q.delete();
        rd_err_q.delete();
        wr_err_q.delete();
        ep_rd       = 0;
        ep_wr       = 0;
        ep_err      = 0;
        ep_wr_retry = 0;
        wr_last_err.delete();
    endfunction

    protected function void drive_idle();
        vif.rd_req_ready  <= 1'b0;
        vif.rd_data_valid <= 1'b0;
        vif.rd_data_last  <= 1'b0;
        vif.rd_data_err   <= 1'b0;
        vif.wr_req_ready  <= 1'b0;
        vif.wr_data_ready <= 1'b0;
        vif.wr_rsp_valid  <= 1'b0;
        vif.wr_rsp_err    <= 1'b0;
    endfunction

    // A held response goes anyway hold_limit cycles after it was due (DMA_HOLD warning), so that
    // a test waiting on a request stuck behind it cannot hang
    protected function bit is_held(ctx_dma_job j);
        if (!hold_all && !hold_q.exists(j.qpn)) return 1'b0;
        if (cur_cycle > j.due + hold_limit) begin
            if (!j.hold_expired) begin
                j.hold_expired = 1'b1;
                omr_log::warn("DMA_HOLD", $sformatf(
                              "cycle %0d: write response of QP %0d released after %0d cycles held",
                              cur_cycle,
                              j.qpn,
                              hold_limit
                              ));
            end
            return 1'b0;
        end
        return 1'b1;
    endfunction

    // Read data of a held QP's fill goes hold_limit cycles after it was due at the latest
    protected function bit is_fill_held(ctx_dma_job j);
        if (!hold_rd_q.exists(j.qpn)) return 1'b0;
        if (cur_cycle > j.due + hold_limit) begin
            if (!j.hold_expired) begin
                j.hold_expired = 1'b1;
                omr_log::warn("DMA_HOLD", $sformatf(
                              "cycle %0d: fill of QP %0d released after %0d cycles held",
                              cur_cycle,
                              j.qpn,
                              hold_limit
                              ));
            end
            return 1'b0;
        end
        return 1'b1;
    endfunction

    // Check a request's address and length; returns the QPN (0 for a bad request).
    protected function int unsigned check_req(string kind, bit [47:0] addr, int unsigned len,
                                              longint unsigned cyc, output bit ok);
        bit [47:0] off;
        ok  = 1'b1;
        off = addr - cfg.ctx_base;
        if (addr < cfg.ctx_base || off >= 48'(cfg.num_qp) * 48'(`OMR_CTX_BYTES) ||
            off[6:0] != 7'd0 || len != `OMR_CTX_BYTES) begin
            ok = 1'b0;
            omr_log::error("DMA_REQ", $sformatf(
                           {
                               "cycle %0d: %s request address 0x%012h length %0d is not ",
                               "one context line (base 0x%012h, %0d QPs, 128 bytes)"
                           },
                           cyc,
                           kind,
                           addr,
                           len,
                           cfg.ctx_base,
                           cfg.num_qp
                           ));
            return 0;
        end
        return int'(off >> 7);
    endfunction

    protected function void sample (longint unsigned cyc);
        if (vif.rd_req_valid && vif.rd_req_ready) accept_read(cyc);
        if (vif.rd_data_valid && vif.rd_data_ready) begin
            ctx_dma_job j;
            j = rd_q[0];
            j.beat++;
            rd_presenting = 1'b0;
            if (j.beat == j.nbeats) begin
                void'(rd_q.pop_front());
                if (fill_inflight.exists(j.qpn) && fill_inflight[j.qpn] != 0) begin
                    fill_inflight[j.qpn]--;
                end
            end
        end
        if (vif.wr_req_valid && vif.wr_req_ready) accept_write(cyc);
        wr_req_waiting  = vif.wr_req_valid && !vif.wr_req_ready;
        wr_req_wait_qpn = int'((vif.wr_req_addr - cfg.ctx_base) >> 7);
        if (vif.wr_data_valid && vif.wr_data_ready) begin
            if (wd_q.size() == 0) begin
                early_data.push_back(vif.wr_data_data);
                early_last.push_back(vif.wr_data_last);
                n_early_beats++;
            end else begin
                take_beat(vif.wr_data_data, vif.wr_data_last, cyc);
            end
        end
        if (vif.wr_rsp_valid && vif.wr_rsp_ready) complete_write(cyc);
    endfunction

    protected function void accept_read(longint unsigned cyc);
        ctx_dma_job           j;
        bit                   ok;
        bit                   hazard;
        bit          [1023:0] v;
        int unsigned          qpn;
        qpn = check_req("read", vif.rd_req_addr, int'(vif.rd_req_len), cyc, ok);
        j = new(1'b0, vif.rd_req_addr, int'(vif.rd_req_len), vif.rd_req_tag, cfg.beat_bytes);
        j.qpn = qpn;
        j.accept_cycle = cyc;
        // Misses of one QP merge into one fill, and a set has one fill in flight
        if (ok && fill_outstanding(qpn)) begin
            omr_log::error(
                "DMA_DUP_FILL", $sformatf(
                "cycle %0d: second fill of QP %0d while its fill is outstanding", cyc, qpn));
        end else if (ok) begin
            foreach (rd_q[i]) begin
                if (cfg.set_of(rd_q[i].qpn) == cfg.set_of(qpn)) begin
                    omr_log::error("DMA_SET_FILLS", $sformatf(
                                   {
                                       "cycle %0d: fill of QP %0d while the fill of QP %0d (set ",
                                       "%0d) is outstanding"
                                   },
                                   cyc,
                                   qpn,
                                   rd_q[i].qpn,
                                   cfg.set_of(
                                       qpn
                                   )
                                   ));
                    break;
                end
            end
        end
        hazard = ok && wb_outstanding(qpn);
        if (hazard) begin
            n_hazard++;
            omr_log::error("DMA_RAW_HAZARD", $sformatf(
                           {
                               "cycle %0d: fill of QP %0d issued while its write-back ",
                               "(requested cycle %0d) has no write response; the read ",
                               "data are undefined and are returned random"
                           },
                           cyc,
                           qpn,
                           wb_req_cycle[qpn]
                           ));
        end
        v = ok ? dram.read_line(qpn) : '0;
        for (int b = 0; b < j.len; b++) begin
            j.bytes[b] = (ok && !hazard && b < `OMR_CTX_BYTES) ? v[8*b+:8] : rng.next8();
        end
        if (rd_err_q.exists(qpn) && rd_err_q[qpn] != 0) begin
            rd_err_q[qpn]--;
            j.err      = 1'b1;
            j.err_beat = rng.percent(50) ? -1 : int'(rng.range(0, j.nbeats - 1));
            n_rd_err++;
            ep_err++;
        end
        j.due = cyc + rd_lat_fixed + rng.range(0, rd_lat_rand);
        rd_q.push_back(j);
        if (rd_q.size() > max_rd_seen) max_rd_seen = rd_q.size();
        fill_inflight[qpn] = fill_inflight.exists(qpn) ? fill_inflight[qpn] + 1 : 1;
        rd_req_count[qpn]  = fill_requests(qpn) + 1;
        n_rd++;
        ep_rd++;
        cov.sample_dma(ctx_coverage::DMA_FILL);
        if (wb_done_cycle.exists(qpn) && cyc - wb_done_cycle[qpn] <= 64) begin
            cov.sample_dma(ctx_coverage::DMA_FILL_AFTER_WB);
        end
    endfunction

    protected function void accept_write(longint unsigned cyc);
        ctx_dma_job  j;
        bit          ok;
        int unsigned qpn;
        qpn = check_req("write", vif.wr_req_addr, int'(vif.wr_req_len), cyc, ok);
        j = new(1'b1, vif.wr_req_addr, int'(vif.wr_req_len), vif.wr_req_tag, cfg.beat_bytes);
        j.qpn = qpn;
        j.accept_cycle = cyc;
        j.bad = !ok;
        if (ok && wb_outstanding(qpn)) begin
            omr_log::error("DMA_WAW_HAZARD", $sformatf(
                           {
                               "cycle %0d: second write-back of QP %0d while the one ",
                               "requested in cycle %0d has no write response (DRAM order ",
                               "undefined)"
                           },
                           cyc,
                           qpn,
                           wb_req_cycle[qpn]
                           ));
        end
        if (ok && fill_outstanding(qpn)) begin
            omr_log::error("DMA_WB_DURING_FILL", $sformatf(
                           "cycle %0d: write-back of QP %0d while its fill is outstanding", cyc, qpn
                           ));
        end
        if (ok && wr_err_q.exists(qpn) && wr_err_q[qpn] != 0) begin
            wr_err_q[qpn]--;
            j.err = 1'b1;
            n_wr_err++;
            ep_err++;
        end
        if (ok && wr_last_err.exists(qpn) && wr_last_err[qpn]) ep_wr_retry++;
        if (ok) wr_last_err[qpn] = 1'b0;
        wb_pending[qpn]   = wb_pending.exists(qpn) ? wb_pending[qpn] + 1 : 1;
        wb_req_count[qpn] = wb_req_count.exists(qpn) ? wb_req_count[qpn] + 1 : 1;
        wb_req_cycle[qpn] = cyc;
        n_wr++;
        ep_wr++;
        cov.sample_dma(ctx_coverage::DMA_WB);
        wd_q.push_back(j);
        if (wd_q.size() + wr_q.size() > max_wr_seen) max_wr_seen = wd_q.size() + wr_q.size();
        while (wd_q.size() != 0 && early_data.size() != 0) begin
            take_beat(early_data.pop_front(), early_last.pop_front(), cyc);
        end
    endfunction

    protected function void take_beat(bit [511:0] data, bit last, longint unsigned cyc);
        ctx_dma_job  j;
        int unsigned b;
        j = wd_q[0];
        for (int i = 0; i < cfg.beat_bytes; i++) begin
            b = j.beat * cfg.beat_bytes + i;
            if (b < j.len) j.bytes[b] = data[8*i+:8];
        end
        if (last != (j.beat == j.nbeats - 1)) begin
            omr_log::error("DMA_WLAST", $sformatf(
                           "cycle %0d: write data beat %0d of %0d of QP %0d has last = %0d",
                           cyc,
                           j.beat + 1,
                           j.nbeats,
                           j.qpn,
                           last
                           ));
        end
        j.beat++;
        if (j.beat == j.nbeats) begin
            void'(wd_q.pop_front());
            j.due = cyc + wr_lat_fixed + rng.range(0, wr_lat_rand);
            wr_q.push_back(j);
            if (!j.bad) void'(model.check_writeback(j.qpn, j.line(), cyc));
        end
    endfunction

    protected function void complete_write(longint unsigned cyc);
        ctx_dma_job j;
        j              = wr_q.pop_front();
        rsp_presenting = 1'b0;
        held_reported  = 1'b0;
        if (!j.err && !j.bad) dram.write_line(j.qpn, j.line());
        if (!j.bad) wr_last_err[j.qpn] = j.err;
        if (wb_pending.exists(j.qpn) && wb_pending[j.qpn] != 0) wb_pending[j.qpn]--;
        wb_done_cycle[j.qpn] = cyc;
        n_wr_done++;
    endfunction

    protected function bit [511:0] pack_beat(ctx_dma_job j);
        bit          [511:0] d;
        int unsigned         b;
        d = '0;
        for (int i = 0; i < cfg.beat_bytes; i++) begin
            b         = j.beat * cfg.beat_bytes + i;
            d[8*i+:8] = (b < j.len) ? j.bytes[b] : rng.next8();
        end
        return d;
    endfunction

    protected function void drive(longint unsigned cyc);
        vif.rd_req_ready <= (rd_q.size() < cfg.max_rd_out) && rng.percent(rd_req_ready_pct);
        vif.wr_req_ready  <= (wd_q.size() + wr_q.size() < cfg.max_wr_out) &&
            (!wr_req_block || (wr_req_waiting && wr_req_wait_qpn != wr_req_block_qpn)) &&
            rng.percent(
            wr_req_ready_pct
        );
        vif.wr_data_ready <= rng.percent(wr_data_ready_pct);
        if (!rd_presenting) begin
            if (rd_q.size() != 0 && rd_q[0].due <= cyc && !is_fill_held(
                    rd_q[0]
                ) && !rng.percent(
                    rd_gap_pct
                )) begin
                ctx_dma_job j;
                j = rd_q[0];
                vif.rd_data_valid <= 1'b1;
                vif.rd_data_data  <= pack_beat(j);
                vif.rd_data_last  <= (j.beat == j.nbeats - 1);
                vif.rd_data_tag   <= j.tag;
                vif.rd_data_err   <= j.err && (j.err_beat < 0 || j.err_beat == int'(j.beat));
                rd_presenting = 1'b1;
            end else begin
                vif.rd_data_valid <= 1'b0;
                vif.rd_data_last  <= rng.percent(50);
                vif.rd_data_tag   <= rng.next8();
                vif.rd_data_err   <= rng.percent(50);
            end
        end
        if (!rsp_presenting) begin
            if (wr_q.size() != 0 && wr_q[0].due <= cyc && is_held(wr_q[0]) && !held_reported) begin
                held_reported = 1'b1;
                cov.sample_dma(ctx_coverage::DMA_WB_HELD);
            end
            if (wr_q.size() != 0 && wr_q[0].due <= cyc && !is_held(
                    wr_q[0]
                ) && !rng.percent(
                    wr_rsp_gap_pct
                )) begin
                vif.wr_rsp_valid <= 1'b1;
                vif.wr_rsp_tag   <= wr_q[0].tag;
                vif.wr_rsp_err   <= wr_q[0].err;
                rsp_presenting = 1'b1;
            end else begin
                vif.wr_rsp_valid <= 1'b0;
                vif.wr_rsp_tag   <= rng.next8();
                vif.wr_rsp_err   <= rng.percent(50);
            end
        end
    endfunction

    virtual function void report();
        omr_log::info(name, $sformatf(
                      {
                          "%0d fills (%0d with error), %0d write-backs (%0d ",
                          "answered, %0d with error), %0d read hazards, %0d data ",
                          "beats before their request, at most %0d reads and %0d ",
                          "writes outstanding, %0d resets with traffic"
                      },
                      n_rd,
                      n_rd_err,
                      n_wr,
                      n_wr_done,
                      n_wr_err,
                      n_hazard,
                      n_early_beats,
                      max_rd_seen,
                      max_wr_seen,
                      n_resets
                      ));
        super.report();
    endfunction
endclass
