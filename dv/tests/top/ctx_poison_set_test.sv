// ctx_poison_set: more failed context fills in one context-cache set than the set has ways,
// against the requirements (Errors: an AXI error response moves its QP to the error state,
// other QPs keep running), the Context cache document ("Errors": a fill error poisons its own
// QP, and a poisoned QP's mark never takes the ways, write-back entries or queue room other QPs
// need, however many QPs are poisoned) and the Completion unit document ("Flush outcomes": the
// lost context is reported by the event {5, cause, QPN}; firmware need not rewrite the QP).
// +bad (6) QPs of instance A, all of one set (+set: 93 at enclosure-100g, 5 at boot-25g; the set
// is the QPN modulo the number of sets), each paired with a QP of B. Their lines are evicted
// by QP-command reads of other QPNs of the set, then every read of the +bad lines is answered
// SLVERR (DECERR on every other QP). One Write is posted and rung on each, +gap (2,000) cycles
// apart: each fill fails, the QP sends nothing, writes no CQE and raises its event {5, cause,
// QPN}, which firmware pops; firmware never rewrites these QPs. Then +writes (4) Writes are
// rung on the victim QP, another QP of the same set, and as many on the control QP, a QP of
// the next set. Every Write of the victim and the control completes (the scoreboard checks
// their packets, their success CQEs and the data at B) within a bound that is only a wait for
// progress: +hold (12,000) cycles without one more of their Writes completing fail the run
// (CTX_SET_BLOCKED), naming the QP held. The poisoned QPs send nothing to their peers (link
// frames to the peers' QPNs are dropped and counted) and write no CQE.
// QPNs: at enclosure-100g (128 sets of 4 ways, 16,384 QPs) the poisoned QPs are set + 128 * k,
// k = 40 .. 40 + bad - 1 (5213 .. 5853 for set 93), the victim set + 128 * 60 (7773), the
// control set + 1 + 128 * 60 (7774). At boot-25g (8 sets of 2 ways, 64 QPs: eight QPNs a set)
// the poisoned QPs are set + 8 * k, k = 0 .. bad - 1, the victim set + 8 * bad, the control
// the victim's QPN + 1; what is left of the set evicts.
class ctx_poison_set_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int unsigned SETS = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 128;
    localparam int unsigned WAYS = (CONFIG == `OMR_CFG_BOOT_25G) ? 2 : 4;
    localparam int unsigned NQP = (CONFIG == `OMR_CFG_BOOT_25G) ? 64 : 16384;
    // first multiple of SETS for the poisoned QPNs, and the victim's
    localparam int unsigned K_BAD = (CONFIG == `OMR_CFG_BOOT_25G) ? 0 : 40;
    localparam int unsigned K_VICTIM_ENC = 60;
    localparam int unsigned QPN_B0 = 30;  // B's QPNs: one a pair from here
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("ctx_poison_set", vifs, 400000);
    endfunction

    // Pop every entry of A's on-chip event queue into ev (firmware's handling of the events)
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

    // A pair A.qpn_a - B.qpn_b, Go-Back-N, MTU 1,024, send and receive CQ 0 on A and 1 on B
    task new_qp(int unsigned qpn_a, int unsigned qpn_b, output omr_fw_qp q);
        q          = e.new_pair(qpn_a, qpn_b, `OMR_MTU_1024, 1'b0);
        q.scq      = 0;
        q.rcq      = 0;
        q.peer.scq = 1;
        q.peer.rcq = 1;
        e.create_pair(q);
    endtask

    // n Writes of 1 to 2,048 bytes on q, each signaled, through the model and the scoreboard,
    // all posted, then one doorbell per Write (each with the SQ index after the last); the
    // doorbells in a process of their own, so that a doorbell the block holds cannot keep the
    // test from its check
    task post_checked(omr_fw_qp q, int unsigned n, ref omr_ref_msg ms[$]);
        omr_fw_qp qs[$];
        for (int unsigned i = 0; i < n; i++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(q, rng.range(1, 2048), 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(q, w, m, 1'b0);
            ms.push_back(m);
            qs.push_back(q);
        end
        fork
            begin
                foreach (qs[i]) e.ring(qs[i]);
            end
        join_none
    endtask

    function int unsigned n_open(omr_ref_msg ms[$]);
        int unsigned n;
        n = 0;
        foreach (ms[i]) if (!ms[i].complete()) n++;
        return n;
    endfunction

    virtual task body();
        int unsigned                      set;
        int unsigned                      nbad;
        int unsigned                      gap;
        int unsigned                      nwr;
        int unsigned                      hold;
        int unsigned                      qpn_victim;
        int unsigned                      qpn_ctl;
        int unsigned                      ev_qpns    [$];
        omr_fw_cq                         cq_a;
        omr_fw_cq                         cq_b;
        omr_fw_qp                         bad        [$];
        omr_fw_qp                         victim;
        omr_fw_qp                         ctl;
        bit              [          15:0] free0      [$];
        bit              [          31:0] ev         [$];
        bit                               lost       [int unsigned];
        omr_ref_msg                       mv         [$];
        omr_ref_msg                       mc         [$];
        longint unsigned                  rd0;
        int unsigned                      t;
        int unsigned                      t_last;
        int unsigned                      done_last;
        int unsigned                      nv;
        int unsigned                      nc;
        bit              [`OMR_CTX_W-1:0] line;
        set  = plusarg_int("set", (CONFIG == `OMR_CFG_BOOT_25G) ? 5 : 93) % SETS;
        nbad = plusarg_int("bad", 6);
        gap  = plusarg_int("gap", 2000);
        nwr  = plusarg_int("writes", 4);
        hold = plusarg_int("hold", 12000);
        if (CONFIG == `OMR_CFG_BOOT_25G) begin
            // the victim and one QPN to evict with must be left in the set
            if (nbad > NQP / SETS - 2) nbad = NQP / SETS - 2;
            qpn_victim = set + SETS * nbad;
        end else begin
            if (nbad > K_VICTIM_ENC - K_BAD) nbad = K_VICTIM_ENC - K_BAD;
            qpn_victim = set + SETS * K_VICTIM_ENC;
        end
        // the next set's QPN (the first QPN of the following set at the last set)
        qpn_ctl = (set == SETS - 1) ? qpn_victim - (SETS - 1) : qpn_victim + 1;
        omr_log::info("TEST", $sformatf(
                      "%0d poisoned QPs of set %0d (%0d sets of %0d ways), victim QP %0d, control QP %0d",
                      nbad,
                      set,
                      SETS,
                      WAYS,
                      qpn_victim,
                      qpn_ctl
                      ));
        e.bring_up();
        e.create_cq("A", 0, 10, cq_a);
        e.create_cq("B", 1, 10, cq_b);
        for (int unsigned i = 0; i < nbad; i++) begin
            omr_fw_qp q;
            new_qp(set + SETS * (K_BAD + i), QPN_B0 + i, q);
            bad.push_back(q);
        end
        new_qp(qpn_victim, QPN_B0 + nbad, victim);
        new_qp(qpn_ctl, QPN_B0 + nbad + 1, ctl);
        // Evict the poisoned QPs' lines (DRAM then holds them): QP-command reads of QPNs of the
        // set that are not poisoned QPs, one more than the set's ways where the set has them
        // (at boot-25g the spare QPN and then the victim: distinct misses of a two-way set
        // replace both ways, the victim's line being the most recent)
        begin
            int unsigned ev_n;
            ev_n = 0;
            for (int unsigned k = 0; k < NQP / SETS && ev_n < WAYS + 1; k++) begin
                int unsigned x;
                bit          is_bad;
                x      = set + SETS * k;
                is_bad = 1'b0;
                foreach (bad[i]) if (bad[i].qpn == x) is_bad = 1'b1;
                if (is_bad || x == qpn_victim) continue;
                ev_qpns.push_back(x);
                ev_n++;
            end
            if (ev_n < WAYS + 1) ev_qpns.push_back(qpn_victim);
        end
        foreach (ev_qpns[i]) e.fw_a.read_ctx(ev_qpns[i], line);
        e.settle();
        // every DRAM read of the poisoned QPs' lines fails from now on; writes are answered
        foreach (bad[i]) begin
            longint unsigned lo;
            lo = e.fw_a.ctx_base + 128 * longint'(bad[i].qpn);
            e.mem_a.add_error_range(
                lo, lo + 127, (i % 2) ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
            // any frame to the peer is counted (and dropped): none may come
            e.link.unplug(OMR_LINK_A2B, bad[i].peer.qpn);
        end
        // One Write on each poisoned QP, gap cycles apart, outside the scoreboard (the test
        // checks these QPs itself); firmware pops the events as they come and rewrites nothing
        rd0 = e.mem_a.n_rd_err;
        foreach (bad[i]) begin
            omr_fw_wqe w;
            w          = e.make_write(bad[i], 512, 1, 1'b0);
            w.signaled = 1'b1;
            w.raddr    = e.fw_b.alloc_buffer(512, 0, 64);
            e.sb.add_region("B", w.raddr, 512, "other");
            free0.push_back(bad[i].sq_free);
            e.fw_a.post_send(bad[i], w);
            e.fw_a.ring_sq(bad[i]);
            e.wait_cycles(gap);
            drain_events(ev);
        end
        foreach (ev[j]) if (ev[j][31:24] == `OMR_AEQ_QP_CTX_LOST) lost[int'(ev[j][15:0])] = 1'b1;
        foreach (bad[i])
            if (!lost.exists(bad[i].qpn))
                omr_log::error("RULE_EFFECT", $sformatf(
                               {
                                   "QP %0d: no context lost event (code 5) within %0d cycles of ",
                                   "its doorbell, its context line's DRAM reads answered with an ",
                                   "error (%0d reads met the error ranges)"
                               },
                               bad[i].qpn,
                               gap,
                               e.mem_a.n_rd_err - rd0
                               ));
        // The victim's and the control's Writes, the victim's first
        post_checked(victim, nwr, mv);
        post_checked(ctl, nwr, mc);
        // wait while Writes keep completing: hold cycles with no one more complete end it
        t         = 0;
        t_last    = 0;
        done_last = 0;
        nv        = n_open(mv);
        nc        = n_open(mc);
        while (nv + nc != 0 && t - t_last < hold) begin
            e.wait_cycles(64);
            t += 64;
            nv = n_open(mv);
            nc = n_open(mc);
            if (2 * nwr - nv - nc != done_last) begin
                done_last = 2 * nwr - nv - nc;
                t_last    = t;
            end
        end
        if (nv + nc != 0) begin
            string keys[$];
            omr_log::error("CTX_SET_BLOCKED", $sformatf(
                           {
                               "QP %0d (set %0d, the set of the %0d poisoned QPs): %0d of %0d ",
                               "Writes complete; QP %0d (set %0d): %0d of %0d; nothing more ",
                               "completed in the last %0d of %0d cycles after their doorbells: ",
                               "a QP without an error is held by the poisoned QPs of its set"
                           },
                           victim.qpn,
                           set,
                           nbad,
                           nwr - nv,
                           nwr,
                           ctl.qpn,
                           ctl.qpn % SETS,
                           nwr - nc,
                           nwr,
                           t - t_last,
                           t
                           ));
            // the failure is reported: the held Writes may end incomplete
            keys.push_back(omr_ref_model::key("A", victim.qpn));
            keys.push_back(omr_ref_model::key("A", ctl.qpn));
            e.sb.abandon(keys);
        end else begin
            omr_log::info("TEST", $sformatf(
                          "QP %0d and QP %0d: all %0d Writes complete within %0d cycles",
                          victim.qpn,
                          ctl.qpn,
                          2 * nwr,
                          t
                          ));
        end
        e.settle();
        // The poisoned QPs sent nothing and wrote no CQE
        if (e.link.n_unplugged != 0)
            omr_log::error("POISON_STALE", $sformatf(
                           {
                               "%0d frames from the %0d QPs whose context fills failed to their ",
                               "peers: a QP was served after its context was lost"
                           },
                           e.link.n_unplugged,
                           nbad
                           ));
        foreach (bad[i])
            if (bad[i].sq_free != free0[i])
                omr_log::error("POISON_STALE", $sformatf(
                               {
                                   "QP %0d, whose context fill failed (its context lost: nothing ",
                                   "more may be done for it), wrote a CQE (SQ freed to %0d from %0d)"
                               },
                               bad[i].qpn,
                               bad[i].sq_free,
                               free0[i]
                               ));
        drain_events(ev);
    endtask
endclass
