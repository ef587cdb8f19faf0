// retx_exhaust: retry exhaustion on one QP while the others complete (Transport,
// "Retransmission"; Data structures, "CQE" status 6). The victim pair (A.10 to B.12, Go-Back-N,
// retry limit +retry_limit (2), timeout code +timeout) has its peer unplugged: the link drops
// every frame to B.12. Its three WQEs (one unsignaled) must complete with error CQEs, signaled
// or not, the first with status 6 (retry count exceeded) and the others with WR_FLUSH (3); the
// requester resends the first PSN exactly retry-limit times (one replay per timeout until the
// retry count passes the limit), and after its error CQE the victim sends no request frame
// (a grace of close_grace cycles for frames already in the TX path). A WQE posted on the victim
// after its error CQE is flushed too (WR_FLUSH). Four other pairs run random Writes and Writes
// with immediate meanwhile and must complete byte-exact with every CQE.
class retx_exhaust_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("retx_exhaust", vifs, 20000000);
    endfunction

    int unsigned timeout_code;
    omr_fw_qp victim;
    omr_ref_msg vmsg[$];

    virtual function void pair_hook(omr_fw_qp q);
        q.timeout      = 5'(timeout_code);
        q.peer.timeout = 5'(timeout_code);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps[$];
        omr_ref_msg  m;
        omr_fw_wqe   w;
        int unsigned t;
        timeout_code = plusarg_int("timeout", 2);
        e.enable_retx();
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("A", 1, 12, cq);
        e.create_cq("B", 2, 12, cq);
        pair_hook_on = 1'b1;
        make_pairs(4, 16, 40, 0, 2, qps, 1'b1);
        pair_hook_on       = 1'b0;
        victim             = e.new_pair(10, 12, `OMR_MTU_512, 1'b0);
        victim.scq         = 1;
        victim.rcq         = 1;
        victim.peer.scq    = 2;
        victim.peer.rcq    = 2;
        victim.timeout     = 5'(timeout_code);
        victim.retry_limit = 3'(plusarg_int("retry_limit", 2));
        e.create_pair(victim);
        e.link.unplug(OMR_LINK_A2B, 12);
        e.err_cause["A.10"] = `OMR_CQS_RETRY_EXC_ERR;
        for (int i = 0; i < 3; i++) begin
            w          = e.make_write(victim, 700 + 300 * i, 2, 1'b0);
            w.signaled = (i != 1);
            e.post_write(victim, w, m);
            vmsg.push_back(m);
        end
        fork
            random_traffic(qps, plusarg_int("msgs", 60), 32768, 8, 16, 30);
            begin
                t = 0;
                while (!vmsg[0].send_cqe_seen && t < 4000000) begin
                    e.wait_cycles(16);
                    t += 16;
                end
                if (vmsg[0].send_cqe_seen) begin
                    e.sb.close_qp("A.10");
                    omr_log::info("RETX", $sformatf(
                                  "victim's error CQE after %0d cycles; one more WQE posted", t));
                    e.wait_cycles(200);
                    w = e.make_write(victim, 64, 1, 1'b0);
                    e.post_write(victim, w, m);
                    vmsg.push_back(m);
                end
            end
        join
        e.wait_done();
    endtask

    virtual function void final_check();
        int unsigned n_first;
        super.final_check();
        n_first = 0;
        if (e.sb.resends.exists("A.10"))
            foreach (e.sb.resends["A.10"][i])
            if (e.sb.resends["A.10"][i].psn == vmsg[0].first_psn) n_first++;
        if (n_first != victim.retry_limit)
            omr_log::error("RETX_LIMIT", $sformatf(
                           "victim QP A.10 resent its first PSN 0x%06h %0d times, retry limit %0d",
                           vmsg[0].first_psn,
                           n_first,
                           victim.retry_limit
                           ));
        else
            omr_log::info("RETX", $sformatf(
                          "victim resent its first PSN %0d times (retry limit)", n_first));
        if (e.link.n_unplugged == 0)
            omr_log::error("RETX_UNPLUG", "the unplugged peer never saw a frame to drop");
    endfunction
endclass
