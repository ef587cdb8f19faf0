// ctx_poison: context lines that fail on ten or eleven QPs, none of them rewritten, against the
// Context cache document ("Errors": no stale or undefined context is ever used or written back;
// a poisoned QP is never filled from DRAM until firmware rewrites its line) and the Completion
// unit document (such a QP's context is lost, event code 5, and nothing more is done for it).
// +case=wb (default): failed write-backs. Ten QPs of instance A to B (+qps). Each QP's line is
// written back once after its creation (evicted by QP-command reads of other QPNs of its
// context-cache set), so DRAM holds the created line; each QP then runs 3 Writes, all
// acknowledged (its cached line moves on). From then on every write to the ten context lines is
// answered SLVERR (DECERR on every other QP) and the lines are evicted again. Then one more
// Write is posted and rung on each QP. None may be served from DRAM: A sends no frame and
// writes no CQE of these QPs, and its event queue holds a context lost event {5, cause, QPN} of
// each.
// +case=fill: failed fills. Eleven QPs (+qps) run one Write each, all acknowledged, and their
// lines are evicted (DRAM holds the current lines). Then every read of the eleven lines is
// answered SLVERR (DECERR on every other QP), and a QP-command read of each QP in turn fills its
// line: each fill fails (the read returns the error line) and the QP is reported lost. The
// error lines are evicted, DRAM answers every read normally again, and one more Write is
// posted and rung on each QP.
// None may be served from DRAM: A sends no frame and writes no CQE of these QPs, a QP-command
// read of each still returns the error line, and the event queue held a context lost event of
// each. Then firmware creates the first QP's pair again (a whole-line write): it runs a Write
// to its success CQE (+rewrite=0 leaves this out).
class ctx_poison_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int unsigned SETS = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 128;
    localparam int unsigned WAYS = (CONFIG == `OMR_CFG_BOOT_25G) ? 2 : 4;
    localparam int unsigned QPN0 = 8;
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;
    // +case=fill: DRAM reads of each test QP's context line once DRAM answers again
    protected int unsigned n_rd[int unsigned];
    protected mailbox #(omr_axi_burst) rd_mbx;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("ctx_poison", vifs, 4000000);
    endfunction

    // Evict the context line of QP qpn: QP-command reads of other QPNs of its set, none of them
    // a QP of the test (QPNs above those of the test).
    task evict(int unsigned qpn, int unsigned nq);
        int unsigned                  k;
        int unsigned                  n;
        bit          [`OMR_CTX_W-1:0] line;
        n = 0;
        k = 1;
        while (n < WAYS + 1) begin
            int unsigned x;
            x = (qpn % SETS) + k * SETS;
            k++;
            if (x < QPN0 + nq) continue;
            e.fw_a.read_ctx(x, line);
            n++;
        end
    endtask

    virtual task body();
        string tcase;
        tcase = "wb";
        void'($value$plusargs("case=%s", tcase));
        if (tcase == "fill") body_fill();
        else if (tcase == "wb") body_wb();
        else omr_log::error("POISON_CASE", {"unknown +case=", tcase, " (wb or fill)"});
    endtask

    // Pop every entry of A's on-chip event queue into ev
    task drain_events(ref bit [31:0] ev[$]);
        bit [31:0] st;
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            bit [31:0] d;
            e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
            ev.push_back(d);
            omr_log::info("TEST", $sformatf("event queue entry 0x%08h", d));
            e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
        end
    endtask

    // Run one Write on each QP of qs and wait until all are acknowledged (error ID POISON_SETUP)
    task run_writes(omr_fw_qp qs[$], int unsigned per_qp, output bit ok);
        omr_ref_msg  ms     [$];
        int unsigned t;
        int unsigned n_open;
        foreach (qs[i]) begin
            for (int k = 0; k < per_qp; k++) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(qs[i], rng.range(1, 2048), 1, 1'b0);
                w.signaled = 1'b1;
                e.post_write(qs[i], w, m, 1'b0);
                ms.push_back(m);
            end
            e.ring(qs[i]);
        end
        t = 0;
        do begin
            e.wait_cycles(64);
            t += 64;
            n_open = 0;
            foreach (ms[i]) if (!ms[i].complete()) n_open++;
        end while (n_open != 0 && t < 40000);
        ok = n_open == 0;
        if (!ok)
            omr_log::error("POISON_SETUP", $sformatf(
                           "%0d of %0d Writes before the errors not complete", n_open, ms.size()));
    endtask

    // DRAM reads of each line of n_rd's QPs, from the reads subscribed to rd_mbx
    protected task count_ctx_reads();
        forever begin
            omr_axi_burst b;
            rd_mbx.get(b);
            foreach (n_rd[q]) begin
                longint unsigned lo;
                lo = e.fw_a.ctx_base + 128 * longint'(q);
                if (b.addr <= lo + 127 && b.addr + 64'((b.len + 1) << b.size) > lo)
                    n_rd[q] = n_rd[q] + 1;
            end
        end
    endtask

    // Failed fills on nq QPs (+case=fill)
    task body_fill();
        omr_fw_cq                         cq;
        omr_fw_cq                         cq_a;
        omr_fw_qp                         qs   [$];
        int unsigned                      nq;
        bit                               ok;
        bit                               lost [int unsigned];
        bit              [          31:0] ev   [$];
        bit              [`OMR_CTX_W-1:0] line;
        longint unsigned                  rd0;
        nq = plusarg_int("qps", 11);
        e.bring_up();
        e.create_cq("A", 0, 10, cq_a);
        e.create_cq("B", 1, 10, cq);
        make_pairs(nq, QPN0, 30, 0, 1, qs, 1'b0, `OMR_MTU_1024);
        run_writes(qs, 1, ok);
        if (!ok) return;
        e.settle();
        // DRAM holds each QP's current line
        foreach (qs[i]) evict(qs[i].qpn, nq);
        e.settle();
        foreach (qs[i]) begin
            longint unsigned lo;
            lo = e.fw_a.ctx_base + 128 * longint'(qs[i].qpn);
            e.mem_a.add_error_range(
                lo, lo + 127, (i % 2) ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
        end
        // one failed fill per QP, in QPN order
        rd0 = e.mem_a.n_rd_err;
        foreach (qs[i]) begin
            e.fw_a.read_ctx(qs[i].qpn, line);
            if (line[2:0] != `OMR_QPS_ERROR)
                omr_log::error("POISON_SETUP", $sformatf(
                               {
                                   "QP %0d: the QP-command read of a line whose DRAM reads fail ",
                                   "returned state %0d, not the error line"
                               },
                               qs[i].qpn,
                               line[2:0]
                               ));
        end
        if (e.mem_a.n_rd_err < rd0 + nq)
            omr_log::error("RULE_EFFECT", $sformatf(
                           "%0d context reads met the error ranges, at least %0d expected",
                           e.mem_a.n_rd_err - rd0,
                           nq
                           ));
        drain_events(ev);
        // the error lines leave the cache; DRAM answers every read normally again
        foreach (qs[i]) evict(qs[i].qpn, nq);
        e.settle();
        e.mem_a.clear_error_ranges();
        drain_events(ev);
        // DRAM reads of the lines from now on (reported with a failure)
        foreach (qs[i]) n_rd[qs[i].qpn] = 0;
        rd_mbx = new();
        e.mem_a.subscribe_reads(rd_mbx);
        fork
            count_ctx_reads();
        join_none
        ring_and_check(qs, cq_a, "whose context fill failed");
        foreach (qs[i]) begin
            e.fw_a.read_ctx(qs[i].qpn, line);
            if (line[2:0] != `OMR_QPS_ERROR)
                omr_log::error("POISON_FILLED", $sformatf(
                               {
                                   "QP %0d, whose context fill failed (reported lost), was filled ",
                                   "from DRAM once DRAM answered again: a QP-command read ",
                                   "returned state %0d, not the error line (%0d DRAM reads of its ",
                                   "line since)"
                               },
                               qs[i].qpn,
                               line[2:0],
                               n_rd[qs[i].qpn]
                               ));
        end
        foreach (ev[j]) if (ev[j][31:24] == `OMR_AEQ_QP_CTX_LOST) lost[int'(ev[j][15:0])] = 1'b1;
        foreach (qs[i])
            if (!lost.exists(qs[i].qpn))
                omr_log::error("POISON_EVENT", $sformatf(
                               {
                                   "QP %0d: no context lost event (code 5) after its context fill ",
                                   "failed"
                               },
                               qs[i].qpn
                               ));
        if (plusarg_int("rewrite", 1) != 0) rewrite_runs(qs[0], cq_a);
    endtask

    // Firmware creates the pair of q again (whole-line write of A's line): q runs a Write to its
    // success CQE (read from A's CQ ring; the scoreboard ignores both instances here)
    task rewrite_runs(omr_fw_qp q, omr_fw_cq cq_a);
        omr_fw_wqe              w;
        longint unsigned        frames0;
        bit              [15:0] pi;
        bit                     found;
        // a pair created again starts from new PSNs: the frame check's PSN sequence rule does not
        // hold across it
        frame_sequence  = 1'b0;
        q.init_psn      = 24'(rng.next32());
        q.peer.init_psn = 24'(rng.next32());
        e.create_pair(q);
        frames0    = e.sb.n_frames;
        w          = e.make_write(q, 512, 1, 1'b0);
        w.signaled = 1'b1;
        w.raddr    = e.fw_b.alloc_buffer(512, 0, 64);
        e.sb.add_region("B", w.raddr, 512, "other");
        pi = q.sq_pi;
        e.fw_a.post_send(q, w);
        e.fw_a.ring_sq(q);
        e.wait_cycles(6000);
        found = 1'b0;
        for (int unsigned sl = 0; sl < cq_a.size(); sl++) begin
            omr_cqe c;
            c = new();
            c.unpack(e.acc_a.read_le(cq_a.slot_addr(16'(sl)), 32));
            if (c.qpn == 24'(q.qpn) && c.wqe_idx == pi && c.status == 8'd0 && c.wr_id == w.wr_id)
                found = 1'b1;
        end
        if (e.sb.n_frames == frames0 || !found)
            omr_log::error("POISON_REWRITE", $sformatf(
                           {
                               "QP %0d, created again by firmware after its context was lost: %0d ",
                               "frames and %s success CQE for its Write within 6,000 cycles"
                           },
                           q.qpn,
                           e.sb.n_frames - frames0,
                           found ? "a" : "no"
                           ));
        else
            omr_log::info("TEST", $sformatf(
                          "QP %0d created again: its Write sent and completed", q.qpn));
    endtask

    // One more Write posted and rung on each QP of qs, whose contexts are lost (the Completion unit
    // document: nothing more is done for such a QP): A sends no frame and writes no CQE of them
    // within 6,000 cycles. how: what failed, for the messages.
    task ring_and_check(omr_fw_qp qs[$], omr_fw_cq cq_a, string how);
        bit              [15:0] free0   [$];
        longint unsigned        frames0;
        // the test judges what follows itself: frames and CQEs of these QPs are not expected
        e.sb.ignore["A"] = 1'b1;
        e.sb.ignore["B"] = 1'b1;
        frames0          = e.sb.n_frames;
        foreach (qs[i]) begin
            omr_fw_wqe w;
            w          = e.make_write(qs[i], 512, 1, 1'b0);
            w.signaled = 1'b1;
            w.raddr    = e.fw_b.alloc_buffer(512, 0, 64);
            e.sb.add_region("B", w.raddr, 512, "other");
            free0.push_back(qs[i].sq_free);
            e.fw_a.post_send(qs[i], w);
            e.fw_a.ring_sq(qs[i]);
        end
        e.wait_cycles(6000);
        if (e.sb.n_frames != frames0)
            omr_log::error("POISON_STALE", $sformatf(
                           {
                               "%0d frames on the link after one Write was rung on each of %0d ",
                               "QPs %s: a QP was served from DRAM after its context was lost"
                           },
                           e.sb.n_frames - frames0,
                           qs.size(),
                           how
                           ));
        foreach (qs[i]) check_no_cqe(qs[i], cq_a, free0[i], how);
    endtask

    // No CQE of q since its SQ stood at free0 (the Completion unit document: a QP whose context
    // is lost gets no CQE)
    task check_no_cqe(omr_fw_qp q, omr_fw_cq cq_a, bit [15:0] free0, string how);
        if (q.sq_free != free0) begin
            string what;
            what = "";
            // the CQE, from A's CQ 0 ring (the WQE posted last has index free0)
            for (int unsigned sl = 0; sl < cq_a.size(); sl++) begin
                omr_cqe c;
                c = new();
                c.unpack(e.acc_a.read_le(cq_a.slot_addr(16'(sl)), 32));
                if (c.qpn == 24'(q.qpn) && c.wqe_idx >= free0) what = c.convert2string();
            end
            omr_log::error("POISON_STALE", $sformatf(
                           {
                               "QP %0d, %s (its context lost: nothing more may be done for it), ",
                               "wrote a CQE (SQ freed to %0d from %0d): %s"
                           },
                           q.qpn,
                           how,
                           q.sq_free,
                           free0,
                           what
                           ));
        end
    endtask

    // Failed write-backs on nq QPs (+case=wb)
    task body_wb();
        omr_fw_cq               cq;
        omr_fw_cq               cq_a;
        omr_fw_qp               qs      [$];
        int unsigned            nq;
        bit                     ok;
        bit              [15:0] free0   [$];
        longint unsigned        frames0;
        bit              [31:0] ev      [$];
        nq = plusarg_int("qps", 10);
        e.bring_up();
        e.create_cq("A", 0, 10, cq_a);
        e.create_cq("B", 1, 10, cq);
        make_pairs(nq, QPN0, 30, 0, 1, qs, 1'b0, `OMR_MTU_1024);
        // DRAM holds each created line
        foreach (qs[i]) evict(qs[i].qpn, nq);
        run_writes(qs, 3, ok);
        if (!ok) return;
        e.settle();
        // every write-back of the ten lines fails from now on
        foreach (qs[i]) begin
            longint unsigned lo;
            lo = e.fw_a.ctx_base + 128 * longint'(qs[i].qpn);
            e.mem_a.add_error_range(
                lo, lo + 127, (i % 2) ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        end
        foreach (qs[i]) evict(qs[i].qpn, nq);
        e.wait_cycles(4000);
        if (e.mem_a.n_wr_err == 0)
            omr_log::error("RULE_EFFECT", "no context write-back met the error ranges");
        ring_and_check(qs, cq_a, "whose context write-backs all failed");
        drain_events(ev);
        foreach (qs[i]) begin
            bit found;
            found = 1'b0;
            foreach (ev[j])
            if (ev[j][31:24] == `OMR_AEQ_QP_CTX_LOST && ev[j][15:0] == 16'(qs[i].qpn)) found = 1'b1;
            if (!found)
                omr_log::error("POISON_EVENT", $sformatf(
                               {
                                   "QP %0d: no context lost event (code 5) after its context ",
                                   "write-backs all failed"
                               },
                               qs[i].qpn
                               ));
        end
    endtask
endclass
