// cmpl_recreate: a QP error of a QP's earlier life that is still inside the completion unit when
// firmware creates the QP again, by injection into instance B (rx_inject_err_test). Rules: Data
// structures document, QP context (the new life starts from the line firmware wrote, word 0
// ready-to-send); Completion unit document, "QP error path" (an episode sets the error state,
// then queues one event and one flush; firmware's write of word 0 ends the episode);
// Architecture document, "QP notice" (a notice of the reset or init state ends the QP's work in
// every unit: no state write, event or flush that was not yet issued). So the earlier life's
// error must neither put the new life in the error state nor flush its WQEs.
// Scenario: QP 30 of B (Go-Back-N, MTU 256, PSNs 0x000100, no retransmit timer); the peer's
// 64-byte WRITE_ONLY at epsn goes to a buffer whose write answers SLVERR (the responder reports
// a QP error, status 8). The probe (omr_tb_probe_pkg::cr_*) holds the completion unit's output:
// +case=state its context request stream, so the report waits for the acceptance of its error
// state write; +case=flush its flush stream, so the state write is taken and the flush waits in
// the unit's flush queue. The corner is checked with the probe (CORNER_CMPL_RECREATE): the
// report taken by the completion unit, and (state) no state write or (flush) the state write but
// no flush of the QP taken, when firmware starts the re-creation: word 0 in the reset state,
// the whole line in the reset state (new rings, same PSNs), word 0 ready-to-send. The new life
// posts two signaled 64-byte Writes (wr_id 0xC000, 0xC001) with one doorbell; once both are
// sent the hold ends, and 1,000 cycles later the peer ACKs them (PSN 0x000101, MSN 2). Then the
// QP must be ready-to-send, its send CQ must hold exactly two CQEs of the QP, 0xC000 and
// 0xC001 in order, both successful, and the completion unit must have taken no state write of
// the QP (state) nor handed over a flush of it (both cases) since the re-creation began; in
// case state B's event queue holds no QP error event of the QP.
class cmpl_recreate_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 30;
    localparam bit [23:0] PSN = 24'h00_0100;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("cmpl_recreate", vifs, 2000000);
    endfunction

    // A QP on B created as firmware creates it: the whole line in the reset state (fresh rings),
    // then word 0 ready-to-send; timeout code 0 (no retransmit timer).
    task create(output omr_fw_qp q);
        q           = new("B", QPN);
        q.dmac      = PEER_MAC;
        q.dip       = PEER_IP;
        q.rqpn      = 24'(QPN + 7);
        q.init_psn  = PSN;
        q.init_epsn = PSN;
        q.rcq       = 1;
        q.scq       = 1;
        q.retx_mode = `OMR_RETX_GBN;
        q.mtu_code  = `OMR_MTU_256;
        q.timeout   = 5'd0;
        e.fw_b.create_qp(q, 1'b1, 1'b1, `OMR_QPS_RESET);
        qps[QPN] = q;
    endtask

    function omr_eth_frame ack(bit [23:0] psn, bit [23:0] msn);
        omr_frame_builder b;
        b        = new();
        b.dmac   = DUT_MAC;
        b.smac   = PEER_MAC;
        b.sip    = PEER_IP;
        b.dip    = DUT_IP;
        b.sport  = 16'hC000 | 16'(QPN + 7);
        b.opcode = `OMR_OP_ACK;
        b.psn    = psn;
        b.flags  = 8'h00;
        b.dqpn   = 24'(QPN);
        b.synd   = 8'h00;
        b.msn    = msn;
        return b.build();
    endfunction

    function int unsigned n_after(const ref longint unsigned q[$], input longint unsigned t);
        int unsigned n;
        n = 0;
        foreach (q[i]) if (q[i] >= t) n++;
        return n;
    endfunction

    virtual task body();
        omr_fw_qp               q0;
        omr_fw_qp               q;
        omr_fw_wqe              w;
        longint unsigned        a;
        longint unsigned        t_reset_ps;
        bit              [63:0] ids        [2];
        bit              [ 2:0] st;
        bit                     rerr;
        bit              [31:0] ev;
        string                  tcase;
        string                  what;
        int unsigned            t;
        int unsigned            nsent;
        int unsigned            n_cqe;
        int                     from;
        if (!$value$plusargs("case=%s", tcase)) tcase = "state";
        what = $sformatf("QP %0d created again", QPN);
        if (tcase != "state" && tcase != "flush") begin
            omr_log::error("CMPL_RECREATE", {"unknown +case=", tcase});
            return;
        end
        setup();
        start_collect();
        if (!omr_tb_probe_pkg::cr_on) begin
            omr_log::error("CORNER_CMPL_RECREATE", "completion unit probe not bound");
            return;
        end
        omr_tb_probe_pkg::cr_qpn = QPN;
        create(q0);
        // the earlier life's QP error, held inside the completion unit
        if (tcase == "state") omr_tb_probe_pkg::cr_hold_ctx = 1'b1;
        else omr_tb_probe_pkg::cr_hold_flush = 1'b1;
        a = new_buf(64);
        allow(a, 64);
        e.mem_b.add_error_range(a, a + 63, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        send(req(q0, `OMR_OP_WRITE_ONLY, PSN, 64, a, 64, 1));
        for (t = 0; t < 3000; t += 8) begin
            e.wait_cycles(8);
            if (omr_tb_probe_pkg::cr_qperr_t.size() != 0 &&
                (tcase == "state" || omr_tb_probe_pkg::cr_ctx_t.size() != 0))
                break;
        end
        e.wait_cycles(50);
        if (omr_tb_probe_pkg::cr_qperr_t.size() == 0 ||
            (tcase == "state" && omr_tb_probe_pkg::cr_ctx_t.size() != 0) ||
            (tcase == "flush" && omr_tb_probe_pkg::cr_ctx_t.size() == 0) ||
            omr_tb_probe_pkg::cr_flush_t.size() != 0) begin
            omr_log::error("CORNER_CMPL_RECREATE", $sformatf(
                           {
                               "case %s not reached: QP %0d's error reports taken %0d, state ",
                               "writes taken %0d, flushes taken %0d before the re-creation"
                           },
                           tcase,
                           QPN,
                           omr_tb_probe_pkg::cr_qperr_t.size(),
                           omr_tb_probe_pkg::cr_ctx_t.size(),
                           omr_tb_probe_pkg::cr_flush_t.size()
                           ));
            omr_tb_probe_pkg::cr_hold_ctx   = 1'b0;
            omr_tb_probe_pkg::cr_hold_flush = 1'b0;
            return;
        end
        // a held state write leaves the earlier life ready-to-send
        qp_status(q0, st, rerr);
        if (tcase == "state" && st != `OMR_QPS_RTS) begin
            omr_log::error(
                "CORNER_CMPL_RECREATE", $sformatf(
                "case state not reached: QP %0d in state %0d while its state write is held", QPN, st
                ));
            omr_tb_probe_pkg::cr_hold_ctx = 1'b0;
            return;
        end
        omr_log::info("CMPL_RECREATE", $sformatf(
                      "case %s: the earlier life's QP error is held in the completion unit", tcase
                      ));
        e.mem_b.clear_error_ranges();
        from       = got.size();
        t_reset_ps = longint'($time);
        e.fw_b.set_qp_state(q0, `OMR_QPS_RESET);
        create(q);
        omr_log::info("CMPL_RECREATE", {what, ": ", q.convert2string()});
        ids = '{64'hC000, 64'hC001};
        foreach (ids[i]) begin
            w = new();
            w.add_sge(e.fw_b.alloc_buffer(64, 0), 64);
            w.length   = 64;
            w.raddr    = 64'h0000_0720_0000 + 64'(i) * 64;
            w.signaled = 1'b1;
            w.wr_id    = ids[i];
            e.fw_b.post_send(q, w);
        end
        e.fw_b.ring_sq(q);
        nsent = 0;
        for (t = 0; t < 4000 && nsent < 2; t += 8) begin
            e.wait_cycles(8);
            nsent = 0;
            for (int k = from; k < got.size(); k++)
            if (got[k].ok && got[k].is_request() && got[k].dqpn == 24'(QPN + 7)) nsent++;
        end
        if (nsent < 2)
            omr_log::error("CMPL_RECREATE", $sformatf(
                           "%s: %0d of its 2 Writes sent in %0d cycles", what, nsent, t));
        // the hold ends: whatever the unit still holds of the earlier life may go now
        omr_tb_probe_pkg::cr_hold_ctx   = 1'b0;
        omr_tb_probe_pkg::cr_hold_flush = 1'b0;
        e.wait_cycles(1000);
        send(ack(PSN + 24'd1, 24'd2));
        e.wait_cycles(1500);
        qp_status(q, st, rerr);
        omr_log::info("CMPL_RECREATE", $sformatf("%s: state %0d rsp_err %0d", what, st, rerr));
        if (st != `OMR_QPS_RTS)
            omr_log::error("CMPL_RECREATE", $sformatf(
                           {
                               "%s: state %0d after its earlier life's QP error, ",
                               "expected ready-to-send (%0d)"
                           },
                           what,
                           st,
                           (`OMR_QPS_RTS)
                           ));
        n_cqe = 0;
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn != 24'(QPN) || c.is_recv()) continue;
            omr_log::info("CMPL_RECREATE", {"send CQE of the QP: ", c.convert2string()});
            if (n_cqe >= 2 || c.wr_id != ids[n_cqe] || c.status != `OMR_CQS_SUCCESS)
                omr_log::error("CMPL_RECREATE", {
                               what,
                               ": send CQE ",
                               c.convert2string(),
                               (n_cqe < 2) ? $sformatf(
                                   "; expected wr_id 0x%0h with status 0 (not flushed)", ids[n_cqe]
                               ) : "; expected no more CQEs"
                               });
            n_cqe++;
        end
        if (n_cqe < 2)
            omr_log::error(
                "CMPL_RECREATE", $sformatf(
                "%s: %0d send CQEs of the QP after the peer's ACK, expected 2", what, n_cqe));
        if (n_after(omr_tb_probe_pkg::cr_flush_t, t_reset_ps) != 0)
            omr_log::error("CMPL_RECREATE", $sformatf(
                           "%s: the completion unit handed %0d flushes of the QP %s",
                           what,
                           n_after(
                               omr_tb_probe_pkg::cr_flush_t, t_reset_ps
                           ),
                           "to the ACK handling after the re-creation began"
                           ));
        if (tcase == "state" && n_after(omr_tb_probe_pkg::cr_ctx_t, t_reset_ps) != 0)
            omr_log::error("CMPL_RECREATE", $sformatf(
                           "%s: the completion unit wrote the QP's context %0d times %s",
                           what,
                           n_after(
                               omr_tb_probe_pkg::cr_ctx_t, t_reset_ps
                           ),
                           "(error state) after the re-creation began"
                           ));
        drain_events();
        ev = {`OMR_AEQ_QP_ERR, `OMR_CQS_LOC_DMA_ERR, 16'(QPN)};
        if (tcase == "state" && has_event(ev))
            omr_log::error("CMPL_RECREATE", $sformatf(
                           "%s: QP error event 0x%08h of its earlier life's error after the %s",
                           what,
                           ev,
                           "re-creation (its state write was not taken before it)"
                           ));
    endtask
endclass
