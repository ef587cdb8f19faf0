// ctx_model: reference model of the context cache's visible behaviour (the Architecture document,
// "Context cache client port"; the Context cache document, "Semantics"). Each QP's line is the
// DRAM value at the QP's first accepted request since reset, with every accepted write applied in
// acceptance order (replacing the words selected by the mask); a read returns the line at its
// acceptance. The cache's internal state (which lines are cached, dirty or being filled) is not
// modelled: write-backs are checked against the line's history instead (ctx_line_hist), and DRAM
// against the line once the line is known to be written back.
// Errors (the Context cache document, "Errors"): the test puts a QP in error mode (set_error) when
// its next fill is made to fail or its write-back to fail every attempt; its line is then the
// error line (every word zero except the state field of word 0, OMR_QPS_ERROR), writes to it are
// dropped except a whole-line write of the register-file client (all 16 mask bits), which ends
// error mode and is applied; a write-back of a QP in error mode is reported (WB_ERROR_LINE).
class ctx_model;
    ctx_dram                dram;
    protected ctx_line_hist h[int unsigned];
    longint unsigned        n_reads;
    longint unsigned        n_writes;
    longint unsigned        n_wb_ok;
    protected bit           err_q[int unsigned];
    protected int unsigned  err_wb_ok[int unsigned];
    longint unsigned        n_dropped;
    longint unsigned        n_cleared;

    function new(ctx_dram dram);
        this.dram = dram;
        n_reads   = 0;
        n_writes  = 0;
        n_wb_ok   = 0;
        n_dropped = 0;
        n_cleared = 0;
    endfunction

    static function bit [1023:0] error_line();
        bit [1023:0] v;
        v                                 = '0;
        v[`OMR_CTX_STATE_LSB+:`OMR_QPS_W] = `OMR_QPS_ERROR;
        return v;
    endfunction

    // The QP's line becomes the error line; writes are dropped until the register-file client
    // writes the whole line. wb_ok: attempts of a write-back already under way (its line from
    // before the error) that may still be checked
    function void set_error(int unsigned qpn, int unsigned wb_ok = 0);
        force_line(qpn, error_line());
        err_q[qpn]     = 1'b1;
        err_wb_ok[qpn] = wb_ok;
    endfunction

    function bit in_error(int unsigned qpn);
        return err_q.exists(qpn);
    endfunction

    function bit loaded(int unsigned qpn);
        return h.exists(qpn);
    endfunction

    function ctx_line_hist get(int unsigned qpn);
        if (!h.exists(qpn)) h[qpn] = new(dram.read_line(qpn));
        return h[qpn];
    endfunction

    // Apply one accepted request in acceptance order; returns the line a read must return.
    function bit [1023:0] apply(ctx_req r);
        ctx_line_hist l;
        l = get(r.qpn);
        if (r.write && err_q.exists(r.qpn)) begin
            if (r.client == `OMR_CTXC_REGS && r.wmask == 16'hffff) begin
                err_q.delete(r.qpn);
                n_cleared++;
            end else begin
                n_dropped++;
                return l.line;
            end
        end
        if (r.write) begin
            l.apply_write(r.wmask, r.wdata);
            n_writes++;
        end else begin
            n_reads++;
        end
        return l.line;
    endfunction

    // Forced change of a line between requests (fill error: word 0 state set to error).
    function void force_line(int unsigned qpn, bit [1023:0] v);
        ctx_line_hist l;
        l = get(qpn);
        l.set(v);
    endfunction

    // The cache no longer holds the line and DRAM has an older copy (failed write-back): the
    // next request starts from DRAM again.
    function void reload(int unsigned qpn);
        h.delete(qpn);
    endfunction

    // Reset of the cache: cached state is lost, DRAM stays; every line restarts from DRAM.
    function void reset();
        h.delete();
        err_q.delete();
        err_wb_ok.delete();
    endfunction

    // Check the data of a write-back of qpn; reports and returns 0 on a mismatch.
    function bit check_writeback(int unsigned qpn, bit [1023:0] data, longint unsigned cyc);
        longint unsigned found;
        string           msg;
        int              res;
        if (!h.exists(qpn)) begin
            omr_log::error(
                "WB_UNREQUESTED", $sformatf(
                "cycle %0d: write-back of QP %0d, which had no request since reset", cyc, qpn));
            return 1'b0;
        end
        if (err_q.exists(qpn) && err_wb_ok[qpn] != 0) begin
            err_wb_ok[qpn]--;
        end else if (err_q.exists(qpn)) begin
            omr_log::error("WB_ERROR_LINE", $sformatf(
                           {
                               "cycle %0d: write-back of QP %0d, whose line is the error line ",
                               "(a failed fill or write-back, not rewritten by the register file)"
                           },
                           cyc,
                           qpn
                           ));
            return 1'b0;
        end
        res = h[qpn].match_writeback(data, found, msg);
        if (res == 1) begin
            n_wb_ok++;
            return 1'b1;
        end
        omr_log::error("WB_DATA", $sformatf(
                       "cycle %0d: write-back of QP %0d (latest version %0d, %0d writes) %s%s",
                       cyc,
                       qpn,
                       h[qpn].latest(),
                       h[qpn].n_writes,
                       (res == 0) ? "equals no value the line has had:" : "",
                       msg
                       ));
        return 1'b0;
    endfunction

    // QPs with a line in the model
    function void loaded_qps(ref int unsigned q[$]);
        q.delete();
        foreach (h[k]) q.push_back(k);
    endfunction
endclass
