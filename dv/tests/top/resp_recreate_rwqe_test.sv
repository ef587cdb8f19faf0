// resp_recreate_rwqe: the receive WQEs of a QP created again, by injection into instance B
// (rx_inject_err_test), against the Data structures document (QP context: firmware creates a QP
// through the QP command, the whole line and then word 0 with ready-to-send, words 6 to 15
// starting at zero, so rq_ci is 0) and the Transport document ("Send and receive WQEs": byte o
// of a Send goes to byte o of the receive buffer of the WQE at rq_ci; a NAK invalid request
// moves the requester's QP to the error state). A receive WQE posted in an earlier life of a
// QP is no longer the QP's: firmware may rewrite its ring entry and reuse its buffer.
// On a Go-Back-N QP of MTU 1,024 two receive WQEs are posted at RQ indices 0 and 1 (wr_id
// 0xA000 and 0xA001, a 4 KB buffer each) with one RQ doorbell; the peer's SEND_ONLY consumes
// WQE 0 (so WQE 1 may be fetched ahead). The QP's requester sends a 64-byte Write, which the
// peer answers NAK invalid request (0x61): the QP must go to the error state and the Write
// complete with status 9 (remote invalid request). Firmware creates the QP again with the same
// rings and new PSNs, posts a WQE at RQ index 0 (wr_id 0xB000, a new buffer) and the peer sends
// a SEND_ONLY of 100 bytes; then a WQE at index 1 (wr_id 0xB001, a new buffer) and a SEND_ONLY
// of 91 bytes. Each Send must be acknowledged with its PSN and complete with a receive CQE of
// the WQE posted for it (wr_id, wqe_idx, status 0, byte_len, opcode 8, flags 0x02), its bytes
// in that WQE's buffer; the buffer of WQE 0xA001 of the earlier life stays unwritten.
class resp_recreate_rwqe_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned BUF = 4096;
    localparam int unsigned QPN = 12;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_recreate_rwqe", vifs, 2000000);
    endfunction

    // A receive WQE of one SGE of BUF bytes at a fresh buffer on q, without a doorbell; the
    // buffer address. The buffer is registered with the scoreboard (a write into a buffer that
    // must stay unwritten is judged by unwritten(), which names the case).
    task post_wqe(omr_fw_qp q, bit [63:0] wr_id, output longint unsigned a);
        omr_fw_wqe rw;
        a = new_buf(BUF);
        allow(a, BUF);
        rw = new();
        rw.add_sge(a, BUF, 32'h200);
        rw.wr_id = wr_id;
        e.fw_b.post_recv(q, rw);
    endtask

    // Every CQE of QP qpn in B's CQ 1, receive side (recv 1) or send side (recv 0), in ring order.
    function void cqes_of(int unsigned qpn, bit recv, ref omr_cqe cs[$]);
        cs.delete();
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn == 24'(qpn) && c.is_recv() == recv) cs.push_back(c);
        end
    endfunction

    // Wait up to timeout cycles for CQE number n (from 0) of QP qpn on the given side; null when
    // it is not written.
    task wait_nth_cqe(int unsigned qpn, bit recv, int unsigned n, int unsigned timeout,
                      output omr_cqe c);
        omr_cqe      cs[$];
        int unsigned t;
        t = 0;
        cqes_of(qpn, recv, cs);
        while (cs.size() <= n && t < timeout) begin
            e.wait_cycles(16);
            t += 16;
            cqes_of(qpn, recv, cs);
        end
        c = (cs.size() > n) ? cs[n] : null;
    endtask

    // A SEND_ONLY of len bytes at psn (payload pattern seed) to q: it must be acknowledged with
    // its PSN and complete with a success receive CQE of the WQE posted at RQ index idx with
    // wr_id, its bytes placed at buffer a.
    task send_one(string what, omr_fw_qp q, bit [23:0] psn, int unsigned len, int seed,
                  bit [63:0] wr_id, bit [15:0] idx, longint unsigned a);
        omr_cqe      cs   [$];
        omr_cqe      c;
        omr_cqe      x;
        string       diff;
        int          from;
        int          k;
        int unsigned n0;
        cqes_of(q.qpn, 1'b1, cs);
        n0   = cs.size();
        from = got.size();
        send(req(q, `OMR_OP_SEND_ONLY, psn, len, 0, len, seed));
        // the first answer to the Send, whatever its syndrome
        wait_resp(q, 8'h00, 3000, k, 8'h00, from);
        if (k < 0 || got[k].synd != 8'h00 || got[k].psn != psn) begin
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "%s: QP %0d SEND_ONLY of %0d bytes at PSN 0x%06h: expected an ACK with its PSN, got %s",
                           what,
                           q.qpn,
                           len,
                           psn,
                           (k < 0) ? "nothing" : got[k].convert2string()
                           ));
            return;
        end
        wait_nth_cqe(q.qpn, 1'b1, n0, 3000, c);
        if (c == null) begin
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "%s: QP %0d: no receive CQE for the acknowledged Send at PSN 0x%06h",
                           what,
                           q.qpn,
                           psn
                           ));
            return;
        end
        x          = new();
        x.wr_id    = wr_id;
        x.byte_len = len;
        x.imm      = 0;
        x.qpn      = 24'(q.qpn);
        x.opcode   = 8'd8;
        x.status   = `OMR_CQS_SUCCESS;
        x.flags    = 8'h02;
        x.wqe_idx  = idx;
        if (!x.compare(c, diff))
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "%s: QP %0d: the receive CQE of the Send at PSN 0x%06h is not that of the WQE posted at RQ index %0d (wr_id 0x%0h): %s",
                           what,
                           q.qpn,
                           psn,
                           idx,
                           wr_id,
                           diff
                           ));
        placed(what, a, len, seed);
    endtask

    virtual task body();
        omr_fw_qp               q;
        omr_fw_wqe              w;
        omr_cqe                 c;
        longint unsigned        a0;
        longint unsigned        a1;
        longint unsigned        b0;
        longint unsigned        b1;
        longint unsigned        src;
        bit              [23:0] wpsn;
        bit              [ 2:0] st;
        bit                     rerr;
        int                     k;
        int unsigned            t;
        setup();
        start_collect();
        // first life: two receive WQEs, one doorbell; a Send consumes WQE 0
        make_qp(QPN, 1'b0, `OMR_MTU_1024, 24'h00_2000, q);
        post_wqe(q, 64'hA000, a0);
        post_wqe(q, 64'hA001, a1);
        e.fw_b.ring_rq(q);
        e.wait_cycles(300);
        send_one("first life", q, 24'h00_2000, 100, 1, 64'hA000, 16'd0, a0);
        e.wait_cycles(500);
        // the QP's requester: a 64-byte Write, answered NAK invalid request by the peer
        src = e.fw_b.alloc_buffer(64, 0, 64);
        e.fw_b.fill_random(src, 64);
        w        = new();
        w.opcode = `OMR_WQE_OP_WRITE;
        w.add_sge(src, 64, 32'h100);
        w.length = 64;
        w.raddr  = 64'h0000_0100_0000;
        w.rkey   = 32'h101;
        w.wr_id  = 64'hC000;
        e.fw_b.post_send(q, w);
        e.fw_b.ring_sq(q);
        k = -1;
        t = 0;
        while (k < 0 && t < 4000) begin
            foreach (got[i])
            if (got[i].ok && got[i].opcode == `OMR_OP_WRITE_ONLY && got[i].dqpn == 24'(QPN + 7))
                k = i;
            if (k < 0) begin
                e.wait_cycles(16);
                t += 16;
            end
        end
        if (k < 0) begin
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "QP %0d: its requester sent no WRITE_ONLY for its Write WQE", QPN));
            return;
        end
        wpsn = got[k].psn;
        send(nak(q, wpsn, 8'h61, 24'd0));
        wait_nth_cqe(QPN, 1'b0, 0, 4000, c);
        if (c == null || c.status != `OMR_CQS_REM_INV_REQ_ERR || c.wr_id != 64'hC000)
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "QP %0d: its Write answered NAK invalid request: send CQE %s, expected wr_id 0xc000 with status 9",
                           QPN,
                           (c == null) ? "none" : c.convert2string()
                           ));
        qp_status(q, st, rerr);
        if (st != `OMR_QPS_ERROR)
            omr_log::error("RECREATE_RWQE", $sformatf(
                           "QP %0d: state %0d after its Write was answered NAK invalid request; expected %0d (error)",
                           QPN,
                           st,
                           (`OMR_QPS_ERROR)
                           ));
        if (omr_log::n_errors != 0) return;
        // second life: the same rings, new PSNs; new WQEs at RQ indices 0 and 1
        q.init_psn  = 24'h00_0500;
        q.init_epsn = 24'h00_6000;
        e.fw_b.create_qp(q, 1'b0, 1'b1);
        omr_log::info("TEST", $sformatf(
                      "QP %0d created again (same rings, epsn 0x%06h)", QPN, q.init_epsn));
        post_wqe(q, 64'hB000, b0);
        e.fw_b.ring_rq(q);
        e.wait_cycles(300);
        send_one("created again, RQ index 0", q, 24'h00_6000, 100, 2, 64'hB000, 16'd0, b0);
        post_wqe(q, 64'hB001, b1);
        e.fw_b.ring_rq(q);
        e.wait_cycles(300);
        send_one("created again, RQ index 1", q, 24'h00_6001, 91, 3, 64'hB001, 16'd1, b1);
        unwritten("WQE 0xA001 of the earlier life", a1, BUF);
    endtask

    // An ACK frame from the peer to QP q of B: PSN, syndrome, MSN.
    function omr_eth_frame nak(omr_fw_qp q, bit [23:0] psn, bit [7:0] synd, bit [23:0] msn);
        omr_frame_builder b;
        b        = new();
        b.dmac   = DUT_MAC;
        b.smac   = PEER_MAC;
        b.sip    = PEER_IP;
        b.dip    = DUT_IP;
        b.sport  = 16'hC000 | 16'(q.qpn + 7);
        b.opcode = `OMR_OP_ACK;
        b.psn    = psn;
        b.flags  = 8'h00;
        b.dqpn   = 24'(q.qpn);
        b.synd   = synd;
        b.msn    = msn;
        return b.build();
    endfunction
endclass
