// park_recreate: a QP that goes to the error state while the doorbell scheduler holds it parked
// must be served again once firmware creates it again (requirements, "Errors": other QPs keep
// running and the QP's WQEs are flushed; Data structures, "QP context": firmware creates a QP by
// writing the whole line through the QP command, then word 0 with ready-to-send; Doorbell
// scheduler, "Rules per event"). The victim pair A.8 to B.24 parks on a send window, then errs:
// - +case=a: a one-packet Read and a Write behind it in one doorbell (MTU 256): the turn ends on
//   the Read fence; the Read's placement write is answered SLVERR (+resp=decerr: DECERR):
//   status 8 for the Read, 3 (WR_FLUSH) for the Write, event {4, 8, QPN};
// - +case=b: SEND_WINDOW of 2 PSNs, 6 one-packet Writes, every request to B.24 lost, retry
//   limit +retry_limit (1), timeout code 4 at RETX_TICK 32: the QP parks on its window and ends
//   with status 6 for the first WQE and 3 for the rest, event {4, 6, QPN}.
// The scoreboard judges these CQEs against the model's error prediction. Firmware then creates
// both QPs of the pair again (new PSNs, new rings), posts one 300-byte Write and rings its
// doorbell: the Write must be sent and complete with its success CQE (scoreboard) within
// +serve_cycles (20,000) cycles. In case a another pair runs +bg_msgs (12) Writes meanwhile and
// must complete (the send window of case b applies to every QP: none runs beside it).
class park_recreate_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_SEND_WINDOW = 32'h0000_0064;  // Registers document, SEND_WINDOW
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("park_recreate", vifs, 1000000);
        frame_sequence = 1'b0;
        e.enable_read();
        e.enable_recv();
        e.enable_retx();
    endfunction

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

    // Wait until every message in ms has its send CQE (at most limit cycles).
    task wait_cqes(omr_ref_msg ms[$], int unsigned limit, output bit all);
        int unsigned t;
        t = 0;
        do begin
            all = 1'b1;
            foreach (ms[i]) if (!ms[i].send_cqe_seen) all = 1'b0;
            if (!all) begin
                e.wait_cycles(32);
                t += 32;
            end
        end while (!all && t < limit);
    endtask

    virtual task body();
        omr_fw_cq           cq;
        omr_fw_qp           q;
        omr_fw_qp           bg     [$];
        omr_fw_wqe          w;
        omr_ref_msg         m;
        omr_ref_msg         vm     [$];
        omr_ref_msg         nm     [$];
        bit          [31:0] ev     [$];
        bit          [ 7:0] cause;
        string              tcase;
        string              resp_s;
        bit                 all;
        int unsigned        n_ev;
        int unsigned        serve;
        if (!$value$plusargs("case=%s", tcase)) tcase = "a";
        if (!$value$plusargs("resp=%s", resp_s)) resp_s = "slverr";
        serve = plusarg_int("serve_cycles", 20000);
        e.bring_up();
        e.fw_a.wr(REG_RETX_TICK, 32'd32);
        if (tcase == "b") e.fw_a.wr(REG_SEND_WINDOW, 32'h0080_0002);
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        make_pairs(1, 40, 48, 0, 1, bg, 1'b0, `OMR_MTU_512);
        q                  = e.new_pair(8, 24, (tcase == "a") ? `OMR_MTU_256 : `OMR_MTU_1024);
        q.scq              = 0;
        q.rcq              = 0;
        q.peer.scq         = 1;
        q.peer.rcq         = 1;
        q.timeout          = 5'd4;
        q.peer.timeout     = 5'd4;
        q.retry_limit      = 3'(plusarg_int("retry_limit", 1));
        q.peer.retry_limit = q.retry_limit;
        e.create_pair(q);
        cause              = (tcase == "a") ? `OMR_CQS_LOC_DMA_ERR : `OMR_CQS_RETRY_EXC_ERR;
        e.err_cause["A.8"] = cause;
        // the victim's frames may stop anywhere after its error: its responder may see gaps
        e.model.resp.mark_impaired("B", 24);
        if (tcase == "a") begin
            w          = e.make_read(q, 200, 1);
            w.signaled = 1'b1;
            e.post_read(q, w, m, 1'b0);
            vm.push_back(m);
            e.mem_a.add_error_range(
                w.sge_addr[0], w.sge_addr[0] + 64'(w.sge_len[0]) - 1,
                (resp_s == "decerr") ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
            w          = e.make_write(q, 100, 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(q, w, m, 1'b0);
            vm.push_back(m);
        end else begin
            e.link.unplug(OMR_LINK_A2B, 24);
            for (int i = 0; i < 6; i++) begin
                w          = e.make_write(q, 200, 1, 1'b0);
                w.signaled = 1'b1;
                e.post_write(q, w, m, 1'b0);
                vm.push_back(m);
            end
        end
        fork
            random_traffic(bg, plusarg_int("bg_msgs", (tcase == "a") ? 12 : 0), 4096, 2, 4, 0);
            e.ring(q);
        join
        wait_cqes(vm, 200000, all);
        if (!all) begin
            omr_log::error("PARK_ERROR_CQES", $sformatf(
                           "case %s: the victim's %0d WQEs did not all complete with error CQEs",
                           tcase,
                           vm.size()
                           ));
            final_check();
            finish();
            return;
        end
        e.wait_cycles(500);
        drain_events(ev);
        n_ev = 0;
        foreach (ev[i])
            if (ev[i] == {`OMR_AEQ_QP_ERR, cause, 16'(q.qpn)}) n_ev++;
            else
                omr_log::error("PARK_EVENT", $sformatf(
                               "unexpected event 0x%08h (expected 0x%08h)",
                               ev[i],
                               {
                                   `OMR_AEQ_QP_ERR, cause, 16'(q.qpn)
                               }
                               ));
        if (n_ev != 1)
            omr_log::error("PARK_EVENT", $sformatf(
                           "%0d QP error events 0x%08h, expected one",
                           n_ev,
                           {
                               `OMR_AEQ_QP_ERR, cause, 16'(q.qpn)
                           }
                           ));
        // create the pair again: new PSNs, new rings; the link and memory work again
        e.mem_a.clear_error_ranges();
        e.link.replug(OMR_LINK_A2B, 24);
        e.err_cause.delete("A.8");
        e.err_first_done.delete("A.8");
        e.sb.closed_at.delete("A.8");
        q.init_psn      = 24'(rng.next32());
        q.peer.init_psn = 24'(rng.next32());
        e.create_pair(q);
        omr_log::info("TEST", $sformatf("case %s: %s created again", tcase, q.convert2string()));
        w          = e.make_write(q, 300, 1, 1'b0);
        w.signaled = 1'b1;
        e.post_write(q, w, m);
        nm.push_back(m);
        wait_cqes(nm, serve, all);
        if (!all) begin
            omr_log::error("PARK_RECREATE", $sformatf(
                           {
                               "case %s: QP A.8, created again after its error while its doorbell ",
                               "scheduler state was parked, was not served at its doorbell: %0d of ",
                               "its packets sent and no CQE within %0d cycles (the scheduler keeps ",
                               "a parked QP parked when it errs or is created again)"
                           },
                           tcase,
                           m.pkts_seen,
                           serve
                           ));
            final_check();
            finish();
            return;
        end
        e.wait_done();
    endtask
endclass
