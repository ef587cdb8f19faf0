// resp_serr_multi: scatter write errors on several QPs of instance B at once, by injection
// (rx_inject_err_test), against the Transport document ("Scatter write errors") and the
// requirements (Errors: other QPs keep running). Every payload write into the failing QPs'
// buffers is answered SLVERR or DECERR (alternately per QP) by B's memory model. Each failing
// QP must: send NAK remote operational error (0x63) with a PSN of its message (e when the
// internal entry is processed, behind the packets already accepted); reach the error state with
// rsp_err set; give the event {4, 8, QPN}; for a Send, write its receive CQE with status 8 (no
// success CQE after the error).
// +case=write (default): +rounds rounds (3) of +qps fresh Go-Back-N QPs (4) of MTU 256, each
// sent a Write of +len bytes (4,096) back to back with the others.
// +case=mix: at once, Writes of 1 KB on three QPs and two-packet Sends on two QPs whose receive
// buffers fail (five QPs, more than the responder's scatter-error table holds); then a new QP's
// Send of 200 bytes into a good receive WQE must be acknowledged and completed with a success
// receive CQE within +serve_timeout cycles (20,000).
class resp_serr_multi_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 256;

    typedef struct {
        omr_fw_qp        q;
        bit              send_op;
        bit [23:0]       psn;
        int unsigned     npkt;
        longint unsigned buf_addr;
    } fail_t;

    fail_t       fails[$];
    int unsigned next_qpn;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_serr_multi", vifs, 2000000);
        next_qpn = 20;
    endfunction

    // A failing QP: its buffer (Write destination or receive buffer) answers errors.
    task add_fail(bit send_op, int unsigned len);
        fail_t f;
        bit [1:0] resp;
        make_qp(next_qpn, 1'b0, `OMR_MTU_256, 24'h10_0000 + 24'(next_qpn * 64), f.q);
        next_qpn++;
        f.send_op = send_op;
        f.psn     = f.q.init_epsn;
        f.npkt    = (len + MTU - 1) / MTU;
        if (send_op) post_recv_len(f.q, len, f.buf_addr, 64'hA000 + 64'(f.q.qpn));
        else f.buf_addr = new_buf(len);
        allow(f.buf_addr, len);
        resp = (fails.size() % 2 == 0) ? `OMR_AXI_RESP_SLVERR : `OMR_AXI_RESP_DECERR;
        e.mem_b.add_error_range(f.buf_addr, f.buf_addr + 64'(len) - 1, resp);
        fails.push_back(f);
    endtask

    // The checks of every failing QP of fails[from..]
    task check_fails(int unsigned from, int unsigned timeout);
        for (int unsigned i = from; i < fails.size(); i++) begin
            fail_t       f;
            int          idx;
            bit    [2:0] st;
            bit          rerr;
            f = fails[i];
            wait_resp(f.q, 8'h63, timeout, idx);
            timeout = 200;  // the others had the same time
            if (idx < 0)
                omr_log::error("SERR_NAK", $sformatf(
                               "QP %0d (%s with failed scatter writes): no NAK remote operational error (0x63) from B",
                               f.q.qpn, f.send_op ? "Send" : "Write"));
            else if (24'(got[idx].psn - f.psn) > 24'(f.npkt))
                omr_log::error("SERR_NAK", $sformatf(
                               "QP %0d: NAK 0x63 with PSN 0x%06h outside its message 0x%06h..+%0d",
                               f.q.qpn, got[idx].psn, f.psn, f.npkt));
            qp_status(f.q, st, rerr);
            if (st != `OMR_QPS_ERROR || !rerr)
                omr_log::error("SERR_STATE", $sformatf(
                               "QP %0d after its scatter write errors: state %0d rsp_err %0d, expected state %0d (error) and rsp_err 1",
                               f.q.qpn, st, rerr, `OMR_QPS_ERROR));
            if (f.send_op) begin
                omr_cqe c;
                c = find_cqe(f.q.qpn);
                if (c == null)
                    omr_log::error("SERR_CQE", $sformatf(
                                   "QP %0d: no receive CQE for its Send whose scatter writes failed (status 8 expected)",
                                   f.q.qpn));
                else if (c.status != `OMR_CQS_LOC_DMA_ERR)
                    omr_log::error("SERR_CQE", $sformatf(
                                   "QP %0d: receive CQE of its failed Send has status %0d, expected 8: %s",
                                   f.q.qpn, c.status, c.convert2string()));
            end
        end
        drain_events();
        for (int unsigned i = from; i < fails.size(); i++)
        if (!has_event({`OMR_AEQ_QP_ERR, `OMR_CQS_LOC_DMA_ERR, 16'(fails[i].q.qpn)}))
            omr_log::error("SERR_EVENT", $sformatf(
                           "QP %0d: no event {4, 8, QPN} after its scatter write errors",
                           fails[i].q.qpn));
    endtask

    task case_write();
        int unsigned len;
        int unsigned nq;
        len = plusarg_int("len", 4096);
        nq  = plusarg_int("qps", 4);
        for (int r = 0; r < plusarg_int("rounds", 3); r++) begin
            int unsigned     from;
            longint unsigned n0;
            from = fails.size();
            for (int unsigned i = 0; i < nq; i++) add_fail(1'b0, len);
            n0 = e.mac_b.rx.n_frames;
            for (int unsigned i = from; i < fails.size(); i++)
                queue_msg(fails[i].q, 1'b0, fails[i].psn, len, MTU, fails[i].buf_addr, int'(i));
            wait_sent(n0 + 64'(nq * fails[from].npkt));
            check_fails(from, 20000);
            omr_log::info("TEST", $sformatf("round %0d: %0d QPs checked", r, nq));
        end
    endtask

    task case_mix();
        omr_fw_qp        g;
        longint unsigned ga;
        longint unsigned n0;
        int              idx;
        omr_cqe          c;
        for (int i = 0; i < 3; i++) add_fail(1'b0, 1024);
        for (int i = 0; i < 2; i++) add_fail(1'b1, 2 * MTU);
        e.wait_cycles(1000);  // the receive WQEs' doorbells taken
        n0 = e.mac_b.rx.n_frames;
        foreach (fails[i])
            queue_msg(fails[i].q, fails[i].send_op, fails[i].psn,
                      fails[i].send_op ? 2 * MTU : 1024, MTU, fails[i].buf_addr, i);
        wait_sent(n0 + 3 * 4 + 2 * 2);
        // a new QP's Send is served meanwhile
        make_qp(next_qpn, 1'b0, `OMR_MTU_256, 24'h20_0000, g);
        post_recv_len(g, 256, ga, 64'hC0DE);
        allow(ga, 256);
        e.wait_cycles(500);
        send(req(g, `OMR_OP_SEND_ONLY, g.init_epsn, 200, 0, 200, 3));
        wait_resp(g, 8'h00, plusarg_int("serve_timeout", 20000), idx);
        if (idx < 0)
            omr_log::error("SERR_OTHER_QP", $sformatf(
                           "QP %0d (no error): no ACK of its Send while %0d other QPs have scatter write errors",
                           g.qpn, fails.size()));
        wait_cqe(g.qpn, 2000, c);
        if (c == null)
            omr_log::error("SERR_OTHER_QP", $sformatf(
                           "QP %0d (no error): no receive CQE of its Send while %0d other QPs have scatter write errors",
                           g.qpn, fails.size()));
        else if (c.status != 0 || c.byte_len != 200 || c.wr_id != 64'hC0DE)
            omr_log::error("SERR_OTHER_QP", $sformatf(
                           "QP %0d: receive CQE %s, expected status 0, byte_len 200, wr_id 0xc0de",
                           g.qpn, c.convert2string()));
        else placed("Send of the QP without error", ga, 200, 3);
        check_fails(0, 4000);
    endtask

    virtual task body();
        string c;
        setup();
        start_collect();
        if (!$value$plusargs("case=%s", c)) c = "write";
        if (c == "mix") case_mix();
        else case_write();
        e.wait_cycles(1000);
    endtask
endclass
