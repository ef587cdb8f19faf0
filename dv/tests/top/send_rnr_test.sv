// send_rnr: receive WQEs posted late (Transport, "Acknowledgement" syndrome table and
// "Retransmission"). On Go-Back-N pairs, Sends, a Send with immediate, a three-packet Send and a
// Write with immediate are posted with no receive WQE on the responder: the responder answers
// the packet that needs one with an RNR NAK (PSN = that packet, value = the responder QP's
// min_rnr timer code) and starts a NAK episode (no sequence-error NAK for the packets behind
// it); the test posts the receive WQE only after it has seen the first (or, for every other
// message, the second) RNR NAK on B's TX stream, and the requester's retry after the RNR wait
// must then complete the message: the reference model binds the late receive WQE to the waiting
// message, and the responder model, fed with the frames the link delivers, predicts every RNR
// NAK and the responder's counters. A third pair keeps Writes flowing meanwhile. With
// +rnr_exhaust=1 one more pair has rnr_limit 1 and never gets a receive WQE: its Send must end
// with an error CQE of status 7 (RNR retry count exceeded) and its later WQE with WR_FLUSH.
// At the end: B's RNR NAK count (counter event) equals the model's, A's ACK handling counted
// every RNR NAK delivered to it, and every RNR NAK was followed by a resend of its PSN.
class send_rnr_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("send_rnr", vifs, 4000000);
    endfunction

    omr_fw_qp rnr_q[2];
    omr_fw_qp bg_q[$];
    omr_fw_qp ex_q;
    int unsigned n_late;

    // The number of RNR NAK frames B has sent for responder QP k so far
    function int unsigned n_rnr_seen(string k);
        int unsigned n;
        n = 0;
        if (e.sb.obs_resp.exists(k))
            foreach (e.sb.obs_resp[k][i])
            if (e.sb.obs_resp[k][i].synd[7:5] == `OMR_SYND_KIND_RNR) n++;
        return n;
    endfunction

    task late_msg(omr_fw_qp q, bit [7:0] op, int unsigned len, int unsigned wait_rnr);
        omr_fw_wqe   w;
        omr_ref_msg  m;
        omr_fw_wqe   rw;
        string       k;
        int unsigned n0;
        int unsigned t;
        k        = $sformatf("B.%0d", q.peer.qpn);
        n0       = n_rnr_seen(k);
        w        = e.make_write(q, len, (len == 0) ? 0 : 2, op == `OMR_WQE_OP_WRITE_IMM);
        w.opcode = op;
        if (op == `OMR_WQE_OP_SEND_IMM) w.imm = rng.next32();
        e.post_write(q, w, m, 1'b1, 1'b1);
        t = 0;
        while (n_rnr_seen(
            k
        ) < n0 + wait_rnr && t < 400000) begin
            e.wait_cycles(16);
            t += 16;
        end
        if (n_rnr_seen(k) < n0 + wait_rnr) begin
            omr_log::error("RNR_NONE", $sformatf(
                           "%s: %0d RNR NAKs from responder QP %s after %0d cycles, %0d awaited",
                           m.convert2string(),
                           n_rnr_seen(
                               k
                           ) - n0,
                           k,
                           t,
                           wait_rnr
                           ));
            return;
        end
        e.wait_cycles(50);
        if (op == `OMR_WQE_OP_WRITE_IMM) e.post_recv_buf(q.peer, 64, 1, rw);
        else e.post_recv_buf(q.peer, len + 16, 3, rw);
        n_late++;
        // the message completes once the requester's retry is merged
        t = 0;
        while (!m.complete() && t < 400000) begin
            e.wait_cycles(32);
            t += 32;
        end
    endtask

    virtual task body();
        omr_fw_cq cq;
        omr_fw_qp tmp[$];
        n_late = 0;
        e.enable_recv();
        e.enable_retx();
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        for (int i = 0; i < 2; i++) begin
            rnr_q[i] = e.new_pair(3 + i, 7 + i, (i == 0) ? `OMR_MTU_256 : `OMR_MTU_1024, 1'b0);
            rnr_q[i].scq = 0;
            rnr_q[i].rcq = 0;
            rnr_q[i].peer.scq = 1;
            rnr_q[i].peer.rcq = 1;
            rnr_q[i].rnr_limit = 3'd7;  // infinite
            rnr_q[i].peer.min_rnr = 5'd1;  // 0.01 ms
            e.create_pair(rnr_q[i]);
        end
        make_pairs(2, 20, 30, 0, 1, bg_q, 1'b0, `OMR_MTU_512);
        if (plusarg_int("rnr_exhaust", 0) != 0) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            ex_q              = e.new_pair(12, 14, `OMR_MTU_256, 1'b0);
            ex_q.scq          = 0;
            ex_q.rcq          = 0;
            ex_q.peer.scq     = 1;
            ex_q.peer.rcq     = 1;
            ex_q.rnr_limit    = 3'd1;
            ex_q.peer.min_rnr = 5'd1;
            e.create_pair(ex_q);
            e.err_cause["A.12"] = `OMR_CQS_RNR_RETRY_EXC_ERR;
            w                   = e.make_write(ex_q, 300, 1, 1'b0);
            w.opcode            = `OMR_WQE_OP_SEND;
            e.post_write(ex_q, w, m, 1'b1, 1'b1);
            w = e.make_write(ex_q, 100, 1, 1'b0);
            e.post_write(ex_q, w, m, 1'b1, 1'b1);
        end
        fork
            random_traffic(bg_q, plusarg_int("msgs", 30), 8192, 4, 8, 0);
            begin
                late_msg(rnr_q[0], `OMR_WQE_OP_SEND, 200, 1);
                late_msg(rnr_q[0], `OMR_WQE_OP_SEND_IMM, 0, 2);
                late_msg(rnr_q[0], `OMR_WQE_OP_SEND, 3 * 256, 1);
                late_msg(rnr_q[0], `OMR_WQE_OP_WRITE_IMM, 700, 2);
            end
            begin
                late_msg(rnr_q[1], `OMR_WQE_OP_SEND_IMM, 1500, 2);
                late_msg(rnr_q[1], `OMR_WQE_OP_SEND, 1, 1);
            end
        join
        e.wait_done();
    endtask

    virtual function void final_check();
        longint unsigned rnr_frames;
        super.final_check();
        rnr_frames = 0;
        foreach (e.sb.obs_resp[k])
        foreach (e.sb.obs_resp[k][i])
        if (e.sb.obs_resp[k][i].synd[7:5] == `OMR_SYND_KIND_RNR) rnr_frames++;
        if (n_late != 6)
            omr_log::error("RNR_CASES", $sformatf("%0d of 6 late receive WQEs posted", n_late));
        if (e.counter("A", "ack_rnr") != rnr_frames)
            omr_log::error("RNR_COUNT", $sformatf(
                           "A's ACK handling counted %0d RNR NAKs, B sent %0d (loss-free link)",
                           e.counter(
                               "A", "ack_rnr"
                           ),
                           rnr_frames
                           ));
        else omr_log::info("RNR_COUNT", $sformatf("%0d RNR NAKs sent and counted", rnr_frames));
        // every RNR NAK is followed by a resend of its PSN by the requester
        foreach (e.sb.obs_resp[k]) begin
            string rk;
            rk = "";
            foreach (e.sb.qp_of[q])
            if (e.sb.qp_of[q].inst == "A" && $sformatf("B.%0d", e.sb.qp_of[q].peer.qpn) == k)
                rk = q;
            foreach (e.sb.obs_resp[k][i]) begin
                bit found;
                if (e.sb.obs_resp[k][i].synd[7:5] != `OMR_SYND_KIND_RNR || rk == "") continue;
                found = 1'b0;
                if (e.sb.resends.exists(rk))
                    foreach (e.sb.resends[rk][j])
                    if (e.sb.resends[rk][j].psn == e.sb.obs_resp[k][i].psn) found = 1'b1;
                if (!found && !(ex_q != null && rk == "A.12"))
                    omr_log::error("RNR_RETRY", $sformatf(
                                   "RNR NAK of responder QP %s at PSN 0x%06h was never followed by a resend",
                                   k,
                                   e.sb.obs_resp[k][i].psn
                                   ));
            end
        end
    endfunction
endclass
