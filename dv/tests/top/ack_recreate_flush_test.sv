// ack_recreate_flush: an ACK handling job and a flush of a QP's earlier life that finish after
// firmware created the QP again, by injection into instance B (rx_inject_err_test). Rule: Data
// structures document, QP context: the new life starts from the line firmware wrote (word 9:
// una_psn and una_wqe_psn the initial PSN, sq_done 0; word 15 zero; word 0 ready-to-send);
// Completion unit document, QP error path: firmware ends the error state and the flush
// episode by writing word 0 again. So no job of the earlier life may write words 9 and 15 of
// the new life or complete its WQEs, and WQEs nothing acknowledged have no CQE.
// Scenario: memory read latency 600 cycles; a Go-Back-N QP of MTU 256 (QPN 50, timeout code 0:
// no timer in either life) sends a Write (wr_id 0xA000); the peer ACKs it (the ACK job re-reads
// the send queue: 600 cycles) and at once sends a 64-byte WRITE_ONLY whose scatter write
// answers SLVERR (QP error, flush queued behind the ACK job). 100 cycles later firmware writes
// word 0 with the reset state, creates the QP again (new rings, same initial PSNs, no timer) and
// posts two Writes (0xC000, 0xC001) with one doorbell. The run checks that the SLVERR came
// before the re-creation began and a read of the earlier life's send queue ended after the
// re-creation (else the case was not reached). 5,000 cycles later words 9 and 15 must equal
// the line firmware wrote, the QP must be ready-to-send, and no CQE of 0xC000 or 0xC001 exist.
class ack_recreate_flush_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 50;
    localparam bit [23:0] PSN = 24'h00_0100;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("ack_recreate_flush", vifs, 2000000);
    endfunction

    function omr_fw_wqe wr_wqe(bit [63:0] id);
        omr_fw_wqe w;
        w = new();
        w.add_sge(64'h0000_0500_0000 + 64'(id[7:0]) * 256, 64);
        w.length   = 64;
        w.raddr    = 64'h0000_0600_0000;
        w.signaled = 1'b1;
        w.wr_id    = id;
        return w;
    endfunction

    // An ACK frame from the peer to QP q of B: PSN, syndrome 0, MSN.
    function omr_eth_frame ack(omr_fw_qp q, bit [23:0] psn, bit [23:0] msn);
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
        b.synd   = 8'h00;
        b.msn    = msn;
        return b.build();
    endfunction

    // A QP created (whole line, then word 0 ready-to-send) with timeout code 0: no timer.
    task create(output omr_fw_qp q);
        make_qp(QPN, 1'b0, `OMR_MTU_256, PSN, q, 1'b0);
        q.timeout = 5'd0;
        e.fw_b.set_qp_state(q, `OMR_QPS_RTS);
    endtask

    static function string w9_str(bit [63:0] w);
        return $sformatf(
            "0x%016h (una_psn 0x%06h una_wqe_psn 0x%06h sq_done %0d)",
            w,
            w[23:0],
            w[47:24],
            w[63:48]
        );
    endfunction

    static function string w15_str(bit [63:0] w);
        return $sformatf(
            "0x%016h (msn_done %0d retry_cnt %0d replay_seq %0d tmr_st %0d)",
            w,
            w[23:0],
            w[26:24],
            w[31:30],
            w[57:56]
        );
    endfunction

    // The done cycle of the last burst in mbx that touches [lo, hi] (only error responses when
    // err_only); 0 when none.
    static function longint unsigned last_cycle(mailbox#(omr_axi_burst) mbx, longint unsigned lo,
                                                longint unsigned hi, bit err_only);
        omr_axi_burst    b;
        longint unsigned t;
        t = 0;
        while (mbx.num() > 0) begin
            void'(mbx.try_get(b));
            if ((!err_only || b.resp != `OMR_AXI_RESP_OKAY) && b.addr <= hi && b.last_addr() >= lo
                && b.done_cycle > t)
                t = b.done_cycle;
        end
        return t;
    endfunction

    // The number of CQEs of QP QPN in B's CQ 1 for the send WQEs 0xC000 and 0xC001; the first
    // is reported as an error.
    function int unsigned new_life_cqes(string what);
        int unsigned n;
        n = 0;
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn != 24'(QPN)) continue;
            omr_log::info("RECREATE_FLUSH", {"CQE of the QP: ", c.convert2string()});
            if (c.is_recv() || (c.wr_id != 64'hC000 && c.wr_id != 64'hC001)) continue;
            if (n == 0)
                omr_log::error("RECREATE_FLUSH", {
                               what, ": a CQE of its unacknowledged WQE: ", c.convert2string()});
            n++;
        end
        return n;
    endfunction

    // Wait up to timeout cycles for B's first request frame to the peer of QP QPN.
    task wait_request(int unsigned timeout, output bit seen);
        int unsigned t;
        seen = 1'b0;
        t    = 0;
        while (!seen && t < timeout) begin
            e.wait_cycles(4);
            t += 4;
            foreach (got[i])
            if (got[i].ok && !got[i].is_ack() && got[i].dqpn == 24'(QPN + 7)) seen = 1'b1;
        end
    endtask

    virtual task body();
        mailbox #(omr_axi_burst)                  wr_done;
        mailbox #(omr_axi_burst)                  rd_done;
        omr_fw_qp                                 q0;
        omr_fw_qp                                 q;
        longint unsigned                          a;
        longint unsigned                          t_reset;
        longint unsigned                          t_rts;
        longint unsigned                          t_err;
        longint unsigned                          t_sq;
        bit                      [`OMR_CTX_W-1:0] line;
        bit                      [`OMR_CTX_W-1:0] fw_line;
        bit                      [          63:0] w9;
        bit                      [          63:0] w15;
        bit                      [           2:0] st;
        string                                    what;
        bit                                       seen;
        what = $sformatf("QP %0d created again", QPN);
        setup();
        start_collect();
        wr_done = new();
        rd_done = new();
        e.mem_b.subscribe_writes(wr_done);
        e.mem_b.subscribe_reads(rd_done);
        e.mem_b.set_latency(600, 0, 20, 0);
        create(q0);
        e.fw_b.post_send(q0, wr_wqe(64'hA000));
        e.fw_b.ring_sq(q0);
        wait_request(6000, seen);
        if (!seen) begin
            omr_log::error("RECREATE_FLUSH", $sformatf(
                           "QP %0d: its earlier life's Write (wr_id 0xa000) was not sent", QPN));
            return;
        end
        omr_log::info("RECREATE_FLUSH",
                      "earlier life's Write sent; the peer ACKs it and sends a Write that fails");
        send(ack(q0, PSN, 24'd1));
        a = new_buf(64);
        allow(a, 64);
        e.mem_b.add_error_range(a, a + 63, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        send(req(q0, `OMR_OP_WRITE_ONLY, PSN, 64, a, 64, 1));
        e.wait_cycles(100);
        t_reset = e.mem_b.cycle;
        e.fw_b.set_qp_state(q0, `OMR_QPS_RESET);
        create(q);
        t_rts   = e.mem_b.cycle;
        fw_line = q.ctx_line(`OMR_QPS_RTS);
        e.fw_b.post_send(q, wr_wqe(64'hC000));
        e.fw_b.post_send(q, wr_wqe(64'hC001));
        e.fw_b.ring_sq(q);
        omr_log::info(
            "RECREATE_FLUSH", $sformatf(
            "%s from cycle %0d to %0d; WQEs 0xc000 and 0xc001 posted", what, t_reset, t_rts));
        e.wait_cycles(5000);
        drain_events();
        // the case: the earlier life's error before the re-creation, its send-queue read after it
        t_err = last_cycle(wr_done, a, a + 63, 1'b1);
        t_sq  = last_cycle(rd_done, q0.sq_base, q0.sq_base + 64 * q0.sq_size() - 1, 1'b0);
        if (t_err == 0 || t_err >= t_reset)
            omr_log::error("RECREATE_FLUSH", $sformatf(
                           "case not reached: %s from cycle %0d, %s at %0d",
                           what,
                           t_reset,
                           "its earlier life's SLVERR write response",
                           t_err
                           ));
        if (t_sq <= t_rts)
            omr_log::error("RECREATE_FLUSH", $sformatf(
                           "case not reached: %s by cycle %0d, %s at %0d",
                           what,
                           t_rts,
                           "the last read of its earlier life's send queue ended",
                           t_sq
                           ));
        void'(new_life_cqes(what));
        e.fw_b.read_ctx(QPN, line);
        w9  = line[`OMR_CTX_UNA_PSN_LSB+:64];
        w15 = line[`OMR_CTX_MSN_DONE_LSB+:64];
        st  = line[`OMR_CTX_STATE_LSB+:3];
        omr_log::info(
            "RECREATE_FLUSH", {
            what, $sformatf(": state %0d, word 9 ", st), w9_str(w9), ", word 15 ", w15_str(w15)});
        if (w9 != fw_line[`OMR_CTX_UNA_PSN_LSB+:64])
            omr_log::error("RECREATE_FLUSH", {
                           what,
                           ": context word 9 ",
                           w9_str(w9),
                           ", firmware wrote ",
                           w9_str(fw_line[`OMR_CTX_UNA_PSN_LSB+:64])
                           });
        if (w15 != fw_line[`OMR_CTX_MSN_DONE_LSB+:64])
            omr_log::error("RECREATE_FLUSH", {
                           what,
                           ": context word 15 ",
                           w15_str(w15),
                           ", firmware wrote ",
                           w15_str(fw_line[`OMR_CTX_MSN_DONE_LSB+:64])
                           });
        if (st != `OMR_QPS_RTS)
            omr_log::error("RECREATE_FLUSH", $sformatf(
                           "%s: state %0d, expected ready-to-send (%0d)", what, st, (`OMR_QPS_RTS)
                           ));
    endtask
endclass
