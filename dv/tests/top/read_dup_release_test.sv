// read_dup_release: a duplicate Read response after its Read's release must release nothing
// (Transport, "RDMA Read, requester", step 1: a response with PSN q releases only the WQEs
// before q, and a WQE is released only when an ACK or a response acknowledges its last PSN;
// requirements, "Errors": a WQE whose data was not delivered ends with an error CQE). One QP
// A.8 to B.24, MTU 256 (+sr=1: selective repeat), timeout code +timeout (8) at RETX_TICK +tick
// (32 cycles), retry limit 2; one doorbell for a Read of 1,024 bytes (4 responses, PSNs p to
// p + 3) and a 78-byte Send (PSN p + 4). The link loses response p + 1 once (implied NAKs, a
// shortened READ_REQ at p + 1) and every copy of the Send; with +dup_req=1 it also duplicates the
// first READ_REQ at p + 1, so that its responses come back again after the Read's release
// whatever number of replays the implied NAKs decide. Expected, from the reference model: the
// Read's CQE with success and its bytes in place; the Send's CQE with status 6 (retry count
// exceeded) after every copy was lost (the replays of the implied NAKs count in the same retry
// count, so the number of copies is not judged), and one QP error event {4, 6, QPN}. The test
// judges the QP's CQEs itself (the scoreboard watches its CQ), each against the model's
// prediction; the run fails unless the Send was sent at least once, and with +dup_req=1 unless
// a duplicate response was dropped (placement unit event DUP).
class read_dup_release_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL
`ifdef OMR_EVT_RDQ_LSB
    localparam int unsigned RDQ_EVT = `OMR_EVT_RDQ_LSB;
