// rwqe_slot_leak: receive-WQE slots of Sends that never complete, by injection into instance B
// (rx_inject_err_test), against the Transport document ("Send and receive WQEs": an RNR NAK only
// when no receive WQE is posted or no receive-WQE slot is free; "Refused requests": a QP created
// again is served from its new epsn with no message open) and the requirements (Errors: other
// QPs keep running). On each of one more QPs than the responder has slots (16; 8 at boot-25g)
// a receive WQE of 512 bytes is posted and the peer sends a SEND_FIRST of a 512-byte message
// (ack request set), 200 cycles apart; the peer then gives up (the messages are never
// finished) and firmware creates those QPs again (reset state with new PSNs, then
// ready-to-send). Then on a new QP, and on one of the QPs created again, a 256-byte receive
// WQE is posted and the peer sends a SEND_ONLY of 200 bytes, again 300 cycles after each RNR
// NAK, up to +tries times (40): each Send must be acknowledged (ACK with its PSN) and completed
// with a success receive CQE (byte_len 200, the WQE's wr_id), its bytes placed.
class rwqe_slot_leak_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 256;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rwqe_slot_leak", vifs, 2000000);
    endfunction

    // A Send of 200 bytes on q, resent after each RNR NAK; it must be acknowledged and complete.
    task serve_send(string what, omr_fw_qp q);
        longint unsigned a;
        int unsigned     n_rnr;
        int              idx;
        int              from;
        omr_cqe          c;
        bit              acked;
        post_recv_len(q, 256, a, 64'hBEEF_0000 + 64'(q.qpn));
        allow(a, 256);
        e.wait_cycles(300);
        n_rnr = 0;
        acked = 1'b0;
        for (int k = 0; k < plusarg_int("tries", 40) && !acked; k++) begin
            from = got.size();
            send(req(q, `OMR_OP_SEND_ONLY, q.init_epsn, 200, 0, 200, 9));
            // the first answer: an ACK, or an RNR NAK (any other syndrome fails)
            wait_resp(q, 8'h00, 2000, idx, 8'h00, from);
            if (idx >= 0 && got[idx].synd == 8'h00) begin
                acked = 1'b1;
                break;
            end
            if (idx < 0 || got[idx].synd[7:5] != `OMR_SYND_KIND_RNR) begin
                omr_log::error("RWQE_SEND", $sformatf(
                               "%s: QP %0d: neither ACK nor RNR NAK for its Send (try %0d): %s",
                               what,
                               q.qpn,
                               k + 1,
                               (idx < 0) ? "nothing" : got[idx].convert2string()
                               ));
                return;
            end
            n_rnr++;
            e.wait_cycles(300);
        end
        if (!acked) begin
            omr_log::error("RWQE_LEAK", $sformatf(
                           "%s: QP %0d: %0d RNR NAKs in a row for a Send with its receive WQE posted: no free receive-WQE slot (slots of abandoned Sends never freed)",
                           what,
                           q.qpn,
                           n_rnr
                           ));
            return;
        end
        wait_cqe(q.qpn, 2000, c, 1'b1, 64'hBEEF_0000 + 64'(q.qpn));
        if (c == null)
            omr_log::error("RWQE_SEND", $sformatf(
                           "%s: QP %0d: no receive CQE (wr_id 0x%0h) for its acknowledged Send",
                           what,
                           q.qpn,
                           64'hBEEF_0000 + 64'(q.qpn)
                           ));
        else if (c.status != 0 || c.byte_len != 200)
            omr_log::error("RWQE_SEND", $sformatf(
                           "%s: QP %0d: receive CQE %s; expected status 0, byte_len 200, wr_id 0x%0h",
                           what,
                           q.qpn,
                           c.convert2string(),
                           64'hBEEF_0000 + 64'(q.qpn)
                           ));
        else placed(what, a, 200, 9);
        omr_log::info("TEST", $sformatf("%s: QP %0d served after %0d RNR NAKs", what, q.qpn, n_rnr
                      ));
    endtask

    virtual task body();
        omr_fw_qp    qs[$];
        omr_fw_qp    q;
        int unsigned n;
        setup();
        start_collect();
        n = ((CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 16) + 1;
        // one open Send per QP, each holding a receive-WQE slot (the last finds none)
        for (int unsigned i = 0; i < n; i++) begin
            longint unsigned a;
            make_qp(20 + i, 1'b0, `OMR_MTU_256, 24'h30_0000 + 24'(i * 16), q);
            post_recv_len(q, 512, a);
            allow(a, 512);
            qs.push_back(q);
        end
        e.wait_cycles(500);
        foreach (qs[i]) begin
            e.mac_b.send(req(qs[i], `OMR_OP_SEND_FIRST, qs[i].init_epsn, MTU, 0, 2 * MTU, 1));
            e.wait_cycles(200);
        end
        e.wait_cycles(1000);
        foreach (qs[i]) begin
            int idx;
            idx = find_resp(qs[i], 8'h00, 8'hE0);
            if (idx >= 0)
                omr_log::info("TEST", $sformatf(
                              "QP %0d: SEND_FIRST answered %s", qs[i].qpn, got[idx].convert2string()
                              ));
        end
        // the peers gave up: firmware creates the QPs again with new PSNs, no message open
        foreach (qs[i]) begin
            omr_fw_qp r;
            make_qp(qs[i].qpn, 1'b0, `OMR_MTU_256, 24'h50_0000 + 24'(i * 16), r);
            qs[i] = r;
        end
        make_qp(20 + n, 1'b0, `OMR_MTU_256, 24'h60_0000, q);
        serve_send("new QP", q);
        // after a first failure the run ends: the second QP meets the same slots
        if (omr_log::n_errors == 0) serve_send("QP created again", qs[0]);
    endtask
endclass
