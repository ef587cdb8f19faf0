// rx_refuse: the requests a reliable-connection responder refuses, played into instance B by the
// test as its peer (rx_inject_test), from the Transport document ("Refused requests"): for each,
// on a Go-Back-N QP of MTU 256:
// - the NAK of the specification's step (invalid request 0x61: Send opcode, a Read request
//   with a payload, opcode sequence against the open message, payload against the MTU, message
//   length; remote access error 0x62: remote address beyond 48 bits) with PSN e and MSN rmsn;
// - nothing placed (the packet's buffer and its guard bytes stay unwritten; the scoreboard flags
//   any other write), no receive WQE consumed and no CQE;
// - the drop total advanced by one and the last-drop record REFUSED with the QPN;
// - then the same QP's valid traffic after the recovery the specification defines: the packets
//   at e that continue the open message (a refusal leaves it as it was), or a WRITE_ONLY when
//   none is open, are accepted (ACK with PSN e, MSN rmsn + 1 when a message closes), and the
//   first of them clears the refused flag.
// Also: the check order (a packet failing steps 3 and 5 gets 0x61), a zero-length Write to a
// high address is accepted, a duplicate is not checked, the refused flag (out-of-sequence
// packets discarded with no sequence-error NAK, duplicates acknowledged, cleared by an accept at
// e), a refused Write with immediate leaves the receive WQE for the next one, a selective-repeat
// packet out of sequence with a bad address is not placed and is refused when it arrives at e,
// and recovery by creating the QP again. At the end B's counters (NAKs, refusals by kind, the
// REFUSED drop event, in-order, duplicate and out-of-sequence packets) equal the test's tallies.
class rx_refuse_test #(
    int CONFIG = 0
) extends rx_inject_test #(CONFIG);
    localparam int unsigned MTU = 256;
    // drop reason REFUSED of the Transport document ("Checks on receive"); taken from
    // omr_defs.vh once the header defines it
`ifdef OMR_DROP_REFUSED
    localparam int DROP_REFUSED = `OMR_DROP_REFUSED;
