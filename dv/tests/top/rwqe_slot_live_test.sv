// rwqe_slot_live: Send messages whose requesters only wait keep their receive-WQE slots, by
// injection into instance B (rx_inject_err_test), against the requirements (reliable connections
// with a retransmit timer and retry limit per QP, RNR NAK with retry) and the Transport document
// ("Retransmission": a lost packet is resent after the QP's retransmit timeout; "Send and
// receive WQEs": a Send that finds no free receive-WQE slot gets an RNR NAK and is retried after
// the RNR time). A Send message of a QP in the ready-to-send state whose requester is within its
// retry limit is live: the responder may not end it for being slow. MTU 256.
// On as many QPs as the responder has slots (16; 8 at boot-25g) a 512-byte receive WQE is
// posted and the peer sends the SEND_FIRST of a 512-byte Send (ack request set), 300 cycles
// apart: each must be acknowledged, and then every slot is held by an open message. One more QP,
// its receive WQE posted, gets a 200-byte SEND_ONLY, resent 300 cycles after each RNR NAK (up
// to +tries, 150). +hold cycles (8,000) after the last SEND_FIRST the peers send their
// SEND_LASTs, 300 cycles apart, except that of the first QP, which was lost: it is resent
// +retx cycles (30,000) after that QP's SEND_FIRST, as after its retransmit timeout. Expected:
// - the extra QP's Send gets only RNR NAKs while every slot is held by an open message (before
//   the first SEND_LAST is sent), then is acknowledged and completes (status 0, byte_len 200);
// - every SEND_LAST is acknowledged with its PSN, and its message completes with a success
//   receive CQE (byte_len 512, its wr_id, RQ index 0), its bytes in the buffer;
// - no receive CQE with another status (a flush, status 3, ends a live message) and no NAK but
//   RNR NAKs from B.
class rwqe_slot_live_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 256;
    localparam int unsigned QPN0 = 30;

    bit          last_sent;  // the first SEND_LAST has been sent: a slot may free from then on
    bit          extra_acked;
    int unsigned n_extra_rnr;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rwqe_slot_live", vifs, 2000000);
    endfunction

    // Wait up to timeout cycles for the first ACK frame (any syndrome) to q's peer from got[from]
    // on; it must be an ACK (syndrome 0) with PSN psn.
    task expect_ack(string what, omr_fw_qp q, bit [23:0] psn, int from, int unsigned timeout);
        int k;
        wait_resp(q, 8'h00, timeout, k, 8'h00, from);
        if (k < 0 || got[k].synd != 8'h00 || got[k].psn != psn)
            omr_log::error("RWQE_LIVE", $sformatf(
                           "%s: QP %0d at PSN 0x%06h: expected an ACK with its PSN, got %s",
                           what,
                           q.qpn,
                           psn,
                           (k < 0) ? "nothing" : got[k].convert2string()
                           ));
    endtask

    // The SEND_LAST of q's 512-byte Send whose SEND_FIRST carried the pattern of seed: message
    // bytes 256 to 511 (pattern byte k of the message is pat(k, seed)).
    function omr_eth_frame send_last(omr_fw_qp q, int seed);
        return req(q, `OMR_OP_SEND_LAST, q.init_epsn + 24'd1, MTU, MTU, 2 * MTU, seed + 13 * MTU);
    endfunction

    // The extra QP's Send, resent 300 cycles after each RNR NAK until it is acknowledged.
    task serve_extra(omr_fw_qp q);
        int k;
        int from;
        n_extra_rnr = 0;
        extra_acked = 1'b0;
        for (int i = 0; i < plusarg_int("tries", 150) && !extra_acked; i++) begin
            from = got.size();
            send(req(q, `OMR_OP_SEND_ONLY, q.init_epsn, 200, 0, 200, 77));
            wait_resp(q, 8'h00, 2000, k, 8'h00, from);
            if (k >= 0 && got[k].synd == 8'h00 && got[k].psn == q.init_epsn) begin
                extra_acked = 1'b1;
                if (!last_sent)
                    omr_log::error("RWQE_LIVE", $sformatf(
                                   "QP %0d: its Send accepted after %0d RNR NAKs while every receive-WQE slot is held by a live open Send message (no SEND_LAST sent yet): a live message lost its slot",
                                   q.qpn,
                                   n_extra_rnr
                                   ));
                else
                    omr_log::info("TEST", $sformatf(
                                  "QP %0d: Send accepted after %0d RNR NAKs, once a slot freed",
                                  q.qpn,
                                  n_extra_rnr
                                  ));
                break;
            end
            if (k < 0 || got[k].synd[7:5] != `OMR_SYND_KIND_RNR) begin
                omr_log::error("RWQE_LIVE", $sformatf(
                               "QP %0d: neither ACK nor RNR NAK for its Send (try %0d): %s",
                               q.qpn,
                               i + 1,
                               (k < 0) ? "nothing" : got[k].convert2string()
                               ));
                return;
            end
            n_extra_rnr++;
            e.wait_cycles(300);
        end
        if (!extra_acked)
            omr_log::error("RWQE_LIVE", $sformatf(
                           "QP %0d: %0d RNR NAKs and no ACK for its Send with its receive WQE posted, though the open messages completed",
                           q.qpn,
                           n_extra_rnr
                           ));
    endtask

    // Report every CQE in B's CQ 1 whose status is not 0, once, as it is written.
    task watch_cqes();
        fork
            begin
                int unsigned s;
                s = 0;
                forever begin
                    omr_cqe c;
                    e.wait_cycles(32);
                    while (s < cq.size() && e.acc_b.read_byte(
                        cq.slot_addr(16'(s)) + 31
                    ) == 8'h01) begin
                        c = new();
                        c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
                        if (c.status != `OMR_CQS_SUCCESS)
                            omr_log::error("RWQE_LIVE", $sformatf(
                                           "QP %0d: a CQE with status %0d, but its requester only waits and every message must complete with status 0: %s",
                                           c.qpn,
                                           c.status,
                                           c.convert2string()
                                           ));
                        s++;
                    end
                end
            end
        join_none
    endtask

    virtual task body();
        omr_fw_qp        qs   [$];
        omr_fw_qp        q;
        omr_fw_qp        x;
        longint unsigned bufs [$];
        longint unsigned a;
        longint unsigned xa;
        longint unsigned t0;
        int unsigned     n;
        int              from;
        omr_cqe          c;
        setup();
        start_collect();
        watch_cqes();
        last_sent = 1'b0;
        n         = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 16;
        for (int unsigned i = 0; i < n; i++) begin
            make_qp(QPN0 + i, 1'b0, `OMR_MTU_256, 24'h40_0000 + 24'(i * 16), q);
            post_recv_len(q, 512, a, 64'hD000 + 64'(i));
            allow(a, 512);
            qs.push_back(q);
            bufs.push_back(a);
        end
        make_qp(QPN0 + n, 1'b0, `OMR_MTU_256, 24'h60_0000, x);
        post_recv_len(x, 256, xa, 64'hE000);
        allow(xa, 256);
        e.wait_cycles(500);
        // one open Send per slot; the first QP's SEND_LAST is the lost one
        t0 = e.mem_b.cycle;
        foreach (qs[i]) begin
            from = got.size();
            send(req(qs[i], `OMR_OP_SEND_FIRST, qs[i].init_epsn, MTU, 0, 2 * MTU, i));
            expect_ack("SEND_FIRST", qs[i], qs[i].init_epsn, from, 2000);
            e.wait_cycles(300);
        end
        if (omr_log::n_errors != 0) return;
        fork
            serve_extra(x);
            begin
                e.wait_cycles(plusarg_int("hold", 8000));
                for (int unsigned i = 1; i < n; i++) begin
                    last_sent = 1'b1;
                    from      = got.size();
                    send(send_last(qs[i], int'(i)));
                    expect_ack("SEND_LAST", qs[i], qs[i].init_epsn + 24'd1, from, 2000);
                    e.wait_cycles(300);
                end
                while (e.mem_b.cycle < t0 + 64'(plusarg_int("retx", 30000))) e.wait_cycles(16);
                omr_log::info("TEST", $sformatf(
                              "QP %0d: its lost SEND_LAST resent %0d cycles after its SEND_FIRST",
                              qs[0].qpn,
                              e.mem_b.cycle - t0
                              ));
                from = got.size();
                send(send_last(qs[0], 0));
                expect_ack("resent SEND_LAST", qs[0], qs[0].init_epsn + 24'd1, from, 2000);
            end
        join
        // every message complete with its bytes
        foreach (qs[i]) begin
            wait_cqe(qs[i].qpn, 2000, c, 1'b1, 64'hD000 + 64'(i));
            if (c == null || c.status != `OMR_CQS_SUCCESS || c.byte_len != 2 * MTU ||
                c.wqe_idx != 16'd0)
                omr_log::error("RWQE_LIVE", $sformatf(
                               "QP %0d: receive CQE %s; expected wr_id 0x%0h, status 0, byte_len %0d, wqe_idx 0",
                               qs[i].qpn,
                               (c == null) ? "none" : c.convert2string(),
                               64'hD000 + 64'(i),
                               2 * MTU
                               ));
            else placed($sformatf("QP %0d", qs[i].qpn), bufs[i], 2 * MTU, int'(i));
        end
        if (extra_acked) begin
            wait_cqe(x.qpn, 2000, c, 1'b1, 64'hE000);
            if (c == null || c.status != `OMR_CQS_SUCCESS || c.byte_len != 200)
                omr_log::error("RWQE_LIVE", $sformatf(
                               "QP %0d: receive CQE %s; expected wr_id 0xe000, status 0, byte_len 200",
                               x.qpn,
                               (c == null) ? "none" : c.convert2string()
                               ));
            else placed($sformatf("QP %0d", x.qpn), xa, 200, 77);
        end
        foreach (got[i])
            if (got[i].ok && got[i].is_ack() && got[i].synd[7:5] == `OMR_SYND_KIND_NAK)
                omr_log::error("RWQE_LIVE", $sformatf("B sent a NAK: %s", got[i].convert2string()));
    endtask
endclass