`else
    localparam int unsigned RDQ_EVT = 112;
`endif

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_dup_release", vifs, 2000000);
        frame_sequence = 1'b0;
        e.add_counter("rdq_accepted", RDQ_EVT + 0);
        e.add_counter("rdq_dup", RDQ_EVT + 1);
        e.add_counter("rdq_implied_nak", RDQ_EVT + 4);
        e.enable_read();
        e.enable_recv();
        e.enable_retx();
    endfunction

    // Read and pop every entry of the on-chip event queue of instance A.
    task drain_events(ref bit [31:0] ev[$]);
        bit [31:0] st;
        bit [31:0] d;
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
            ev.push_back(d);
            e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
        end
    endtask

    virtual task body();
        omr_fw_cq               cq;
        omr_fw_qp               q;
        omr_fw_wqe              w;
        omr_ref_msg             rd;
        omr_ref_msg             snd;
        bit              [23:0] p;
        bit              [31:0] ev      [$];
        longint unsigned        t_out;
        longint unsigned        limit;
        longint unsigned        t;
        int unsigned            tick;
        int unsigned            n_send;
        int unsigned            n_qp_ev;
        string                  diff;
        tick = plusarg_int("tick", 32);
        e.bring_up();
        e.fw_a.wr(REG_RETX_TICK, 32'(tick));
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        q                  = e.new_pair(8, 24, `OMR_MTU_256, plusarg_int("sr", 0) != 0);
        q.scq              = 0;
        q.rcq              = 0;
        q.peer.scq         = 1;
        q.peer.rcq         = 1;
        q.timeout          = 5'(plusarg_int("timeout", 8));
        q.peer.timeout     = q.timeout;
        q.retry_limit      = 3'd2;
        q.peer.retry_limit = 3'd2;
        e.create_pair(q);
        e.sb.watch_cq["A.0"] = 1'b1;
        w                    = e.make_read(q, 1024, 1);
        w.signaled           = 1'b1;
        e.post_read(q, w, rd, 1'b0);
        // the Send is to end with status 6 and the QP in the error state
        e.err_cause["A.8"] = `OMR_CQS_RETRY_EXC_ERR;
        w                  = e.make_write(q, 78, 1, 1'b0);
        w.opcode           = `OMR_WQE_OP_SEND;
        w.signaled         = 1'b1;
        e.post_write(q, w, snd, 1'b0);
        p = rd.first_psn;
        e.link.add_rule(OMR_LINK_B2A, q.qpn, p + 24'd1, OMR_LINK_DROP);
        e.link.add_rule(OMR_LINK_A2B, q.peer.qpn, p + 24'd4, OMR_LINK_DROP, 1'b1);
        if (plusarg_int("dup_req", 0) != 0)
            e.link.add_rule(OMR_LINK_A2B, q.peer.qpn, p + 24'd1, OMR_LINK_DUP);
        omr_log::info("TEST", $sformatf(
                      "Read PSNs 0x%06h..0x%06h, Send PSN 0x%06h; response 0x%06h lost once",
                      p,
                      p + 24'd3,
                      p + 24'd4,
                      p + 24'd1
                      ));
        e.ring(q);
        // first copy and retry_limit retries, each within two timeouts (lazy re-arm)
        t_out = (longint'(1) << (q.timeout - 1)) * tick;
        limit = 2 * t_out * (q.retry_limit + 2) + 20000;
        t     = 0;
        while (e.sb.watched.size() < 2 && t < limit) begin
            e.wait_cycles(64);
            t += 64;
        end
        n_send = e.link.rule_hits(OMR_LINK_A2B, q.peer.qpn, p + 24'd4);
        omr_log::info("TEST", $sformatf(
                      "%0d CQEs of A.8 after %0d cycles; %0d copies of the Send lost by the link",
                      e.sb.watched.size(),
                      t,
                      n_send
                      ));
        if (e.sb.watched.size() < 2)
            omr_log::error(
                "READ_DUP_NO_CQE", $sformatf(
                "%0d of the 2 CQEs of QP A.8 within %0d cycles", e.sb.watched.size(), limit));
        if (e.sb.watched.size() >= 1) begin
            if (!rd.send_cqe.compare(e.sb.watched[0], diff))
                omr_log::error("READ_DUP_READ_CQE", $sformatf(
                               "the Read's CQE: %s\n  expected %s\n  observed %s",
                               diff,
                               rd.send_cqe.convert2string(),
                               e.sb.watched[0].convert2string()
                               ));
            rd.send_cqe_seen = 1'b1;
            e.sb.check_dest(rd, 1'b1, "at its send CQE");
        end
        if (e.sb.watched.size() >= 2) begin
            omr_cqe c;
            c = e.sb.watched[1];
            if (c.status == `OMR_CQS_SUCCESS)
                omr_log::error("READ_DUP_RELEASE", $sformatf(
                               {
                                   "the Send (PSN 0x%06h) completed with success, but the link lost ",
                                   "all %0d of its copies and no ACK covered it: a duplicate Read ",
                                   "response whose PSN is before the Send's first PSN released ",
                                   "it: %s"
                               },
                               p + 24'd4,
                               n_send,
                               c.convert2string()
                               ));
            else if (!snd.send_cqe.compare(c, diff))
                omr_log::error("READ_DUP_SEND_CQE", $sformatf(
                               "the Send's CQE: %s\n  expected %s\n  observed %s",
                               diff,
                               snd.send_cqe.convert2string(),
                               c.convert2string()
                               ));
            snd.send_cqe_seen = 1'b1;
            e.sb.close_qp("A.8");
        end
        if (n_send == 0) omr_log::error("READ_DUP_NOT_REACHED", "the Send was never sent");
        if (e.sb.watched.size() > 2)
            omr_log::error("READ_DUP_CQE", $sformatf(
                           "%0d CQEs of QP A.8, expected 2: %s",
                           e.sb.watched.size(),
                           e.sb.watched[2].convert2string()
                           ));
        // the QP error event of the retry exhaustion
        e.wait_cycles(500);
        drain_events(ev);
        n_qp_ev = 0;
        foreach (ev[i]) begin
            if (ev[i] == {`OMR_AEQ_QP_ERR, `OMR_CQS_RETRY_EXC_ERR, 16'(q.qpn)}) n_qp_ev++;
            else
                omr_log::error("READ_DUP_EVENT", $sformatf(
                               "unexpected event 0x%08h (expected only 0x%08h)",
                               ev[i],
                               {
                                   `OMR_AEQ_QP_ERR, `OMR_CQS_RETRY_EXC_ERR, 16'(q.qpn)
                               }
                               ));
        end
        if (n_qp_ev != 1)
            omr_log::error("READ_DUP_EVENT", $sformatf(
                           "%0d QP error events {4, 6, %0d}, expected one", n_qp_ev, q.qpn));
        e.wait_done();
    endtask

    virtual function void final_check();
        omr_log::info("READ_DUP", $sformatf(
                      {
                          "READ_REQs resent %0d (%0d shortened), duplicate responses dropped %0d, ",
                          "implied NAKs %0d"
                      },
                      e.sb.n_read_resent,
                      e.sb.n_read_short,
                      e.counter(
                          "A", "rdq_dup"
                      ),
                      e.counter(
                          "A", "rdq_implied_nak"
                      )
                      ));
        if (plusarg_int("dup_req", 0) != 0 && e.counter("A", "rdq_dup") == 0)
            omr_log::error("READ_DUP_NOT_REACHED", "no duplicate Read response came to A");
        super.final_check();
    endfunction
endclass
