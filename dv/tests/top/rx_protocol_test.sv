// rx_protocol: receive-side protocol cases that the malformed-frame set does not reach, played
// into instance B by the test as its peer (rx_inject_test), each checked against the Transport
// document ("Checks on receive", "PSN arithmetic") and the Responder document ("PSN check"):
// - QP_STATE: a valid Write to a QP in the init, reset and error states is dropped with reason
//   QP_STATE and the QPN, places nothing and gets no response;
// - BUF_FULL under a burst: 40 one-MTU Writes, one per QP, back to back while B's memory holds
//   every write address (so the responder cannot drain the RX buffer); the RX parser must drop
//   some with reason BUF_FULL (the test fails if none is dropped) and every frame is either
//   dropped (nothing placed, no ACK) or placed and acknowledged once the memory runs again;
// - tuser on a middle beat: dropped as MAC_ERR (last-drop QPN 0, step 1 fails); a tkeep hole
//   (one byte of a beat before the last not kept, which the stream rules of "Frame layout"
//   forbid; the specification does not state the block's answer): either dropped with a
//   counted reason and nothing placed, or accepted as the frame sent, and never placed
//   otherwise; a missing tlast: the two frames run together and the one frame seen is dropped
//   as LENGTH (the first frame's QPN in the record); after each, the
//   next valid frame of the QP is accepted;
// - duplicate and far-future PSNs on a Go-Back-N QP: a duplicate of the last packet and one
//   2^23 behind the expected PSN are duplicates (ACK with PSN e - 1 at once, nothing placed
//   again); 2^23 - 1 ahead is out of sequence (sequence-error NAK with PSN e, once per episode,
//   nothing placed); the expected PSN ends the episode;
// - on a selective-repeat QP: a packet 2 ahead is placed and NAKed, 200 ahead and 2^23 - 1 ahead
//   are beyond the window (discarded, no second NAK), the expected packets then fill the gap
//   (ACK of the newest PSN), and a duplicate of a packet placed out of order is acknowledged.
// The stream-fault frames switch assertions off while they are driven (omr_mac_rx_source).
// At the end B's responder and drop counters equal the test's tallies.
class rx_protocol_test #(
    int CONFIG = 0
) extends rx_inject_test #(CONFIG);
    longint unsigned        exp_cnt[string];
    int unsigned            msn_of[int unsigned];
    bit              [23:0] e_of[int unsigned];

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rx_protocol", vifs, 8000000);
    endfunction

    function void tally(string n, int unsigned k = 1);
        if (!exp_cnt.exists(n)) exp_cnt[n] = 0;
        exp_cnt[n] += k;
    endfunction

    // A valid WRITE_ONLY of len bytes at the QP's expected PSN: placed and acknowledged.
    task good_write(string what, omr_fw_qp q, int unsigned len = 64);
        longint unsigned a;
        a = new_buf(len);
        allow(a, len);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[q.qpn], len, a, -1, 3));
        msn_of[q.qpn]++;
        expect_resp(what, q, 8'h00, e_of[q.qpn], msn_of[q.qpn]);
        placed(what, a, len, 3);
        e_of[q.qpn]++;
        tally("resp_in_order");
        tally("resp_ack_sent");
    endtask

    task qp_state_cases();
        omr_fw_qp       q;
        bit       [2:0] st[3];
        st[0] = `OMR_QPS_INIT;
        st[1] = `OMR_QPS_RESET;
        st[2] = `OMR_QPS_ERROR;
        foreach (st[i]) begin
            longint unsigned a;
            string           what;
            what = $sformatf("QP_STATE: Write to a QP in state %0d", st[i]);
            make_qp(2 + i, 1'b0, `OMR_MTU_1024, 24'h40, q, 1'b0);
            if (st[i] != `OMR_QPS_INIT) e.fw_b.set_qp_state(q, st[i]);
            a = new_buf(64);
            send(req(q, `OMR_OP_WRITE_ONLY, 24'h40, 64, a));
            expect_drop(what, 1, `OMR_DROP_QP_STATE, 2 + i);
            expect_silence(what);
            unwritten(what, a, 64);
            tally("resp_qp_state_drop");
            tally("rx_drop_11");
        end
    endtask

    task buf_full_burst();
        omr_fw_qp               bq       [$];
        longint unsigned        addr     [$];
        bit                     acked    [int unsigned];
        int unsigned            n;
        int unsigned            mtu_code;
        int unsigned            len;
        int unsigned            n_acked;
        bit              [31:0] tot;
        int unsigned            drops;
        n        = 40;
        mtu_code = (CONFIG == `OMR_CFG_BOOT_25G) ? `OMR_MTU_1024 : `OMR_MTU_4096;
        len      = 128 << mtu_code;
        for (int unsigned i = 0; i < n; i++) begin
            omr_fw_qp q;
            make_qp(20 + i, 1'b0, mtu_code, 24'h200, q);
            bq.push_back(q);
            addr.push_back(new_buf(len));
            // registered for the scoreboard now; the dropped frames' buffers are checked below
            allow(addr[i], len);
        end
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, drop_total);
        // hold every write address of B's memory: the responder's placement stops, and the
        // RX buffer behind it fills
        e.mem_b.aw_ready_pct = 0;
        foreach (bq[i]) e.mac_b.send(req(bq[i], `OMR_OP_WRITE_ONLY, 24'h200, len, addr[i], -1, i));
        while (e.mac_b.rx.pending() != 0) e.wait_cycles(16);
        e.wait_cycles(2000);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot);
        drops                = tot - drop_total;
        e.mem_b.aw_ready_pct = 100;
        // collect the ACKs
        n_acked              = 0;
        for (int unsigned t = 0; t < 20000 && n_acked + drops < n; t += 16) begin
            e.wait_cycles(16);
            while (b_tx.num() != 0) begin
                omr_eth_frame a;
                omr_wire_pkt  w;
                void'(b_tx.try_get(a));
                w = omr_wire_pkt::decode(a);
                if (!w.ok || !w.is_ack() || w.synd != 0 || w.psn != 24'h200 || w.msn != 24'd1 ||
                    w.dqpn < 27 || w.dqpn >= 27 + n || acked.exists(
                        int'(w.dqpn) - 7
                    )) begin
                    omr_log::error("RX_BUF_FULL", {
                                   "unexpected frame from B after the burst: ", w.convert2string()
                                   });
                    continue;
                end
                acked[int'(w.dqpn)-7] = 1'b1;
                n_acked++;
            end
        end
        expect_silence("BUF_FULL burst", 400);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot);
        if (tot - drop_total != drops)
            omr_log::error(
                "RX_BUF_FULL", $sformatf(
                "drops went on after the memory ran again: %0d then %0d", drops, tot - drop_total));
        drop_total = tot;
        omr_log::info("RX_BUF_FULL", $sformatf(
                      "%0d frames: %0d dropped, %0d acknowledged", n, drops, n_acked));
        if (drops == 0)
            omr_log::error("RX_BUF_FULL", $sformatf(
                           "no frame of the %0d-frame burst was dropped: BUF_FULL not reached", n));
        if (drops + n_acked != n)
            omr_log::error("RX_BUF_FULL", $sformatf(
                           "%0d dropped and %0d acknowledged of %0d frames", drops, n_acked, n));
        foreach (bq[i]) begin
            string what;
            what = $sformatf("BUF_FULL burst, QP %0d", bq[i].qpn);
            if (acked.exists(int'(bq[i].qpn))) begin
                placed(what, addr[i], len, i);
            end else begin
                unwritten(what, addr[i], len);
            end
        end
        tally("rx_drop_12", drops);
        tally("resp_in_order", n_acked);
        tally("resp_ack_sent", n_acked);
        if (drops != 0) begin
            bit [31:0] last;
            e.fw_b.rd(omr_fw_agent::REG_RX_DROP_LAST, last);
            if (last[3:0] != `OMR_DROP_BUF_FULL || acked.exists(int'(last[31:8])))
                omr_log::error("RX_BUF_FULL", $sformatf(
                               "RX_DROP_LAST reason %0d qpn %0d, expected BUF_FULL and a QP not acknowledged",
                               last[3:0],
                               last[31:8]
                               ));
        end
    endtask

    task stream_faults();
        omr_fw_qp        q;
        omr_eth_frame    f;
        omr_eth_frame    g;
        longint unsigned a;
        longint unsigned b;
        make_qp(7, 1'b0, `OMR_MTU_1024, 24'h300, q);
        e_of[7]   = 24'h300;
        msn_of[7] = 0;
        good_write("stream: first valid Write", q);
        // tuser on the second beat of a three-beat or longer frame
        a            = new_buf(200);
        f            = req(q, `OMR_OP_WRITE_ONLY, e_of[7], 200, a);
        f.tuser_beat = 1;
        send(f);
        expect_drop("stream: tuser on beat 1", 1, `OMR_DROP_MAC_ERR, 0);
        expect_silence("stream: tuser on beat 1");
        unwritten("stream: tuser on beat 1", a, 200);
        tally("rx_drop_1");
        good_write("stream: valid Write after tuser on a middle beat", q);
        // a tkeep hole at byte 20 (inside the first beat at 512 bits, the second at 128). The
        // specification states the tkeep rule for the MAC but not what the block does when it
        // is broken: either outcome is taken, as long as nothing other than the frame sent is
        // placed and a drop is counted with its reason.
        a                = new_buf(200);
        f                = req(q, `OMR_OP_WRITE_ONLY, e_of[7], 200, a);
        f.keep_hole_byte = 20;
        allow(a, 200);
        send(f);
        e.wait_cycles(600);
        begin
            bit [31:0] tot;
            bit [31:0] last;
            e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot);
            e.fw_b.rd(omr_fw_agent::REG_RX_DROP_LAST, last);
            if (tot != drop_total) begin
                expect_drop("stream: tkeep hole at byte 20 (dropped)", 1);
                expect_silence("stream: tkeep hole (dropped)");
                unwritten("stream: tkeep hole (dropped)", a, 200);
                tally($sformatf("rx_drop_%0d", last[3:0]));
                omr_log::info("RX_PROTOCOL", $sformatf(
                              "tkeep hole: frame dropped with reason %0d", last[3:0]));
            end else begin
                msn_of[7]++;
                expect_resp("stream: tkeep hole (accepted)", q, 8'h00, e_of[7], msn_of[7]);
                placed("stream: tkeep hole (accepted as sent)", a, 200);
                e_of[7]++;
                tally("resp_in_order");
                tally("resp_ack_sent");
                omr_log::info(
                    "RX_PROTOCOL",
                    "tkeep hole: frame accepted as sent (tkeep ignored before the last beat)");
            end
        end
        good_write("stream: valid Write after a tkeep hole", q);
        // tlast missing: the frame runs into the next one, and one frame of both is seen
        a          = new_buf(64);
        b          = new_buf(64);
        f          = req(q, `OMR_OP_WRITE_ONLY, e_of[7], 64, a);
        f.no_tlast = 1'b1;
        g          = req(q, `OMR_OP_WRITE_ONLY, e_of[7], 64, b);
        e.mac_b.send(f);
        send(g);
        expect_drop("stream: tlast missing", 1, `OMR_DROP_LENGTH, 7);
        expect_silence("stream: tlast missing");
        unwritten("stream: tlast missing, first frame", a, 64);
        unwritten("stream: tlast missing, second frame", b, 64);
        tally("rx_drop_5");
        good_write("stream: valid Write after a missing tlast", q);
    endtask

    task psn_gbn();
        omr_fw_qp               q;
        longint unsigned        a;
        longint unsigned        first;
        bit              [23:0] e0;
        make_qp(5, 1'b0, `OMR_MTU_1024, 24'hFF_FFF0, q);
        e_of[5]   = 24'hFF_FFF0;
        msn_of[5] = 0;
        // the first Write; its buffer is kept to send its duplicate to
        first     = new_buf(64);
        allow(first, 64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5], 64, first, -1, 9));
        msn_of[5]++;
        expect_resp("GBN: first Write", q, 8'h00, e_of[5], msn_of[5]);
        placed("GBN: first Write", first, 64, 9);
        e_of[5]++;
        tally("resp_in_order");
        tally("resp_ack_sent");
        // duplicate of it with other payload bytes: not placed again
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5] - 24'd1, 64, first, -1, 77));
        expect_resp("GBN: duplicate of the last packet", q, 8'h00, e_of[5] - 24'd1, msn_of[5]);
        placed("GBN: duplicate leaves the first payload", first, 64, 9);
        tally("resp_duplicate");
        tally("resp_ack_sent");
        // 2^23 behind the expected PSN: still a duplicate
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5] - 24'h80_0000, 64, a));
        expect_resp("GBN: PSN e - 2^23 (duplicate)", q, 8'h00, e_of[5] - 24'd1, msn_of[5]);
        unwritten("GBN: PSN e - 2^23", a, 64);
        tally("resp_duplicate");
        tally("resp_ack_sent");
        // 2^23 - 1 ahead: out of sequence, the one NAK of the episode
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5] + 24'h7F_FFFF, 64, a));
        expect_resp("GBN: PSN e + 2^23 - 1 (out of sequence)", q, 8'h60, e_of[5]);
        unwritten("GBN: PSN e + 2^23 - 1", a, 64);
        tally("resp_out_of_seq");
        tally("resp_nak_sent");
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5] + 24'd5, 64, a));
        expect_silence("GBN: second out-of-sequence packet of the episode");
        unwritten("GBN: PSN e + 5", a, 64);
        tally("resp_out_of_seq");
        // the expected PSN ends the episode (the PSN wraps here)
        e0 = e_of[5];
        good_write("GBN: expected PSN after the gap", q);
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[5] + 24'd3, 64, a));
        expect_resp("GBN: out of sequence in a new episode", q, 8'h60, e_of[5]);
        unwritten("GBN: PSN e + 3", a, 64);
        tally("resp_out_of_seq");
        tally("resp_nak_sent");
        good_write("GBN: expected PSN after the second gap", q);
        if (24'(e_of[5] - e0) != 24'd2) omr_log::error("RX_TEST", "GBN PSN bookkeeping");
    endtask

    task psn_sr();
        omr_fw_qp               q;
        longint unsigned        a2;
        longint unsigned        a;
        bit              [23:0] f0;
        f0 = 24'h00_0500;
        make_qp(6, 1'b1, `OMR_MTU_1024, f0, q);
        // F + 2 first: placed out of order, NAK with PSN F
        a2 = new_buf(64);
        allow(a2, 64);
        send(req(q, `OMR_OP_WRITE_ONLY, f0 + 24'd2, 64, a2, -1, 21));
        expect_resp("SR: PSN e + 2", q, 8'h60, f0);
        placed("SR: PSN e + 2 placed out of order", a2, 64, 21);
        tally("resp_out_of_seq");
        tally("resp_nak_sent");
        // beyond the 128-packet window: discarded, no second NAK in the episode
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, f0 + 24'd200, 64, a));
        expect_silence("SR: PSN e + 200");
        unwritten("SR: PSN e + 200", a, 64);
        tally("resp_out_of_seq");
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, f0 + 24'h7F_FFFF, 64, a));
        expect_silence("SR: PSN e + 2^23 - 1");
        unwritten("SR: PSN e + 2^23 - 1", a, 64);
        tally("resp_out_of_seq");
        // F: accepted (e = F + 1); F + 1: accepted and fills the gap up to F + 2
        a = new_buf(64);
        allow(a, 64);
        send(req(q, `OMR_OP_WRITE_ONLY, f0, 64, a, -1, 22));
        expect_resp("SR: PSN e", q, 8'h00, f0);
        placed("SR: PSN e", a, 64, 22);
        tally("resp_in_order");
        tally("resp_ack_sent");
        a = new_buf(64);
        allow(a, 64);
        send(req(q, `OMR_OP_WRITE_ONLY, f0 + 24'd1, 64, a, -1, 23, 1'b0));
        expect_resp("SR: PSN e + 1 fills the gap", q, 8'h00, f0 + 24'd2, 3);
        placed("SR: PSN e + 1", a, 64, 23);
        tally("resp_in_order");
        tally("resp_ack_sent");
        // duplicate of the packet placed out of order
        send(req(q, `OMR_OP_WRITE_ONLY, f0 + 24'd2, 64, a2, -1, 99));
        expect_resp("SR: duplicate of PSN e + 2", q, 8'h00, f0 + 24'd2, 3);
        placed("SR: duplicate leaves the payload", a2, 64, 21);
        tally("resp_duplicate");
        tally("resp_ack_sent");
    endtask

    virtual task body();
        setup();
        qp_state_cases();
        psn_gbn();
        psn_sr();
        stream_faults();
        buf_full_burst();
        expect_silence("end", 1000);
        begin
            longint unsigned c    [string];
            string           names[$];
            names = {
                "resp_in_order",
                "resp_duplicate",
                "resp_out_of_seq",
                "resp_nak_sent",
                "resp_ack_sent",
                "resp_qp_state_drop"
            };
            for (int r = 1; r <= 15; r++) names.push_back($sformatf("rx_drop_%0d", r));
            foreach (names[i]) c[names[i]] = exp_cnt.exists(names[i]) ? exp_cnt[names[i]] : 0;
            check_counters(c);
        end
        omr_log::info("RX_PROTOCOL", $sformatf("%0d responses checked", n_resp_checked));
    endtask
endclass
