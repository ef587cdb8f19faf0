// retx_exhaust_many: retry exhaustion on many QPs at once (requirements, "Errors": retry
// exhaustion moves the QP to the error state and flushes its WQEs with error CQEs; other QPs
// keep running). +victims (40) QPs of A (QPNs 1 up) to a peer that loses every request (the
// link drops every frame to their QPs on B), timeout code 1 at RETX_TICK 32, retry limit 1, two
// Writes each; +pairs (4) other pairs (QPNs 48 up) with +msgs (6) Writes each on a loss-free
// link. All doorbells are written back to back (full-speed AXI4-Lite); firmware pops A's event
// queue every 1,000 cycles. Expected: every victim's first WQE completes with status 6 and its
// second with WR_FLUSH (scoreboard, against the model's error prediction), one QP error event
// {4, 6, QPN} per victim, and every Write of the other pairs completes byte-exact. The victims
// outnumber the ACK handling's job slots (16 at boot-25g, 32 at enclosure-100g), so that more
// QP error reports wait at once than there are jobs. The test judges the count of flushed QPs
// itself after +flush_cycles (40,000).
class retx_exhaust_many_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    bit [31:0] events[$];
    bit stop_events;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("retx_exhaust_many", vifs, 1000000);
        e.enable_retx();
    endfunction

    // Pop every entry of A's event queue, every 1,000 cycles, until stop_events.
    task pop_events();
        bit [31:0] st;
        bit [31:0] d;
        while (!stop_events) begin
            e.wait_cycles(1000);
            e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
            if (st[31:0] != 0 && st[5:0] == 0)
                omr_log::info("TEST", $sformatf("AEQ_STATUS 0x%08h", st));
            repeat (int'(st[5:0])) begin
                e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
                events.push_back(d);
                e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
            end
        end
    endtask

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    vq        [$];
        omr_fw_qp    bg        [$];
        omr_ref_msg  vm        [$];
        omr_ref_msg  bm        [$];
        int unsigned n_v;
        int unsigned n_flushed;
        int unsigned n_bg_done;
        int unsigned limit;
        int unsigned t;
        bit          ev_seen   [int unsigned];
        n_v   = plusarg_int("victims", 40);
        limit = plusarg_int("flush_cycles", 40000);
        fast_setup();
        e.bring_up();
        e.fw_a.wr(REG_RETX_TICK, 32'd32);
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        for (int unsigned i = 0; i < n_v; i++) begin
            omr_fw_qp q;
            q                  = e.new_pair(1 + i, 1 + i, `OMR_MTU_1024);
            q.scq              = 0;
            q.rcq              = 0;
            q.peer.scq         = 1;
            q.peer.rcq         = 1;
            q.timeout          = 5'd1;
            q.peer.timeout     = 5'd1;
            q.retry_limit      = 3'd1;
            q.peer.retry_limit = 3'd1;
            e.create_pair(q);
            e.link.unplug(OMR_LINK_A2B, q.peer.qpn);
            e.model.resp.mark_impaired("B", q.peer.qpn);
            e.err_cause[$sformatf("A.%0d", q.qpn)] = `OMR_CQS_RETRY_EXC_ERR;
            vq.push_back(q);
        end
        make_pairs(plusarg_int("pairs", 4), 48, 48, 0, 1, bg, 1'b0, `OMR_MTU_1024);
        foreach (vq[i]) begin
            for (int j = 0; j < 2; j++) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(vq[i], 300 + 500 * j, 1, 1'b0);
                w.signaled = 1'b1;
                e.post_write(vq[i], w, m, 1'b0);
                vm.push_back(m);
            end
        end
        foreach (bg[i]) begin
            for (int j = 0; j < plusarg_int("msgs", 6); j++) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(bg[i], rng.range(1, 4096), 2, 1'b0);
                w.signaled = 1'b1;
                e.post_write(bg[i], w, m, 1'b0);
                bm.push_back(m);
            end
        end
        stop_events = 1'b0;
        fork
            pop_events();
        join_none
        foreach (vq[i]) e.ring(vq[i]);
        foreach (bg[i]) e.ring(bg[i]);
        t = 0;
        do begin
            e.wait_cycles(256);
            t += 256;
            n_flushed = 0;
            n_bg_done = 0;
            foreach (vm[i]) if (vm[i].send_cqe_seen) n_flushed++;
            foreach (bm[i]) if (bm[i].complete()) n_bg_done++;
        end while ((n_flushed != vm.size() || n_bg_done != bm.size()) && t < limit);
        e.wait_cycles(2500);
        stop_events = 1'b1;
        foreach (events[i]) begin
            if (events[i][31:16] == {`OMR_AEQ_QP_ERR, `OMR_CQS_RETRY_EXC_ERR} &&
                events[i][15:0] >= 16'd1 && events[i][15:0] <= 16'(n_v) &&
                !ev_seen.exists(
                    int'(events[i][15:0])
                ))
                ev_seen[int'(events[i][15:0])] = 1'b1;
            else omr_log::error("EXHAUST_EVENT", $sformatf("unexpected event 0x%08h", events[i]));
        end
        if (n_flushed != vm.size() || n_bg_done != bm.size()) begin
            omr_log::error("EXHAUST_DEADLOCK", $sformatf(
                           {
                               "retry exhaustion on %0d QPs at once: %0d of their %0d WQEs got error ",
                               "CQEs and %0d of the other pairs' %0d Writes completed within %0d ",
                               "cycles; %0d QP error events (the ACK handling's write-back waits for ",
                               "the QP error queue while the completion unit's flush waits for an ",
                               "ACK job)"
                           },
                           n_v,
                           n_flushed,
                           vm.size(),
                           n_bg_done,
                           bm.size(),
                           t,
                           ev_seen.size()
                           ));
            final_check();
            finish();
            return;
        end
        if (ev_seen.size() != n_v)
            omr_log::error(
                "EXHAUST_EVENT", $sformatf(
                "%0d QP error events {4, 6, QPN} for %0d flushed QPs", ev_seen.size(), n_v));
        omr_log::info("TEST", $sformatf(
                      "%0d QPs flushed and %0d Writes completed in %0d cycles", n_v, bm.size(), t));
        e.wait_done();
    endtask
endclass
