// resp_serr_multi: scatter write errors on several responder QPs of instance B at once, from
// their requesters on A, against the Transport document ("Scatter write errors") and the
// requirements (Errors: other QPs keep running). Every payload write into the failing QPs'
// destination or receive buffers is answered SLVERR or DECERR (alternately per QP) by B's
// memory. Each failing responder QP must send NAK remote operational error (0x63): B's NAK
// count grows by one per failing QP, and the requester's WQE completes with status 5 (remote
// operational error), or 0 when its ACK came before the NAK (Transport, "Scatter write
// errors"), never 6 (retry count exceeded, after retrying into the responder's QP_STATE drops
// for want of the NAK); the QP must be in the error state with rsp_err set and give the event
// {4, 8, QPN}; a failed Send's receive CQE has status 8. Go-Back-N pairs of MTU 256; the failing pairs have retry limit 1 and
// timeout code 3, their send CQEs go to A's CQ 2 and their receive CQEs to B's CQ 3 (judged by
// the test); their frames are matched leniently.
// +case=write (default): +rounds rounds (3) of +qps fresh pairs (4), each with one Write of
// +len bytes (4,096), rung back to back.
// +case=mix: Writes of 2 KB on three pairs and Sends of 1 KB on two pairs into receive WQEs
// whose buffers fail, rung together (five QPs, more than the responder's scatter-error table
// holds); then a new pair's Send of 200 bytes must complete (ACK, success CQEs on both sides,
// the scoreboard checks them) within +serve_timeout cycles (30,000).
class resp_serr_multi_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    typedef struct {
        omr_fw_qp   q;
        bit         send_op;
        omr_ref_msg m;
    } fail_t;

    fail_t              fails   [$];
    bit          [31:0] b_events[$];
    int unsigned        n_pairs;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_serr_multi", vifs, 4000000);
        n_pairs = 0;
    endfunction

    // A failing pair (A.qpn -> B.qpn + 1000) with one message of len bytes whose buffer on B
    // answers errors; posted, not rung.
    task add_fail(bit send_op, int unsigned len);
        fail_t           f;
        omr_fw_wqe       w;
        omr_fw_wqe       rw;
        bit        [1:0] resp;
        string           keys [$];
        f.q = e.new_pair(16 + n_pairs, 1016 + n_pairs, `OMR_MTU_256, 1'b0);
        n_pairs++;
        f.q.scq              = 2;
        f.q.rcq              = 2;
        f.q.peer.scq         = 1;
        f.q.peer.rcq         = 3;
        f.q.retry_limit      = 3'd1;
        f.q.timeout          = 5'd3;
        f.q.peer.retry_limit = 3'd1;
        f.q.peer.timeout     = 5'd3;
        e.create_pair(f.q);
        e.model.resp.mark_impaired("B", f.q.peer.qpn);
        f.send_op  = send_op;
        resp       = (fails.size() % 2 == 0) ? `OMR_AXI_RESP_SLVERR : `OMR_AXI_RESP_DECERR;
        w          = e.make_write(f.q, len, 1, 1'b0);
        w.signaled = 1'b1;
        if (send_op) begin
            w.opcode = `OMR_WQE_OP_SEND;
            e.post_recv_buf(f.q.peer, len, 1, rw);
            e.mem_b.add_error_range(rw.sge_addr[0], rw.sge_addr[0] + 64'(rw.sge_len[0]) - 1, resp);
            e.post_write(f.q, w, f.m, 1'b0, 1'b1);
        end else begin
            e.post_write(f.q, w, f.m, 1'b0);
            e.mem_b.add_error_range(f.m.dst_addr, f.m.dst_addr + 64'(len) - 1, resp);
        end
        keys.push_back($sformatf("A.%0d", f.q.qpn));
        e.sb.abandon(keys);
        fails.push_back(f);
    endtask

    // Pop every entry of B's on-chip event queue into b_events.
    task drain_b_events();
        bit [31:0] st;
        bit [31:0] d;
        e.fw_b.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            e.fw_b.rd(omr_fw_agent::REG_AEQ_DATA, d);
            b_events.push_back(d);
            omr_log::info("TEST", $sformatf("B event queue entry 0x%08h", d));
            e.fw_b.wr(REG_AEQ_CTRL, 32'h1);
        end
    endtask

    function omr_cqe watched_cqe(string inst, int unsigned qpn);
        foreach (e.sb.watched[i])
        if (e.sb.watched[i].inst == inst && e.sb.watched[i].qpn == 24'(qpn)) return e.sb.watched[i];
        return null;
    endfunction

    // The checks of the failing pairs fails[from..], after waiting up to timeout cycles for
    // their requesters' CQEs.
    task check_fails(int unsigned from, int unsigned timeout);
        int unsigned     t;
        int unsigned     n;
        longint unsigned naks;
        t = 0;
        do begin
            n = 0;
            for (int unsigned i = from; i < fails.size(); i++)
            if (watched_cqe("A", fails[i].q.qpn) == null) n++;
            if (n == 0) break;
            e.wait_cycles(64);
            t += 64;
        end while (t < timeout);
        drain_b_events();
        // one NAK 0x63 per failing responder QP (a loss-free link: no other NAK is due); each
        // snapshot clears the counters
        e.read_counters("B");
        naks = e.counter("B", "resp_nak_sent");
        if (naks != 64'(fails.size() - from))
            omr_log::error("SERR_NAK", $sformatf(
                           "B sent %0d NAKs for %0d responder QPs with scatter write errors; one NAK 0x63 each expected",
                           naks,
                           fails.size() - from
                           ));
        for (int unsigned i = from; i < fails.size(); i++) begin
            fail_t                   f;
            omr_cqe                  c;
            bit     [`OMR_CTX_W-1:0] line;
            bit     [           2:0] st;
            bit                      rerr;
            bit     [          31:0] ev;
            f = fails[i];
            c = watched_cqe("A", f.q.qpn);
            if (c == null)
                omr_log::error("SERR_NAK", $sformatf(
                               "requester QP %0d: no CQE of its %s within %0d cycles after the scatter write errors of responder QP %0d",
                               f.q.qpn,
                               f.send_op ? "Send" : "Write",
                               timeout,
                               f.q.peer.qpn
                               ));
            else if (c.status != `OMR_CQS_REM_OP_ERR && c.status != `OMR_CQS_SUCCESS)
                omr_log::error("SERR_NAK", $sformatf(
                               "requester QP %0d: %s CQE status %0d, expected %0d (remote operational error, or 0 when the message was acknowledged before the NAK): responder QP %0d sent no NAK 0x63 after its scatter write errors: %s",
                               f.q.qpn,
                               f.send_op ? "Send" : "Write",
                               c.status,
                               `OMR_CQS_REM_OP_ERR,
                               f.q.peer.qpn,
                               c.convert2string()
                               ));
            e.fw_b.read_ctx(f.q.peer.qpn, line);
            st   = line[`OMR_CTX_STATE_LSB+:3];
            rerr = line[`OMR_CTX_RSP_ERR_LSB];
            if (st != `OMR_QPS_ERROR || !rerr)
                omr_log::error("SERR_STATE", $sformatf(
                               "responder QP %0d after its scatter write errors: state %0d rsp_err %0d, expected state %0d (error) and rsp_err 1",
                               f.q.peer.qpn,
                               st,
                               rerr,
                               (`OMR_QPS_ERROR)
                               ));
            ev   = {`OMR_AEQ_QP_ERR, `OMR_CQS_LOC_DMA_ERR, 16'(f.q.peer.qpn)};
            rerr = 1'b0;
            foreach (b_events[j]) if (b_events[j] == ev) rerr = 1'b1;
            if (!rerr)
                omr_log::error("SERR_EVENT", $sformatf(
                               "responder QP %0d: no event 0x%08h {4, 8, QPN} after its scatter write errors",
                               f.q.peer.qpn,
                               ev
                               ));
            if (f.send_op) begin
                c = watched_cqe("B", f.q.peer.qpn);
                if (c == null)
                    omr_log::error("SERR_CQE", $sformatf(
                                   "responder QP %0d: no receive CQE for its Send whose scatter writes failed (status 8 expected)",
                                   f.q.peer.qpn
                                   ));
                else if (c.status != `OMR_CQS_LOC_DMA_ERR)
                    omr_log::error("SERR_CQE", $sformatf(
                                   "responder QP %0d: receive CQE of its failed Send has status %0d, expected 8: %s",
                                   f.q.peer.qpn,
                                   c.status,
                                   c.convert2string()
                                   ));
            end
        end
    endtask

    task case_write();
        int unsigned len;
        int unsigned nq;
        len = plusarg_int("len", 4096);
        nq  = plusarg_int("qps", 4);
        for (int r = 0; r < plusarg_int("rounds", 3); r++) begin
            int unsigned from;
            from = fails.size();
            for (int unsigned i = 0; i < nq; i++) add_fail(1'b0, len);
            for (int unsigned i = from; i < fails.size(); i++) e.ring(fails[i].q);
            check_fails(from, plusarg_int("fail_timeout", 40000));
            omr_log::info("TEST", $sformatf("round %0d: %0d pairs checked", r, nq));
        end
    endtask

    task case_mix();
        omr_fw_qp    g;
        omr_fw_wqe   w;
        omr_ref_msg  m;
        int unsigned t;
        for (int i = 0; i < 3; i++) add_fail(1'b0, 2048);
        for (int i = 0; i < 2; i++) add_fail(1'b1, 1024);
        foreach (fails[i]) e.ring(fails[i].q);
        // a new pair's Send is served meanwhile
        g          = e.new_pair(16 + n_pairs, 1016 + n_pairs, `OMR_MTU_256, 1'b0);
        g.scq      = 0;
        g.rcq      = 0;
        g.peer.scq = 1;
        g.peer.rcq = 1;
        e.create_pair(g);
        w          = e.make_write(g, 200, 1, 1'b0);
        w.opcode   = `OMR_WQE_OP_SEND;
        w.signaled = 1'b1;
        e.post_write(g, w, m);
        t = 0;
        while (!m.complete() && t < plusarg_int(
            "serve_timeout", 30000
        )) begin
            e.wait_cycles(64);
            t += 64;
        end
        if (!m.complete())
            omr_log::error("SERR_OTHER_QP", $sformatf(
                           "pair %0d -> %0d (no error): its Send not complete after %0d cycles while %0d other responder QPs have scatter write errors: %s",
                           g.qpn,
                           g.peer.qpn,
                           t,
                           fails.size(),
                           m.convert2string()
                           ));
        check_fails(0, 4000);
    endtask

    virtual task body();
        omr_fw_cq cq;
        string    c;
        e.enable_recv();
        e.enable_retx();
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        e.create_cq("A", 2, 8, cq);
        e.create_cq("B", 3, 8, cq);
        // the failing pairs' requesters may resend before their NAK arrives
        frame_sequence         = 1'b0;
        e.sb.watch_cq["A.2"]   = 1'b1;
        e.sb.watch_cq["B.3"]   = 1'b1;
        e.done_timeout         = 100000;
        // the test snapshots B's counters itself (a snapshot clears them)
        e.read_counters_at_end = 1'b0;
        if (!$value$plusargs("case=%s", c)) c = "write";
        if (c == "mix") case_mix();
        else case_write();
        e.wait_done();
    endtask
endclass
