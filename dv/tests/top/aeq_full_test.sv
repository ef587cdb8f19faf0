// aeq_full: asynchronous events of instance A when their destination is full or busy, against
// the Completion unit document ("Asynchronous error event queue": an event that finds the
// on-chip queue full is lost and sets AEQ_STATUS.lost; with the ring enabled no event is lost
// while the ring has room), the Registers document (AEQ_STATUS, AEQ_CFG, AEQ_PI) and the
// requirements (Errors: the QP moves to the error state and its WQEs are flushed, other QPs keep
// running; an event is never lost while its destination has room).
// Events {2, CQN} come from signaled Writes of a QP whose send CQ (6) is never created.
// +case=qperr (default): the on-chip queue (AEQ_CFG.enable 0) is filled with 16 such events,
// firmware does not pop. Three QPs run three Writes each and a fourth QP 8 Writes, all rung
// together, twice: first with no error (the baseline), then with the first Write of each of the
// three QPs having a source SGE whose read is answered SLVERR. Every failed QP must be flushed
// (status 8, then 3; the scoreboard checks each CQE) within +done_cycles (15,000) of the
// doorbells. Other QPs keep running: the fourth QP, held neither by the failed QPs' errors nor
// by the full queue, completes its Writes within the baseline's time plus what the errors may
// add (err_margin). AEQ_STATUS.lost must then be 1.
// +case=ctx: the same full queue; +bad QPs (40 at boot-25g, 24 at enclosure-100g) whose context
// lines were evicted get DECERR or SLVERR on their context-line reads, rung in one burst with
// Writes of +pairs loop pairs (20): the pairs' Writes must complete within +done_cycles, and
// AEQ_STATUS.lost must be 1.
// +case=ring: the ring in DRAM (AEQ_CFG.enable 1, 64 entries, AEQ_CI 0), A's memory answering
// writes +wr_lat cycles (300) after their data: eight one-packet Writes in one doorbell of that
// QP, three times: all 24 events written ({2, 6}, owner bit 1, slots 0 to 23), AEQ_PI.pi 24
// with no overflow.
// +case=ring_werr: the same ring and slow writes; +werr (6) one-packet Writes in one doorbell
// of a QP whose send CQ (2) has every CQE write answered SLVERR, rung after (or with
// +werr_first before) the same 24 CQ events (+ev_db 3 doorbells of 8 or 1 of 24), which keep
// the staging queue busy; +aw_ready: the percentage of cycles A's memory accepts write
// addresses and data (100). Each error answer is one event {3, 2} (Completion unit document,
// "CQE write-out and ordering"). Every event must reach the ring: slots 0 to n-1 each hold
// {2, 6} or {3, 2} with owner bit 1 and nothing else, 24 of the first and one of the second per
// error answer (each source's events are alike, so any interleaving keeps each source's order),
// no slot beyond; AEQ_PI.pi n with overflow and write_err 0; AEQ_STATUS.lost 0.
class aeq_full_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;
    localparam bit [31:0] REG_AEQ_BASE_LO = 32'h0000_0420;
    localparam bit [31:0] REG_AEQ_BASE_HI = 32'h0000_0424;
    localparam bit [31:0] REG_AEQ_CFG = 32'h0000_0428;
    localparam bit [31:0] REG_AEQ_CI = 32'h0000_042C;
    localparam bit [31:0] REG_AEQ_PI = 32'h0000_0430;
    localparam int unsigned BAD_CQ = 6;
    localparam int unsigned WERR_CQ = 2;
    localparam int unsigned DATA_BYTES = (CONFIG == `OMR_CFG_BOOT_25G) ? 16 : 64;

    omr_fw_qp qe;  // its send CQ is never created

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("aeq_full", vifs, 4000000);
    endfunction

    // n signaled one-packet Writes on qe (their CQEs are events, not CQEs), one doorbell each
    // or one for all.
    task post_event_writes(int unsigned n, bit one_doorbell);
        for (int unsigned i = 0; i < n; i++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(qe, rng.range(1, 512), 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(qe, w, m, !one_doorbell);
            m.send_cqe = null;
        end
        if (one_doorbell) e.ring(qe);
    endtask

    task wait_aeq_count(int unsigned n);
        bit          [31:0] st;
        int unsigned        t;
        t = 0;
        do begin
            e.wait_cycles(64);
            t += 64;
            e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        end while (st[5:0] < n && t < 20000);
        if (st[5:0] != n)
            omr_log::error("AEQ_SETUP", $sformatf(
                           "AEQ_STATUS 0x%08h: %0d events, expected %0d", st, st[5:0], n));
    endtask

    // Every message of ms complete within limit cycles, else an error naming what is held;
    // elapsed: the cycles waited (in steps of 64).
    task wait_msgs(omr_ref_msg ms[$], int unsigned limit, string what, output int unsigned elapsed);
        int unsigned t;
        int unsigned n;
        t = 0;
        forever begin
            n = 0;
            foreach (ms[i]) if (!ms[i].complete()) n++;
            if (n == 0 || t >= limit) break;
            e.wait_cycles(64);
            t += 64;
        end
        elapsed = t;
        if (n != 0)
            omr_log::error("AEQ_FULL_HOLDS", $sformatf(
                           "%s: %0d of %0d messages not complete after %0d cycles (bound %0d) with the on-chip event queue full (an event that finds it full must be lost, not wait): first %s",
                           what,
                           n,
                           ms.size(),
                           t,
                           limit,
                           first_open(
                               ms
                           )
                           ));
    endtask

    // What the errors may add to the fourth QP's time in +case=qperr over the baseline: they
    // take work off the link (a frame whose gather fails is dropped, the Writes behind it are
    // flushed) and add only the failed frames' gathers: on each failed QP its first Write's
    // frames (two at MTU 1,024), each a source read (one read latency) and up to 1,024 bytes
    // at the data path's width, as if the TX link waited for all of them in turn; plus two steps
    // of the test's 64-cycle polling, as both times are measured in such steps.
    function int unsigned err_margin(int unsigned n_failed);
        int unsigned frames;
        int unsigned per_frame;
        frames    = 2 * n_failed;
        per_frame = e.mem_a.rd_lat_fixed + e.mem_a.rd_lat_rand + 1024 / DATA_BYTES;
        return frames * per_frame + 2 * 64;
    endfunction

    function string first_open(omr_ref_msg ms[$]);
        foreach (ms[i]) if (!ms[i].complete()) return ms[i].convert2string();
        return "";
    endfunction

    task check_lost();
        bit [31:0] st;
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        if (!st[8])
            omr_log::error(
                "AEQ_LOST", $sformatf(
                "AEQ_STATUS 0x%08h: lost is 0 after events found the on-chip queue full", st));
        else omr_log::info("TEST", $sformatf("AEQ_STATUS 0x%08h: events lost and counted", st));
    endtask

    // One round of +case=qperr: three Writes of 2,048 bytes on each QP of v (with fail, the
    // first one's source SGE read answered SLVERR) and the Writes of lens on o, all rung
    // together; t_o: the cycles from the doorbells until o's Writes are complete (steps of 64).
    task qperr_round(omr_fw_qp v[$], omr_fw_qp o, int unsigned lens[$], bit fail,
                     int unsigned bound, output int unsigned t_o);
        omr_ref_msg  vm  [$];
        omr_ref_msg  om  [$];
        string       keys[$];
        int unsigned t_v;
        foreach (v[i]) begin
            if (fail) begin
                e.err_cause[$sformatf("A.%0d", v[i].qpn)] = `OMR_CQS_LOC_DMA_ERR;
                e.model.resp.mark_impaired("B", v[i].peer.qpn);
            end
            for (int k = 0; k < 3; k++) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(v[i], 2048, 1, 1'b0);
                w.signaled = 1'b1;
                if (fail && k == 0)
                    e.mem_a.add_error_range(w.sge_addr[0], w.sge_addr[0] + 64'(w.sge_len[0]) - 1,
                                            `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
                e.post_write(v[i], w, m, 1'b0);
                vm.push_back(m);
            end
            keys.push_back($sformatf("A.%0d", v[i].qpn));
        end
        if (fail) e.sb.abandon(keys);
        foreach (lens[k]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(o, lens[k], 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(o, w, m, 1'b0);
            om.push_back(m);
        end
        foreach (v[i]) e.ring(v[i]);
        e.ring(o);
        // both from the doorbells: a hold of either shows on its own
        fork
            wait_msgs(vm, plusarg_int("done_cycles", 15000),
                      fail ? "the failed QPs' flush" : "the baseline's three QPs", t_v);
            wait_msgs(om, bound, fail ? "the fourth QP's Writes" : "the baseline's fourth QP", t_o);
        join
    endtask

    task case_qperr();
        omr_fw_qp    v      [$];
        omr_fw_qp    o      [$];
        int unsigned lens   [$];
        int unsigned t_base;
        int unsigned t_err;
        int unsigned margin;
        // the failed QPs' frames whose gathers fail are dropped, so their PSNs skip after the
        // baseline's frames: the frame check does not check the PSN sequence here
        frame_sequence = 1'b0;
        post_event_writes(16, 1'b0);
        wait_aeq_count(16);
        make_pairs(3, 11, 35, 0, 1, v, 1'b0, `OMR_MTU_1024);
        make_pairs(1, 14, 38, 0, 1, o, 1'b0, `OMR_MTU_1024);
        for (int k = 0; k < 8; k++) lens.push_back(rng.range(1, 4096));
        // the baseline: the same traffic on the same QPs with no error (it raises no event, so
        // the full queue plays no part), then the same again with the errors
        qperr_round(v, o[0], lens, 1'b0, plusarg_int("done_cycles", 15000), t_base);
        e.wait_done();
        margin = err_margin(v.size());
        qperr_round(v, o[0], lens, 1'b1, t_base + margin, t_err);
        omr_log::info("TEST", $sformatf(
                      "the fourth QP's Writes complete %0d cycles after the doorbells with the errors, %0d without (bound: %0d plus %0d)",
                      t_err,
                      t_base,
                      t_base,
                      margin
                      ));
        check_lost();
    endtask

    task case_ctx();
        omr_fw_qp    bad     [$];
        omr_fw_qp    p       [$];
        omr_ref_msg  pm      [$];
        int unsigned nb;
        int unsigned t_pairs;
        nb = plusarg_int("bad", (CONFIG == `OMR_CFG_BOOT_25G) ? 40 : 24);
        post_event_writes(16, 1'b0);
        wait_aeq_count(16);
        // the failing QPs: created, not paired (they never send); their lines are evicted by
        // the pairs created after them
        for (int unsigned i = 0; i < nb; i++) begin
            omr_fw_qp q;
            q          = new("A", 2 + i);
            q.mtu_code = `OMR_MTU_1024;
            q.dmac     = e.fw_b.src_mac;
            q.dip      = e.fw_b.src_ip;
            q.rqpn     = 24'(60 - i);
            q.scq      = 0;
            q.rcq      = 0;
            e.fw_a.create_qp(q);
            bad.push_back(q);
        end
        make_pairs(plusarg_int("pairs", 20), 2 + nb, 1, 0, 1, p, 1'b0, `OMR_MTU_1024);
        foreach (bad[i]) begin
            longint unsigned lo;
            lo = e.fw_a.ctx_base + 128 * longint'(bad[i].qpn);
            e.mem_a.add_error_range(
                lo, lo + 127, (i % 2) ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
        end
        foreach (bad[i]) begin
            omr_fw_wqe w;
            w          = e.make_write(bad[i], 256, 1, 1'b0);
            w.signaled = 1'b1;
            w.raddr    = 64'h0000_0400_0000;
            e.fw_a.post_send(bad[i], w);
        end
        foreach (p[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(p[i], rng.range(1, 2048), 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(p[i], w, m, 1'b0);
            pm.push_back(m);
        end
        // one burst: the failing QPs' doorbells among the pairs' (a doorbell write the block
        // holds must not keep the test from its own check)
        fork
            begin
                foreach (bad[i]) begin
                    e.fw_a.ring_sq(bad[i]);
                    if (i < p.size()) e.ring(p[i]);
                end
                for (int unsigned i = bad.size(); i < p.size(); i++) e.ring(p[i]);
            end
        join_none
        wait_msgs(pm, plusarg_int("done_cycles", 15000), "the loop pairs' Writes", t_pairs);
        check_lost();
    endtask

    // The 64-entry ring in DRAM, cleared, enabled from slot 0; A's memory answering writes
    // +wr_lat cycles after their data.
    task ring_setup(output longint unsigned base);
        base = e.fw_a.ring_alloc.alloc(64 * 32, 64 * 32);
        for (int i = 0; i < 64 * 32; i++) e.acc_a.write_byte(base + 64'(i), 8'h00);
        e.sb.add_region("A", base, 64 * 32, "other");
        e.fw_a.wr(REG_AEQ_BASE_LO, base[31:0]);
        e.fw_a.wr(REG_AEQ_BASE_HI, {16'd0, base[47:32]});
        e.fw_a.wr(REG_AEQ_CI, 32'd0);
        e.fw_a.wr(REG_AEQ_CFG, {20'd0, 4'd6, 1'b0, 3'd0, 3'd0, 1'b1});
        // slow write responses keep each entry write in flight while the next events arrive
        e.mem_a.wr_lat_fixed = plusarg_int("wr_lat", 300);
    endtask

    // Wait until AEQ_PI reaches n or overflows (at most 20,000 cycles), then 500 cycles more.
    task wait_ring_pi(int unsigned n);
        bit          [31:0] d;
        int unsigned        t;
        t = 0;
        while (t < 20000) begin
            e.fw_a.rd(REG_AEQ_PI, d);
            if (d[15:0] >= 16'(n) || d[16]) break;
            e.wait_cycles(64);
            t += 64;
        end
        e.wait_cycles(500);
    endtask

    task case_ring_werr();
        longint unsigned        base;
        omr_fw_cq               wcq;
        omr_fw_qp               w;
        int unsigned            n_werr;
        int unsigned            err0;
        int unsigned            n_err;
        int unsigned            n_ev;
        int unsigned            n_cq_ev;
        int unsigned            n_wr_ev;
        bit              [31:0] d;
        ring_setup(base);
        n_werr = plusarg_int("werr", 6);
        e.create_cq("A", WERR_CQ, 6, wcq);
        w          = e.new_pair(11, 35, `OMR_MTU_1024, 1'b0);
        w.scq      = WERR_CQ;
        w.rcq      = 0;
        w.peer.scq = 1;
        w.peer.rcq = 1;
        e.create_pair(w);
        // CQ 2's CQEs are the test's: every write of its ring is answered SLVERR
        e.sb.watch_cq[$sformatf("A.%0d", WERR_CQ)] = 1'b1;
        e.mem_a.add_error_range(wcq.base, wcq.base + 32 * longint'(wcq.size()) - 1,
                                `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        err0                 = e.mem_a.n_wr_err;
        e.mem_a.aw_ready_pct = plusarg_int("aw_ready", 100);
        e.mem_a.w_ready_pct  = plusarg_int("aw_ready", 100);
        for (int unsigned i = 0; i < n_werr; i++) begin
            omr_fw_wqe  wq;
            omr_ref_msg m;
            wq          = e.make_write(w, rng.range(1, 512), 1, 1'b0);
            wq.signaled = 1'b1;
            e.post_write(w, wq, m, 1'b0);
            m.send_cqe = null;
        end
        if (plusarg_int("werr_first", 0) != 0) e.ring(w);
        if (plusarg_int("ev_db", 3) == 1) post_event_writes(24, 1'b1);
        else for (int r = 0; r < 3; r++) post_event_writes(8, 1'b1);
        if (plusarg_int("werr_first", 0) == 0) e.ring(w);
        wait_ring_pi(24 + n_werr);
        n_err = e.mem_a.n_wr_err - err0;
        if (n_err != n_werr)
            omr_log::error("AEQ_RING_WERR", $sformatf(
                           "%0d CQE writes of CQ %0d answered SLVERR, expected %0d (one a Write)",
                           n_err,
                           WERR_CQ,
                           n_werr
                           ));
        n_ev = 24 + n_err;
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[15:0] != 16'(n_ev) || d[16] || d[17])
            omr_log::error("AEQ_RING_LOST", $sformatf(
                           "AEQ_PI 0x%08h after %0d events (24 CQ events, %0d write errors) into an empty 64-entry ring: expected pi %0d, overflow and write_err 0",
                           d,
                           n_ev,
                           n_err,
                           n_ev
                           ));
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, d);
        if (d[8])
            omr_log::error("AEQ_RING_LOST", $sformatf(
                           "AEQ_STATUS 0x%08h: lost is 1 with the ring enabled and room in it", d));
        n_cq_ev = 0;
        n_wr_ev = 0;
        for (int unsigned s = 0; s < 64; s++) begin
            bit [255:0] v;
            bit [255:0] x;
            bit [ 31:0] ev;
            v  = e.acc_a.read_le(base + 32 * longint'(s), 32);
            ev = v[`OMR_AEQE_EVENT_LSB+:32];
            x  = '0;
            if (s < n_ev) begin
                if (ev == {8'd2, 24'(BAD_CQ)}) n_cq_ev++;
                else if (ev == {8'd3, 24'(WERR_CQ)}) n_wr_ev++;
                x[`OMR_AEQE_EVENT_LSB+:32] = ev;
                x[`OMR_AEQE_OWNER_LSB]     = 1'b1;
            end
            if (v != x || (s < n_ev && ev != {8'd2, 24'(BAD_CQ)} && ev != {8'd3, 24'(WERR_CQ)}))
            begin
                omr_log::error("AEQ_RING_LOST", $sformatf(
                               "event ring slot %0d: 0x%064h, expected %s",
                               s,
                               v,
                               (s < n_ev) ? "event {2, 6} or {3, 2} with owner bit 1" :
                               "an empty slot"
                               ));
                break;
            end
        end
        if (n_cq_ev != 24 || n_wr_ev != n_err)
            omr_log::error("AEQ_RING_LOST", $sformatf(
                           "event ring: %0d events {2, %0d} and %0d events {3, %0d}, expected 24 and %0d",
                           n_cq_ev,
                           BAD_CQ,
                           n_wr_ev,
                           WERR_CQ,
                           n_err
                           ));
        else
            omr_log::info("TEST", $sformatf(
                          "event ring: %0d CQ events and %0d CQE write error events, AEQ_PI %0d",
                          n_cq_ev,
                          n_wr_ev,
                          n_ev
                          ));
    endtask

    task case_ring();
        mailbox #(omr_axi_burst)        mbx;
        longint unsigned                base;
        int unsigned                    n_wr;
        int unsigned                    t;
        bit                      [31:0] d;
        ring_setup(base);
        mbx = new();
        e.mem_a.subscribe_writes(mbx);
        n_wr = 0;
        for (int r = 0; r < 3; r++) post_event_writes(8, 1'b1);
        t = 0;
        while (t < 20000) begin
            omr_axi_burst b;
            while (mbx.try_get(b)) if (b.addr >= base && b.addr < base + 64 * 32) n_wr++;
            e.fw_a.rd(REG_AEQ_PI, d);
            if (d[15:0] >= 16'd24 || d[16]) break;
            e.wait_cycles(64);
            t += 64;
        end
        e.wait_cycles(500);
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[16] || d[15:0] != 16'd24)
            omr_log::error("AEQ_RING_LOST", $sformatf(
                           "AEQ_PI 0x%08h after 24 events into an empty 64-entry ring: expected pi 24 and no overflow (an event dropped while the ring had room)",
                           d
                           ));
        for (int unsigned s = 0; s < 24; s++) begin
            bit [255:0] v;
            bit [255:0] x;
            v                          = e.acc_a.read_le(base + 32 * longint'(s), 32);
            x                          = '0;
            x[`OMR_AEQE_EVENT_LSB+:32] = {8'd2, 24'(BAD_CQ)};
            x[`OMR_AEQE_OWNER_LSB]     = 1'b1;
            if (v != x) begin
                omr_log::error("AEQ_RING_LOST", $sformatf(
                               "event ring slot %0d: 0x%064h, expected 0x%064h", s, v, x));
                break;
            end
        end
    endtask

    virtual task body();
        omr_fw_cq cq;
        string    c;
        if (!$value$plusargs("case=%s", c)) c = "qperr";
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        // the context case needs most QPNs of boot-25g: the event QP then takes A.1 and B.63
        qe = (c == "ctx") ? e.new_pair(1, 63, `OMR_MTU_1024, 1'b0) :
            e.new_pair(10, 34, `OMR_MTU_1024, 1'b0);
        qe.scq = BAD_CQ;
        qe.rcq = 0;
        qe.peer.scq = 1;
        qe.peer.rcq = 1;
        e.create_pair(qe);
        e.done_timeout = 60000;
        if (c == "ring") case_ring();
        else if (c == "ring_werr") case_ring_werr();
        else if (c == "ctx") case_ctx();
        else case_qperr();
        e.wait_done();
    endtask
endclass
