// read_long: long RDMA Reads must complete after one lost response and from a peer that sends
// its responses at line rate (requirements, "Transport": messages up to 2 GB, a retransmit timer
// and retry limit per QP; one lost packet is one recovery episode). One pair A.8 to B.24; A
// reads from B. +mode selects the case:
// - loss: MTU 256, retry limit 7, a Read of 7,680 bytes (30 responses); the link loses the
//   response at PSN p + +drop_k (1) once. The responses behind the loss are one episode: the
//   requester replays the rest of the Read with one shortened READ_REQ, and the Read completes.
// - linerate: MTU 1,024, 20-cycle DRAM, a loss-free link, a Read of +len (262,144) bytes whose
//   responses reach A back to back at the configuration's line rate (100 Gb/s, 25 Gb/s at
//   boot-25g): A's MAC holds B's responses until B has sent them all (B's responder sends them
//   more slowly than the line), then delivers them at the line rate. The Read completes and A's
//   RX parser drops no response for a full buffer (RX drop reason BUF_FULL).
// The test judges the QP's CQE itself (the scoreboard watches its CQ) against the model's
// prediction, within +done_cycles; the scoreboard checks the Read's bytes and every response.
class read_long_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
`ifdef OMR_EVT_RDQ_LSB
    localparam int unsigned RDQ_EVT = `OMR_EVT_RDQ_LSB;
`else
    localparam int unsigned RDQ_EVT = 112;
`endif
    string mode;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_long", vifs, 2000000);
        frame_sequence = 1'b0;
        e.add_counter("rdq_accepted", RDQ_EVT + 0);
        e.add_counter("rdq_dup", RDQ_EVT + 1);
        e.add_counter("rdq_implied_nak", RDQ_EVT + 4);
        e.enable_read();
        e.enable_recv();
        e.enable_retx();
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        omr_ref_msg  rd;
        string       diff;
        int unsigned len;
        int unsigned t;
        int unsigned limit;
        if (!$value$plusargs("mode=%s", mode)) mode = "loss";
        limit = plusarg_int("done_cycles", 200000);
        e.mem_a.set_latency(20, 0, 10, 0);
        e.mem_b.set_latency(20, 0, 10, 0);
        if (mode == "linerate") begin
            e.mac_a.rx.pace      = OMR_PACE_WIRE_RATE;
            e.mac_a.rx.rate_mbps = (CONFIG == `OMR_CFG_BOOT_25G) ? 25000 : 100000;
        end
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        q = e.new_pair(8, 24, (mode == "loss") ? `OMR_MTU_256 : `OMR_MTU_1024);
        q.scq              = 0;
        q.rcq              = 0;
        q.peer.scq         = 1;
        q.peer.rcq         = 1;
        q.timeout          = 5'd12;
        q.peer.timeout     = 5'd12;
        q.retry_limit      = 3'd7;
        q.peer.retry_limit = 3'd7;
        e.create_pair(q);
        e.sb.watch_cq["A.0"] = 1'b1;
        len = (mode == "loss") ? 7680 : plusarg_int("len", 262144);
        w = e.make_read(q, len, 1);
        w.signaled = 1'b1;
        e.post_read(q, w, rd, 1'b0);
        if (mode == "loss") begin
            e.link.add_rule(OMR_LINK_B2A, q.qpn, rd.first_psn + 24'(plusarg_int("drop_k", 1)),
                            OMR_LINK_DROP);
            e.link.resp_loss_ok[1][q.qpn] = 1'b1;
        end
        if (mode == "linerate") e.mac_a.rx.hold = 1'b1;
        e.ring(q);
        if (mode == "linerate") begin
            t = 0;
            while (rd.resp_seen != rd.resp_pkts.size() && t < limit) begin
                e.wait_cycles(64);
                t += 64;
            end
            omr_log::info("TEST", $sformatf(
                          "%0d of %0d responses sent by B in %0d cycles, held at A's MAC",
                          rd.resp_seen, rd.resp_pkts.size(), t));
            e.mac_a.rx.hold = 1'b0;
        end
        t = 0;
        while (e.sb.watched.size() == 0 && t < limit) begin
            e.wait_cycles(64);
            t += 64;
        end
        if (e.sb.watched.size() == 0) begin
            omr_log::error("READ_LONG_NO_CQE", $sformatf(
                           {"%s: the %0d-byte Read got no CQE within %0d cycles (%0d of %0d ",
                            "responses sent)"},
                           mode, len, limit, rd.resp_seen, rd.resp_pkts.size()));
            final_check();
            finish();
            return;
        end
        if (e.sb.watched[0].status != `OMR_CQS_SUCCESS) begin
            // string variables, not ternaries of literals (which pad the shorter text)
            string tag;
            string why;
            string exc;
            tag = "READ_LINE_RATE";
            why = {"responses from a peer at line rate must be taken as fast as the link ",
                   "delivers them, with no BUF_FULL drop"};
            exc = "";
            if (mode == "loss") begin
                tag = "READ_LOSS_EPISODE";
                why = {"one lost response must be one recovery episode (one replay), not one ",
                       "retry per response behind it"};
            end
            if (e.sb.watched[0].status == `OMR_CQS_RETRY_EXC_ERR) exc = " (retry count exceeded)";
            omr_log::error(tag, $sformatf(
                           {"%s: the %0d-byte Read (%0d responses) ended with status %0d%s ",
                            "after %0d cycles: %s"},
                           mode, len, rd.resp_pkts.size(), e.sb.watched[0].status, exc, t, why));
        end
        else if (!rd.send_cqe.compare(e.sb.watched[0], diff))
            omr_log::error("READ_LONG_CQE", $sformatf(
                           "%s: the Read's CQE: %s\n  expected %s\n  observed %s", mode, diff,
                           rd.send_cqe.convert2string(), e.sb.watched[0].convert2string()));
        rd.send_cqe_seen = 1'b1;
        if (e.sb.watched[0].status == `OMR_CQS_SUCCESS) begin
            e.sb.check_dest(rd, 1'b1, "at its send CQE");
            omr_log::info("TEST", $sformatf("%s: the %0d-byte Read completed after %0d cycles",
                                            mode, len, t));
        end else begin
            final_check();
            finish();
            return;
        end
        e.wait_done();
    endtask

    virtual function void final_check();
        omr_log::info("READ_LONG", $sformatf(
                      {"READ_REQs resent %0d (%0d shortened), implied NAKs %0d, responses ",
                       "accepted %0d, duplicates %0d, RX drops BUF_FULL %0d"},
                      e.sb.n_read_resent, e.sb.n_read_short, e.counter("A", "rdq_implied_nak"),
                      e.counter("A", "rdq_accepted"), e.counter("A", "rdq_dup"),
                      e.counter("A", "rx_drop_12")));
        if (mode == "linerate" && e.counter("A", "rx_drop_12") != 0)
            omr_log::error("READ_LINE_RATE_DROP", $sformatf(
                           "A's RX parser dropped %0d frames as BUF_FULL on a loss-free link",
                           e.counter("A", "rx_drop_12")));
        if (mode == "loss" && e.sb.n_read_short == 0)
            omr_log::error("READ_LONG_NOT_REACHED", "no shortened READ_REQ was sent");
        super.final_check();
    endfunction
endclass
