// axi_err: an AXI error response (+resp=slverr or decerr) to one DMA client (+client=desc, ctx,
// gather, scatter or cmpl) of one victim QP, chosen by address range in the memory model: the
// victim's send-queue ring (descriptor reads), its context line (context fills and write-backs;
// the other QPs then share the victim's context-cache set, and the victim's doorbell is rung
// after their traffic has run, so that its line is evicted and filled again),
// its source buffers (gather), its destination buffers in the peer (scatter writes), or its own
// send CQ ring (CQE writes). Other QPs run random Writes at the same time. Expected, from the
// requirements ("Errors") and the Data structures document (CQE status codes): the victim's WQEs
// all complete with error CQEs, none with success (a success CQE after a failed DMA is silent
// corruption), the first with the cause (8, local DMA error, for the victim's own clients; an
// error status for the peer's scatter error); for a CQE write error, CQ_ERR.write_err and the
// asynchronous event (code 3, the CQN) instead; every other QP completes byte-exact with its
// CQEs. The test fails unless the memory answered at least one error in the victim's range.
// When the flush cannot read what it completes (Completion unit, "Flush outcomes"): for desc, the
// victim's send-queue ring unreadable, exactly one error CQE covers both WQEs (status 8, flags
// bit 2, opcode 0xFF, wr_id 0, byte_len 0, the QPN, wqe_idx = the SQ producer index) and the
// event queue holds one QP error event {4, 8, QPN}; for ctx, the victim's context line
// unreadable, no CQE of its WQEs and at least one QP context lost event {5, 8, QPN}, every event
// of the QP cause 8, and no code 4 event after a first code 5 event.
// The victim's CQs are watched by the test (the scoreboard leaves their CQEs to it) and its
// messages are marked as possibly lost (their frames matched by PSN), so their destination bytes
// must be unwritten or right. The other QPs must finish within +done_timeout cycles (400,000),
// and a post of theirs must find ring space within 32,000 cycles.
class axi_err_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("axi_err", vifs, 3000000);
    endfunction

    // Read and pop every entry of the on-chip event queue (AEQ_DATA, AEQ_STATUS, AEQ_CTRL.pop).
    task drain_events(ref bit [31:0] ev[$]);
        bit [31:0] st;
        bit [31:0] d;
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
            ev.push_back(d);
            omr_log::info("TEST", $sformatf("event queue entry 0x%08h", d));
            e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
        end
    endtask

    // Send-queue ring unreadable: one CQE completes every WQE of the victim (flags bit 2).
    task check_desc(omr_fw_qp v, int unsigned n_wqe, bit [7:0] cause);
        bit          [31:0] ev      [$];
        int unsigned        n_qp_ev;
        if (e.sb.watched.size() != 1)
            omr_log::error("AXI_ERR_DESC", $sformatf(
                           "the victim's %0d WQEs got %0d CQEs; expected one CQE with flags bit 2",
                           n_wqe,
                           e.sb.watched.size()
                           ));
        foreach (e.sb.watched[i]) begin
            omr_cqe c;
            c = e.sb.watched[i];
            if (c.status != cause || c.flags != 8'(1 << `OMR_CQE_FLAG_UNREAD) ||
                c.opcode != `OMR_CQE_OP_UNREAD || c.wr_id != 64'd0 || c.byte_len != 32'd0 ||
                c.qpn != 24'(v.qpn) || c.wqe_idx != v.sq_pi || !c.reserved_zero())
                omr_log::error("AXI_ERR_DESC", $sformatf(
                               {
                                   "CQE %0d of the victim: %s; expected status %0d, flags 0x04, ",
                                   "opcode 0xFF, wr_id 0, byte_len 0, QPN %0d, wqe_idx %0d"
                               },
                               i,
                               c.convert2string(),
                               cause,
                               v.qpn,
                               v.sq_pi
                               ));
        end
        drain_events(ev);
        n_qp_ev = 0;
        foreach (ev[i]) begin
            if (ev[i][15:0] == 16'(v.qpn) && ev[i][31:24] inside {8'd4, 8'd5}) begin
                n_qp_ev++;
                if (ev[i] != {`OMR_AEQ_QP_ERR, cause, 16'(v.qpn)})
                    omr_log::error("AXI_ERR_DESC", $sformatf(
                                   "event 0x%08h for the victim; expected 0x%08h",
                                   ev[i],
                                   {
                                       `OMR_AEQ_QP_ERR, cause, 16'(v.qpn)
                                   }
                                   ));
            end else begin
                omr_log::error("AXI_ERR_DESC", $sformatf("unexpected event 0x%08h", ev[i]));
            end
        end
        if (n_qp_ev != 1)
            omr_log::error("AXI_ERR_DESC", $sformatf(
                           "%0d QP error events for the victim; expected one", n_qp_ev));
    endtask

    // Context line unreadable: no CQE of the victim, its events code 5 (after a first code 4 at
    // most), cause 8.
    task check_ctx(omr_fw_qp v, bit [7:0] cause);
        bit          [31:0] ev         [$];
        int unsigned        n_lost;
        int unsigned        n_qp_ev;
        bit                 first_lost;
        if (e.sb.watched.size() != 0)
            omr_log::error("AXI_ERR_CTX", $sformatf(
                           "%0d CQEs of the victim, whose context line cannot be read: %s",
                           e.sb.watched.size(),
                           e.sb.watched[0].convert2string()
                           ));
        drain_events(ev);
        n_lost     = 0;
        n_qp_ev    = 0;
        first_lost = 1'b0;
        foreach (ev[i]) begin
            if (ev[i][15:0] == 16'(v.qpn) && ev[i][31:24] inside {8'd4, 8'd5}) begin
                if (ev[i][23:16] != cause)
                    omr_log::error("AXI_ERR_CTX", $sformatf(
                                   "event 0x%08h for the victim: cause %0d, expected %0d",
                                   ev[i],
                                   ev[i][23:16],
                                   cause
                                   ));
                if (ev[i][31:24] == `OMR_AEQ_QP_CTX_LOST) begin
                    n_lost++;
                    if (n_qp_ev == 0) first_lost = 1'b1;
                end else if (first_lost || n_qp_ev != 0) begin
                    omr_log::error("AXI_ERR_CTX", $sformatf(
                                   "QP error event 0x%08h after the victim's first event", ev[i]));
                end
                n_qp_ev++;
            end else begin
                omr_log::error("AXI_ERR_CTX", $sformatf("unexpected event 0x%08h", ev[i]));
            end
        end
        if (n_lost == 0)
            omr_log::error("AXI_ERR_CTX", $sformatf(
                           "no QP context lost event (0x%08h) among %0d events",
                           {
                               `OMR_AEQ_QP_CTX_LOST, cause, 16'(v.qpn)
                           },
                           ev.size()
                           ));
    endtask

    virtual task body();
        omr_fw_cq              cq;
        omr_fw_cq              vcq;
        omr_fw_qp              others [$];
        omr_fw_qp              v;
        omr_ref_msg            vm     [$];
        string                 client;
        string                 resp_s;
        bit              [1:0] resp;
        longint unsigned       lo;
        longint unsigned       hi;
        int unsigned           n_err0;
        int unsigned           n_err1;
        int unsigned           t;
        bit              [7:0] cause;
        if (!$value$plusargs("client=%s", client)) client = "gather";
        if (!$value$plusargs("resp=%s", resp_s)) resp_s = "slverr";
        resp  = (resp_s == "decerr") ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR;
        cause = `OMR_CQS_LOC_DMA_ERR;
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        e.create_cq("A", 2, 6, vcq);
        if (client == "ctx") begin
            // QPs of the victim's context-cache set (QPN modulo the set count), so that their
            // traffic evicts the victim's line: its write-back and its next fill meet the error
            int unsigned sets;
            sets = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 128;
            make_pairs(5, 8 + sets, 1, 0, 1, others, 1'b1, 3, sets);
        end else begin
            make_pairs(plusarg_int("qps", 3), 16, 40, 0, 1, others, 1'b1);
        end
        v          = e.new_pair(8, 32, `OMR_MTU_1024, 1'b0);
        v.scq      = 2;
        v.rcq      = 2;
        v.peer.scq = 1;
        v.peer.rcq = 1;
        e.create_pair(v);
        e.sb.watch_cq["A.2"] = 1'b1;
        // the victim's frames may stop or skip after its error: its responder may see gaps
        e.model.resp.mark_impaired("B", 32);
        // the other QPs finish in well under this; a run that holds them fails here
        e.done_timeout         = plusarg_int("done_timeout", 400000);
        // a post that finds its ring full for 32,000 cycles fails (other QPs held)
        e.fw_a.ring_wait_limit = 2000;
        e.fw_b.ring_wait_limit = 2000;
        // the victim's messages: Writes of three packets; their buffers are known now
        for (int i = 0; i < plusarg_int("victim_msgs", 2); i++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(v, 3 * 1024, 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(v, w, m, 1'b0);
            vm.push_back(m);
        end
        // the victim's frames and ACKs are matched leniently (by PSN) and its messages may end
        // incomplete: after its error it is to send nothing more
        begin
            string vk[$];
            vk.push_back("A.8");
            e.sb.abandon(vk);
        end
        case (client)
            "desc": begin
                lo = v.sq_base;
                hi = v.sq_base + 64 * longint'(v.sq_size()) - 1;
            end
            "ctx": begin
                lo = e.fw_a.ctx_base + 128 * longint'(v.qpn);
                hi = lo + 127;
            end
            "scatter": begin
                lo = vm[0].dst_addr;
                hi = vm[0].dst_addr + 64'(vm[0].payload.size()) - 1;
            end
            "cmpl": begin
                lo = vcq.base;
                hi = vcq.base + 32 * longint'(vcq.size()) - 1;
            end
            default: begin
                lo = vm[0].wqe.sge_addr[0];
                hi = lo + 64'(vm[0].wqe.sge_len[0]) - 1;
            end
        endcase
        if (client == "scatter") begin
            e.mem_b.add_error_range(lo, hi, resp);
            n_err0 = e.mem_b.n_wr_err + e.mem_b.n_rd_err;
        end else begin
            e.mem_a.add_error_range(lo, hi, resp);
            n_err0 = e.mem_a.n_wr_err + e.mem_a.n_rd_err;
        end
        omr_log::info(
            "TEST", $sformatf(
            "%s errors on the %s client for QP %0d: 0x%0h..0x%0h", resp_s, client, v.qpn, lo, hi));
        fork
            random_traffic(others, plusarg_int("msgs", 30), 16384, 4, 16, 30);
            begin
                // the context client: ring once the others' traffic has run for a while
                if (client == "ctx") while (e.sb.n_req_frames < 40) e.wait_cycles(64);
                e.ring(v);
            end
        join
        e.wait_done();
        n_err1 = (client == "scatter") ? e.mem_b.n_wr_err + e.mem_b.n_rd_err :
                                         e.mem_a.n_wr_err + e.mem_a.n_rd_err;
        if (n_err1 == n_err0)
            omr_log::error("RULE_EFFECT", $sformatf(
                           "no access of the %s client reached the error range", client));
        if (client == "cmpl") begin
            bit [31:0] d;
            e.fw_a.rd(omr_fw_agent::REG_CQ_ERR, d);
            if (!d[2] || d[31:16] != 16'd2)
                omr_log::error(
                    "AXI_ERR", $sformatf(
                    "CQ_ERR 0x%08h: expected write_err with CQN 2 after a CQE write error", d));
            e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
            if (d[31:24] != 8'd3 || d[23:0] != 24'd2)
                omr_log::error("AXI_ERR", $sformatf(
                               "AEQ_DATA 0x%08h: expected code 3 (CQE write error) for CQN 2", d));
        end
        if (client == "desc" || client == "ctx") begin
            // wait for the flush's CQE (desc) or give the flush the same time to write none (ctx)
            t = 0;
            while ((client == "ctx" || e.sb.watched.size() == 0) && t < 20000) begin
                e.wait_cycles(64);
                t += 64;
            end
            e.wait_cycles(2000);
            if (client == "desc") check_desc(v, vm.size(), cause);
            else check_ctx(v, cause);
            return;
        end
        // every WQE of the victim completes with an error CQE, none with success
        t = 0;
        while (e.sb.watched.size() < vm.size() && client != "cmpl" && t < 20000) begin
            e.wait_cycles(64);
            t += 64;
        end
        foreach (e.sb.watched[i]) begin
            omr_cqe c;
            c = e.sb.watched[i];
            if (c.status == `OMR_CQS_SUCCESS)
                omr_log::error("AXI_ERR_SUCCESS", $sformatf(
                               "success CQE for a WQE of the victim QP after a %s %s: %s",
                               client,
                               resp_s,
                               c.convert2string()
                               ));
            else if (i == 0 && client != "scatter" && c.status != cause)
                omr_log::error("AXI_ERR", $sformatf(
                               "first error CQE of the victim has status %0d, expected %0d: %s",
                               c.status,
                               cause,
                               c.convert2string()
                               ));
        end
        if (client != "cmpl" && e.sb.watched.size() < vm.size())
            omr_log::error("AXI_ERR_NO_CQE", $sformatf(
                           "the victim QP's %0d WQEs got %0d CQEs after a %s %s (error completion not built)",
                           vm.size(),
                           e.sb.watched.size(),
                           client,
                           resp_s
                           ));
    endtask
endclass
