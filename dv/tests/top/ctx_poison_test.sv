// ctx_poison: context write-backs that fail on more QPs than the poisoned-QP table holds,
// against the Context cache document ("Errors": no stale context is ever used or written back;
// a write-back that failed every attempt poisons the QP and reports it) and the Completion unit
// document (such a QP's context is lost, event code 5, and nothing more is done for it).
// Ten QPs of instance A to B (+qps). Each QP's line is written back once after its creation
// (evicted by QP-command reads of other QPNs of its context-cache set), so DRAM holds the
// created line; each QP then runs 3 Writes, all acknowledged (its cached line moves on). From
// then on every write to the ten context lines is answered SLVERR (DECERR on every other QP)
// and the lines are evicted again. Then one more Write is posted and rung on each QP. None may
// be served from DRAM: A sends no frame and writes no CQE of these QPs, and its event queue
// holds a context lost event {5, cause, QPN} of each.
class ctx_poison_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int unsigned SETS = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 128;
    localparam int unsigned WAYS = (CONFIG == `OMR_CFG_BOOT_25G) ? 2 : 4;
    localparam int unsigned QPN0 = 8;
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("ctx_poison", vifs, 4000000);
    endfunction

    // Evict the context line of QP qpn: QP-command reads of other QPNs of its set, none of them
    // a QP of the test (QPNs above those of the test).
    task evict(int unsigned qpn, int unsigned nq);
        int unsigned k;
        int unsigned n;
        bit [`OMR_CTX_W-1:0] line;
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
        omr_fw_cq        cq;
        omr_fw_cq        cq_a;
        omr_fw_qp        qs[$];
        omr_ref_msg      ms[$];
        int unsigned     nq;
        int unsigned     t;
        int unsigned     n_open;
        bit       [15:0] free0[$];
        longint unsigned frames0;
        bit       [31:0] ev[$];
        bit       [31:0] st;
        nq = plusarg_int("qps", 10);
        e.bring_up();
        e.create_cq("A", 0, 10, cq_a);
        e.create_cq("B", 1, 10, cq);
        make_pairs(nq, QPN0, 30, 0, 1, qs, 1'b0, `OMR_MTU_1024);
        // DRAM holds each created line
        foreach (qs[i]) evict(qs[i].qpn, nq);
        foreach (qs[i]) begin
            for (int k = 0; k < 3; k++) begin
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
        if (n_open != 0) begin
            omr_log::error("POISON_SETUP", $sformatf("%0d of %0d Writes before the errors not complete",
                                                     n_open, ms.size()));
            return;
        end
        e.settle();
        // every write-back of the ten lines fails from now on
        foreach (qs[i]) begin
            longint unsigned lo;
            lo = e.fw_a.ctx_base + 128 * longint'(qs[i].qpn);
            e.mem_a.add_error_range(lo, lo + 127, (i % 2) ? `OMR_AXI_RESP_DECERR :
                                    `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        end
        foreach (qs[i]) evict(qs[i].qpn, nq);
        e.wait_cycles(4000);
        if (e.mem_a.n_wr_err == 0)
            omr_log::error("RULE_EFFECT", "no context write-back met the error ranges");
        // the test judges what follows itself: frames and CQEs of these QPs are not expected
        e.sb.ignore["A"] = 1'b1;
        e.sb.ignore["B"] = 1'b1;
        frames0 = e.sb.n_frames;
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
                           "%0d frames on the link after one Write was rung on each of %0d QPs whose context write-backs all failed: a QP was served from its stale DRAM copy",
                           e.sb.n_frames - frames0, nq));
        foreach (qs[i]) begin
            if (qs[i].sq_free != free0[i]) begin
                string what;
                what = "";
                // the CQE, from A's CQ 0 ring (the WQE posted last has index free0[i])
                for (int unsigned sl = 0; sl < cq_a.size(); sl++) begin
                    omr_cqe c;
                    c = new();
                    c.unpack(e.acc_a.read_le(cq_a.slot_addr(16'(sl)), 32));
                    if (c.qpn == 24'(qs[i].qpn) && c.wqe_idx >= free0[i]) what = c.convert2string();
                end
                omr_log::error("POISON_STALE", $sformatf(
                               "QP %0d, whose context write-backs all failed (its context lost: nothing more may be done for it), wrote a CQE (SQ freed to %0d from %0d): %s",
                               qs[i].qpn, qs[i].sq_free, free0[i], what));
            end
        end
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            bit [31:0] d;
            e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
            ev.push_back(d);
            omr_log::info("TEST", $sformatf("event queue entry 0x%08h", d));
            e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
        end
        foreach (qs[i]) begin
            bit found;
            found = 1'b0;
            foreach (ev[j])
            if (ev[j][31:24] == `OMR_AEQ_QP_CTX_LOST && ev[j][15:0] == 16'(qs[i].qpn)) found = 1'b1;
            if (!found)
                omr_log::error("POISON_EVENT", $sformatf(
                               "QP %0d: no context lost event (code 5) after its context write-backs all failed",
                               qs[i].qpn));
        end
    endtask
endclass