`else
    localparam int DROP_REFUSED = 15;
`endif

    longint unsigned        exp_cnt[string];
    bit              [23:0] e_of[int unsigned];
    int unsigned            msn_of[int unsigned];
    int unsigned            n_refused;
    // the open message of each QP as the responder must see it: length and bytes received
    bit                     open_of[int unsigned];
    longint unsigned        len_of[int unsigned];
    longint unsigned        r_of[int unsigned];

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rx_refuse", vifs, 8000000);
        n_refused = 0;
    endfunction

    function void tally(string n, int unsigned k = 1);
        if (!exp_cnt.exists(n)) exp_cnt[n] = 0;
        exp_cnt[n] += k;
    endfunction

    task new_qp(int unsigned qpn, bit sr, bit [23:0] epsn, output omr_fw_qp q);
        make_qp(qpn, sr, `OMR_MTU_256, epsn, q);
        e_of[qpn]    = epsn;
        msn_of[qpn]  = 0;
        open_of[qpn] = 1'b0;
        r_of[qpn]    = 0;
        len_of[qpn]  = 0;
    endtask

    // A packet at e that is accepted: placed (when it has payload) and acknowledged when it asks.
    task accept(string what, omr_fw_qp q, bit [7:0] op, int unsigned len, longint msg_len = -1,
                bit ack_req = 1'b1, longint unsigned raddr = 0);
        longint unsigned a;
        bit              closes;
        a = (raddr != 0) ? raddr : new_buf(len);
        if (raddr == 0) allow(a, len);
        closes = (op == `OMR_OP_WRITE_ONLY || op == `OMR_OP_WRITE_LAST ||
                  op == `OMR_OP_WRITE_ONLY_IMM || op == `OMR_OP_WRITE_LAST_IMM);
        send(req(q, op, e_of[q.qpn], len, a, msg_len, 11, ack_req));
        if (closes) msn_of[q.qpn]++;
        if (ack_req) begin
            expect_resp(what, q, 8'h00, e_of[q.qpn], msn_of[q.qpn]);
            tally("resp_ack_sent");
        end
        if (raddr == 0) placed(what, a, len, 11);
        e_of[q.qpn]++;
        tally("resp_in_order");
        if (op == `OMR_OP_WRITE_FIRST) begin
            open_of[q.qpn] = 1'b1;
            r_of[q.qpn]    = len;
            len_of[q.qpn]  = (msg_len < 0) ? len : msg_len;
        end else if (op == `OMR_OP_WRITE_MIDDLE) begin
            r_of[q.qpn] += len;
        end else if (closes) begin
            open_of[q.qpn] = 1'b0;
            r_of[q.qpn]    = 0;
        end
    endtask

    // A packet at e that must be refused with syndrome synd.
    task refuse(string what, omr_fw_qp q, bit [7:0] op, int unsigned len, longint msg_len,
                bit [7:0] synd, longint unsigned raddr = 0);
        longint unsigned a;
        a = (raddr != 0) ? raddr : new_buf(len);
        send(req(q, op, e_of[q.qpn], len, a, msg_len, 55));
        expect_resp({"refused: ", what}, q, synd, e_of[q.qpn], msn_of[q.qpn]);
        expect_drop({"refused: ", what}, 1, DROP_REFUSED, q.qpn);
        if (raddr == 0 || raddr < 64'h0001_0000_0000_0000) unwritten({"refused: ", what}, a, len);
        n_refused++;
        tally("resp_nak_sent");
        tally("rx_drop_15");
        tally((synd == 8'h62) ? "resp_refuse_acc" : "resp_refuse_inv");
    endtask

    // Recovery without re-creating the QP: the packets the requester meant to send at e are
    // accepted. A refusal leaves the open message as it was, so an open message is continued
    // (middle packets, then its last one) and otherwise a WRITE_ONLY is sent.
    task recover(string what, omr_fw_qp q);
        if (!open_of[q.qpn]) begin
            accept({"valid WRITE_ONLY after ", what}, q, `OMR_OP_WRITE_ONLY, 64);
            return;
        end
        while (len_of[q.qpn] - r_of[q.qpn] > MTU)
            accept({"WRITE_MIDDLE continuing the open message after ", what}, q,
                   `OMR_OP_WRITE_MIDDLE, MTU, len_of[q.qpn]);
        accept({"WRITE_LAST closing the open message after ", what}, q, `OMR_OP_WRITE_LAST,
               int'(len_of[q.qpn] - r_of[q.qpn]), len_of[q.qpn]);
    endtask

    task opcode_cases(omr_fw_qp q);
        refuse("SEND_ONLY", q, `OMR_OP_SEND_ONLY, 64, 64, 8'h61);
        recover("SEND_ONLY", q);
        // A Read request is served (Transport, RDMA Read); one with a payload is refused
        refuse("READ_REQ with a payload", q, `OMR_OP_READ_REQ, 64, 4096, 8'h61);
        recover("READ_REQ with a payload", q);
        refuse("WRITE_MIDDLE with no message open", q, `OMR_OP_WRITE_MIDDLE, MTU, 1024, 8'h61);
        recover("WRITE_MIDDLE with no message open", q);
        refuse("WRITE_LAST with no message open", q, `OMR_OP_WRITE_LAST, 100, 100, 8'h61);
        recover("WRITE_LAST with no message open", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 1024);
        refuse("WRITE_FIRST while a Write is open", q, `OMR_OP_WRITE_FIRST, MTU, 1024, 8'h61);
        recover("WRITE_FIRST while a Write is open", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 1024);
        refuse("WRITE_ONLY while a Write is open", q, `OMR_OP_WRITE_ONLY, 64, 64, 8'h61);
        recover("WRITE_ONLY while a Write is open", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 1024);
        refuse("SEND_MIDDLE while a Write is open", q, `OMR_OP_SEND_MIDDLE, MTU, 1024, 8'h61);
        recover("SEND_MIDDLE while a Write is open", q);
        // a whole message in order is served
        accept("WRITE_FIRST of 612 bytes", q, `OMR_OP_WRITE_FIRST, MTU, 2 * MTU + 100);
        accept("WRITE_MIDDLE", q, `OMR_OP_WRITE_MIDDLE, MTU, 2 * MTU + 100, 1'b0);
        accept("WRITE_LAST", q, `OMR_OP_WRITE_LAST, 100, 2 * MTU + 100);
    endtask

    task length_cases(omr_fw_qp q);
        refuse("WRITE_ONLY of 512 bytes, MTU 256", q, `OMR_OP_WRITE_ONLY, 2 * MTU, 2 * MTU, 8'h61);
        recover("WRITE_ONLY longer than the MTU", q);
        refuse("WRITE_FIRST of 128 bytes", q, `OMR_OP_WRITE_FIRST, MTU / 2, 1024, 8'h61);
        recover("a short WRITE_FIRST", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 1024);
        refuse("WRITE_MIDDLE of 200 bytes", q, `OMR_OP_WRITE_MIDDLE, 200, 1024, 8'h61);
        recover("a short WRITE_MIDDLE", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 1000);
        refuse("WRITE_LAST of 300 bytes", q, `OMR_OP_WRITE_LAST, 300, 1000, 8'h61);
        recover("a WRITE_LAST longer than the MTU", q);
        refuse("WRITE_ONLY of 64 bytes with length 100", q, `OMR_OP_WRITE_ONLY, 64, 100, 8'h61);
        recover("WRITE_ONLY with a wrong length", q);
        refuse("WRITE_FIRST with length 2^31 + 1", q, `OMR_OP_WRITE_FIRST, MTU, 64'h8000_0001,
               8'h61);
        recover("a length above 2^31", q);
        refuse("WRITE_FIRST with length one byte below one MTU", q, `OMR_OP_WRITE_FIRST, MTU,
               MTU - 1, 8'h61);
        recover("a WRITE_FIRST longer than its message", q);
        // a first packet of exactly the message length is served (the last packet then has 0)
        accept("WRITE_FIRST with length one MTU", q, `OMR_OP_WRITE_FIRST, MTU, MTU);
        accept("WRITE_LAST of 0 bytes", q, `OMR_OP_WRITE_LAST, 0, MTU);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 400);
        refuse("WRITE_LAST short of the length", q, `OMR_OP_WRITE_LAST, 100, 400, 8'h61);
        recover("a WRITE_LAST short of the length", q);
        accept("WRITE_FIRST", q, `OMR_OP_WRITE_FIRST, MTU, 600);
        accept("WRITE_MIDDLE", q, `OMR_OP_WRITE_MIDDLE, MTU, 600);
        refuse("WRITE_MIDDLE reaching the length", q, `OMR_OP_WRITE_MIDDLE, MTU, 600, 8'h61);
        recover("a WRITE_MIDDLE reaching the length", q);
    endtask

    task address_cases(omr_fw_qp q);
        refuse("WRITE_ONLY to an address with bit 48 set", q, `OMR_OP_WRITE_ONLY, 64, 64, 8'h62,
               64'h0001_0000_0700_0000);
        unwritten("refused: address bit 48 (aliased)", 64'h0000_0000_0700_0000, 64);
        recover("an address with bit 48 set", q);
        refuse("WRITE_ONLY ending beyond 2^48", q, `OMR_OP_WRITE_ONLY, 64, 64, 8'h62,
               64'h0000_FFFF_FFFF_FFE0);
        if (e.acc_b.is_written(64'h0000_FFFF_FFFF_FFE0) || e.acc_b.is_written(64'h0))
            omr_log::error("RX_PLACE", "refused: a Write ending beyond 2^48 placed bytes");
        recover("a Write ending beyond 2^48", q);
        // steps 3 and 5 both fail: step 3 decides
        refuse("WRITE_ONLY of 512 bytes to an address with bit 63 set", q, `OMR_OP_WRITE_ONLY,
               2 * MTU, 2 * MTU, 8'h61, 64'h8000_0000_0400_0000);
        recover("a packet failing steps 3 and 5", q);
        // the address check applies to packets with payload only
        accept("zero-length WRITE_ONLY to an address with bit 50 set", q, `OMR_OP_WRITE_ONLY, 0, 0,
               1'b1, 64'h0004_0000_0000_0000);
    endtask

    task flag_cases(omr_fw_qp q);
        longint unsigned a;
        // a duplicate is not checked: a 512-byte packet at e - 1 is acknowledged as a duplicate
        a = new_buf(2 * MTU);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[q.qpn] - 24'd1, 2 * MTU, a));
        expect_resp("duplicate longer than the MTU", q, 8'h00, e_of[q.qpn] - 24'd1, msn_of[q.qpn]);
        unwritten("duplicate longer than the MTU", a, 2 * MTU);
        tally("resp_duplicate");
        tally("resp_ack_sent");
        // while the refused flag is set: out of sequence discarded without NAK, duplicates ACKed
        refuse("SEND_ONLY (sets the refused flag)", q, `OMR_OP_SEND_ONLY, 64, 64, 8'h61);
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[q.qpn] + 24'd2, 64, a));
        expect_silence("out of sequence while refused");
        unwritten("out of sequence while refused", a, 64);
        tally("resp_out_of_seq");
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[q.qpn] - 24'd1, 64, a));
        expect_resp("duplicate while refused", q, 8'h00, e_of[q.qpn] - 24'd1, msn_of[q.qpn]);
        unwritten("duplicate while refused", a, 64);
        tally("resp_duplicate");
        tally("resp_ack_sent");
        recover("the refused flag", q);
        // the flag cleared: out of sequence gets its sequence-error NAK again
        a = new_buf(64);
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[q.qpn] + 24'd2, 64, a));
        expect_resp("out of sequence after the flag cleared", q, 8'h60, e_of[q.qpn]);
        unwritten("out of sequence after the flag cleared", a, 64);
        tally("resp_out_of_seq");
        tally("resp_nak_sent");
        recover("a sequence-error NAK", q);
    endtask

    // A refused Write with immediate consumes no receive WQE and writes no CQE.
    task imm_cases(omr_fw_qp q);
        omr_cqe          c;
        longint unsigned a;
        int unsigned     t;
        post_recv(q);
        refuse("WRITE_ONLY_IMM of 512 bytes", q, `OMR_OP_WRITE_ONLY_IMM, 2 * MTU, 2 * MTU, 8'h61);
        refuse("WRITE_LAST_IMM with no message open", q, `OMR_OP_WRITE_LAST_IMM, 64, 64, 8'h61);
        a = new_buf(64);
        allow(a, 64);
        send(req(q, `OMR_OP_WRITE_ONLY_IMM, e_of[q.qpn], 64, a, -1, 11, 1'b1, 32'hC0FFEE01));
        msn_of[q.qpn]++;
        expect_resp("valid WRITE_ONLY_IMM after refusals", q, 8'h00, e_of[q.qpn], msn_of[q.qpn]);
        placed("valid WRITE_ONLY_IMM", a, 64, 11);
        e_of[q.qpn]++;
        tally("resp_in_order");
        tally("resp_ack_sent");
        t = 0;
        while (e.acc_b.read_byte(
            cq.slot_addr(0) + 31
        ) != 8'h01 && t < 4000) begin
            e.wait_cycles(8);
            t += 8;
        end
        c = new();
        c.unpack(e.acc_b.read_le(cq.slot_addr(0), 32));
        if (t >= 4000 || c.opcode != `OMR_CQE_OP_RECV_WRITE_IMM || c.imm != 32'hC0FFEE01 ||
            c.byte_len != 64 || c.qpn != q.qpn || c.wqe_idx != 0 || c.status != 0)
            omr_log::error("RX_CQE", $sformatf(
                           "receive CQE of the valid WRITE_ONLY_IMM (the first receive WQE, index 0): %s",
                           c.convert2string()
                           ));
        e.wait_cycles(400);
        if (e.acc_b.read_byte(cq.slot_addr(1) + 31) != 8'h00)
            omr_log::error("RX_CQE",
                           "a second CQE in CQ 1: a refused Write with immediate completed");
    endtask

    // Selective repeat: an out-of-sequence packet with a bad address is not placed and leaves
    // its bitmap bit clear; it is refused when it is resent and arrives at e.
    task sr_cases();
        omr_fw_qp        q;
        longint unsigned bad;
        new_qp(10, 1'b1, 24'h00_1000, q);
        bad = 64'h0001_0000_0500_0000;
        send(req(q, `OMR_OP_WRITE_ONLY, e_of[10] + 24'd1, 64, bad));
        expect_resp("SR: out of sequence with a bad address", q, 8'h60, e_of[10]);
        unwritten("SR: out of sequence with a bad address (aliased)", 64'h0000_0000_0500_0000, 64);
        tally("resp_out_of_seq");
        tally("resp_nak_sent");
        accept("SR: expected packet (e moves by one only)", q, `OMR_OP_WRITE_ONLY, 64);
        refuse("SR: the bad packet resent at e", q, `OMR_OP_WRITE_ONLY, 64, 64, 8'h62, bad);
        recover("SR refusal", q);
    endtask

    // Recovery by creating the QP again: traffic from the new expected PSN, no message open.
    task recreate_case(omr_fw_qp q0);
        omr_fw_qp q;
        new_qp(q0.qpn, 1'b0, 24'h77_0000, q);
        refuse("WRITE_MIDDLE after the QP was created again", q, `OMR_OP_WRITE_MIDDLE, MTU, 1024,
               8'h61);
        accept("WRITE_ONLY after the QP was created again", q, `OMR_OP_WRITE_ONLY, 100);
        accept("WRITE_FIRST after the QP was created again", q, `OMR_OP_WRITE_FIRST, MTU, 300);
        accept("WRITE_LAST after the QP was created again", q, `OMR_OP_WRITE_LAST, 300 - MTU, 300);
    endtask

    virtual task body();
        omr_fw_qp q;
        setup();
        new_qp(9, 1'b0, 24'hFF_FF80, q);
        accept("first WRITE_ONLY", q, `OMR_OP_WRITE_ONLY, 64);
        opcode_cases(q);
        length_cases(q);
        address_cases(q);
        flag_cases(q);
        imm_cases(q);
        sr_cases();
        recreate_case(q);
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
                "resp_refuse_inv",
                "resp_refuse_acc",
                "rx_drop_15"
            };
            foreach (names[i]) c[names[i]] = exp_cnt.exists(names[i]) ? exp_cnt[names[i]] : 0;
            check_counters(c);
        end
        if (n_refused < 24)
            omr_log::error("RX_REFUSE", $sformatf("only %0d refusals exercised", n_refused));
        omr_log::info("RX_REFUSE", $sformatf(
                      "%0d refused requests, %0d responses checked", n_refused, n_resp_checked));
    endtask
endclass
