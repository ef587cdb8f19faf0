// read_fence_sr: a selective-repeat replay must not lift the Read fence (Transport, "RDMA Read,
// requester", Read fence: at most one Read per QP is outstanding, and the Read is always the
// newest outstanding WQE; only a Go-Back-N replay, which sends the Read again, may pass it).
// One pair A.8 to B.24, selective repeat, MTU 256; one doorbell for: a two-packet Write whose
// first packet the link loses once, a Read of three responses, a one-packet Write and a Read of
// two responses. Expected: the first Write is repaired by a one-packet replay; the one-packet
// Write and the second READ_REQ leave A only after the first Read is released, so B has sent
// all of the first Read's responses before either is seen on A's TX. Every message then
// completes (scoreboard against the model).
class read_fence_sr_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_fence_sr", vifs, 1000000);
        frame_sequence = 1'b0;
        e.enable_read();
        e.enable_recv();
        e.enable_retx();
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        omr_ref_msg  ms     [4];
        int unsigned t;
        int unsigned resp_at[2];
        bit          seen   [2];
        int unsigned n_err;
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        q              = e.new_pair(8, 24, `OMR_MTU_256, 1'b1);
        q.scq          = 0;
        q.rcq          = 0;
        q.peer.scq     = 1;
        q.peer.rcq     = 1;
        q.timeout      = 5'd12;
        q.peer.timeout = 5'd12;
        e.create_pair(q);
        w          = e.make_write(q, 2 * 256, 1, 1'b0);
        w.signaled = 1'b1;
        e.post_write(q, w, ms[0], 1'b0);
        w          = e.make_read(q, 3 * 256, 1);
        w.signaled = 1'b1;
        e.post_read(q, w, ms[1], 1'b0);
        w          = e.make_write(q, 100, 1, 1'b0);
        w.signaled = 1'b1;
        e.post_write(q, w, ms[2], 1'b0);
        w          = e.make_read(q, 2 * 256, 1);
        w.signaled = 1'b1;
        e.post_read(q, w, ms[3], 1'b0);
        e.link.add_rule(OMR_LINK_A2B, q.peer.qpn, ms[0].first_psn, OMR_LINK_DROP);
        e.ring(q);
        // the first sight on A's TX of the one-packet Write and of the second READ_REQ, and how
        // many of the first Read's responses B had sent by then
        seen = '{1'b0, 1'b0};
        t    = 0;
        while (!(seen[0] && seen[1]) && t < 100000) begin
            @(posedge vifs.core_a.clk);
            t++;
            for (int i = 0; i < 2; i++) begin
                if (!seen[i] && ms[2+i].pkts_seen != 0) begin
                    seen[i]    = 1'b1;
                    resp_at[i] = ms[1].resp_seen;
                end
            end
        end
        n_err = omr_log::n_errors;
        foreach (seen[i]) begin
            string what;
            what = "the second READ_REQ";
            if (i == 0) what = "the one-packet Write";
            if (!seen[i])
                omr_log::error("READ_FENCE_NOT_SENT", $sformatf(
                               "%s never sent within %0d cycles", what, t));
            else if (resp_at[i] != ms[1].resp_pkts.size())
                omr_log::error("READ_FENCE_SR", $sformatf(
                               {
                                   "%s (PSN 0x%06h) left A while the first Read (PSNs ",
                                   "0x%06h..0x%06h) was outstanding, %0d of its %0d responses sent ",
                                   "by B: the selective-repeat replay of the first Write lifted the ",
                                   "Read fence"
                               },
                               what,
                               ms[2+i].first_psn,
                               ms[1].first_psn,
                               ms[1].last_psn,
                               resp_at[i],
                               ms[1].resp_pkts.size()
                               ));
        end
        if (e.sb.n_resent_total == 0)
            omr_log::error("READ_FENCE_NOT_REACHED", "no packet was resent: the loss was not met");
        if (omr_log::n_errors != n_err) begin
            // the QP's later responses and CQEs no longer follow the model: end here
            final_check();
            finish();
            return;
        end
        e.wait_done();
    endtask
endclass
