// read_long: long RDMA Reads must complete after lost responses and from a peer that sends
// its responses at line rate (requirements, "Transport": messages up to 2 GB, a retransmit timer
// and retry limit per QP; one lost packet is one recovery episode). One pair A.8 to B.24; A
// reads from B. +mode selects the case:
// - loss: MTU 256, retry limit 7, a Read of 7,680 bytes (30 responses); the link loses the
//   response at PSN p + +drop_k (1) once. The responses behind the loss are one episode: the
//   requester replays the rest of the Read with one shortened READ_REQ, and the Read completes.
// - loss2: as loss, and the link loses the same response once more: the first response of the
//   replay's pass. The replay's response at p + drop_k + 1 is an implied NAK at e + 1, which
//   opens the next episode (Transport document, "RDMA Read, requester", step 3): a second
//   shortened READ_REQ, not a wait for the retransmit timer.
// - linerate: MTU +mtu (1,024 bytes), 20-cycle DRAM, a Read of +len (262,144) bytes whose
//   responses reach A back to back at the configuration's line rate (100 Gb/s, 25 Gb/s at
//   boot-25g): A's MAC holds B's responses until B has sent them all (B's responder sends them
//   more slowly than the line), then delivers them at the line rate. The Read completes, A's RX
//   parser drops no response for a full buffer (RX drop reason BUF_FULL), and some responses
//   were merged into their QP's response job (the response-merge probe). +drops=N (0) has the
//   link lose the response at p + drop_k N times (the first pass's, then each replay's first
//   response), so the loss is found among responses merged at the line rate.
// Every mode expects one replay per lost response: as many READ_REQs resent as drops, each
// shortened to start at p + drop_k, and word 15 of A.8's context (debug window) with
// retx_count equal to the drops and nak_count 0 (no NAK is received; Data structures
// document, word 15). The Read must complete with status 0 before one retransmit timeout of the
// QP (timeout code 12 at the RETX_TICK reset value of 1,024 cycles: 2^11 ticks, 2,097,152
// cycles), so no replay was left to the timer; the run's +max_cycles is far below that.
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
    // Registers document, RETX_TICK: its reset value in core_clk cycles (the test keeps it)
    localparam longint unsigned RETX_TICK_RESET = 1024;
    localparam int unsigned RETX_COUNT_W = 12;  // Data structures document, word 15
    localparam int unsigned NAK_COUNT_W = 12;
    string mode;
    int unsigned drops;  // times the link loses the response at p + drop_k
    int unsigned drop_k;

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
        omr_fw_cq                              cq;
        omr_fw_qp                              q;
        omr_fw_wqe                             w;
        omr_ref_msg                            rd;
        string                                 diff;
        int unsigned                           len;
        int unsigned                           t;
        int unsigned                           t_read;
        int unsigned                           limit;
        bit                                    short_mtu;
        bit              [`OMR_MTU_CODE_W-1:0] mtu;
        longint unsigned                       t_out;
        bit              [     `OMR_CTX_W-1:0] line;
        bit              [   RETX_COUNT_W-1:0] retx_count;
        bit              [    NAK_COUNT_W-1:0] nak_count;
        string                                 held;
        if (!$value$plusargs("mode=%s", mode)) mode = "loss";
        limit     = plusarg_int("done_cycles", 200000);
        short_mtu = (mode == "loss" || mode == "loss2");
        drop_k    = plusarg_int("drop_k", 1);
        drops     = (mode == "loss") ? 1 : (mode == "loss2") ? 2 : plusarg_int("drops", 0);
        e.mem_a.set_latency(20, 0, 10, 0);
        e.mem_b.set_latency(20, 0, 10, 0);
        if (mode == "linerate") begin
            e.mac_a.rx.pace      = OMR_PACE_WIRE_RATE;
            e.mac_a.rx.rate_mbps = (CONFIG == `OMR_CFG_BOOT_25G) ? 25000 : 100000;
        end
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        mtu = `OMR_MTU_1024;
        if (short_mtu || plusarg_int("mtu", 1024) == 256) mtu = `OMR_MTU_256;
        else if (plusarg_int("mtu", 1024) != 1024)
            omr_log::error("READ_LONG_ARGS", "+mtu takes 256 or 1024");
        q                  = e.new_pair(8, 24, mtu);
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
        t_out                = (longint'(1) << (q.timeout - 1)) * RETX_TICK_RESET;
        len                  = short_mtu ? 7680 : plusarg_int("len", 262144);
        w                    = e.make_read(q, len, 1);
        w.signaled           = 1'b1;
        e.post_read(q, w, rd, 1'b0);
        // one rule per drop: each is spent on the first response with that PSN it meets, so the
        // second rule takes the replay's copy of the response the first rule took
        for (int unsigned i = 0; i < drops; i++)
            e.link.add_rule(OMR_LINK_B2A, q.qpn, rd.first_psn + 24'(drop_k), OMR_LINK_DROP);
        if (drops != 0) e.link.resp_loss_ok[1][q.qpn] = 1'b1;
        if (mode == "linerate") e.mac_a.rx.hold = 1'b1;
        e.ring(q);
        t_read = 0;
        if (mode == "linerate") begin
            t = 0;
            while (rd.resp_seen != rd.resp_pkts.size() && t < limit) begin
                e.wait_cycles(64);
                t += 64;
            end
            omr_log::info("TEST", $sformatf(
                          "%0d of %0d responses sent by B in %0d cycles, held at A's MAC",
                          rd.resp_seen,
                          rd.resp_pkts.size(),
                          t
                          ));
            e.mac_a.rx.hold = 1'b0;
            t_read          = t;
        end
        t = 0;
        while (e.sb.watched.size() == 0 && t < limit) begin
            e.wait_cycles(64);
            t += 64;
        end
        t_read += t;
        if (e.sb.watched.size() == 0) begin
            omr_log::error("READ_LONG_NO_CQE", $sformatf(
                           {
                               "%s: the %0d-byte Read got no CQE within %0d cycles (%0d of %0d ",
                               "responses sent)"
                           },
                           mode,
                           len,
                           limit,
                           rd.resp_seen,
                           rd.resp_pkts.size()
                           ));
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
            why = {
                "responses from a peer at line rate must be taken as fast as the link ",
                "delivers them, with no BUF_FULL drop"
            };
            exc = "";
            if (drops != 0) begin
                tag = "READ_LOSS_EPISODE";
                why = {
                    "one lost response must be one recovery episode (one replay), not one ",
                    "retry per response behind it"
                };
            end
            if (e.sb.watched[0].status == `OMR_CQS_RETRY_EXC_ERR) exc = " (retry count exceeded)";
            omr_log::error(tag, $sformatf(
                           {
                               "%s: the %0d-byte Read (%0d responses) ended with status %0d%s ",
                               "after %0d cycles: %s"
                           },
                           mode,
                           len,
                           rd.resp_pkts.size(),
                           e.sb.watched[0].status,
                           exc,
                           t,
                           why
                           ));
        end else if (!rd.send_cqe.compare(e.sb.watched[0], diff))
            omr_log::error("READ_LONG_CQE", $sformatf(
                           "%s: the Read's CQE: %s\n  expected %s\n  observed %s",
                           mode,
                           diff,
                           rd.send_cqe.convert2string(),
                           e.sb.watched[0].convert2string()
                           ));
        rd.send_cqe_seen = 1'b1;
        if (e.sb.watched[0].status == `OMR_CQS_SUCCESS) begin
            e.sb.check_dest(rd, 1'b1, "at its send CQE");
            held = "";
            if (mode == "linerate")
                held = $sformatf(" (%0d after A's MAC let the responses in)", t);
            omr_log::info("TEST", $sformatf(
                          {
                              "%s: the %0d-byte Read completed %0d cycles after its doorbell%s, ",
                              "against one retransmit timeout of %0d cycles"
                          },
                          mode,
                          len,
                          t_read,
                          held,
                          t_out
                          ));
            if (longint'(t_read) >= t_out)
                omr_log::error("READ_LONG_TIMER", $sformatf(
                               {
                                   "%s: the Read completed %0d cycles after its doorbell, not ",
                                   "before one retransmit timeout (%0d cycles): a replay waited for ",
                                   "the timer"
                               },
                               mode,
                               t_read,
                               t_out
                               ));
            e.fw_a.read_ctx(q.qpn, line);
            retx_count = line[`OMR_CTX_RETX_COUNT_LSB+:RETX_COUNT_W];
            nak_count  = line[`OMR_CTX_NAK_COUNT_LSB+:NAK_COUNT_W];
            omr_log::info("TEST", $sformatf(
                          {
                              "%s: A.%0d context word 15: retx_count %0d (expected %0d), ",
                              "nak_count %0d (expected 0)"
                          },
                          mode,
                          q.qpn,
                          retx_count,
                          drops,
                          nak_count
                          ));
            if (retx_count != RETX_COUNT_W'(drops) || nak_count != 0)
                omr_log::error("READ_LONG_COUNTS", $sformatf(
                               {
                                   "%s: A.%0d's retx_count %0d and nak_count %0d after %0d lost ",
                                   "responses: expected %0d replay decisions (one per lost ",
                                   "response) and no NAK"
                               },
                               mode,
                               q.qpn,
                               retx_count,
                               nak_count,
                               drops,
                               drops
                               ));
        end else begin
            final_check();
            finish();
            return;
        end
        e.wait_done();
    endtask

    virtual function void final_check();
        omr_log::info("READ_LONG", $sformatf(
                      {
                          "READ_REQs resent %0d (%0d shortened), implied NAKs %0d, responses ",
                          "accepted %0d, duplicates %0d, RX drops BUF_FULL %0d, responses merged ",
                          "into a job %0d"
                      },
                      e.sb.n_read_resent,
                      e.sb.n_read_short,
                      e.counter(
                          "A", "rdq_implied_nak"
                      ),
                      e.counter(
                          "A", "rdq_accepted"
                      ),
                      e.counter(
                          "A", "rdq_dup"
                      ),
                      e.counter(
                          "A", "rx_drop_12"
                      ),
                      omr_tb_probe_pkg::rsp_merges
                      ));
        // only A requests Reads: the probe's count over both instances is A's
        if (mode == "linerate" && !omr_tb_probe_pkg::rsp_merge_on)
            omr_log::error("READ_LONG_NO_PROBE", "the response-merge probe is not compiled in");
        else if (mode == "linerate" && omr_tb_probe_pkg::rsp_merges == 0)
            omr_log::error(
                "READ_LONG_NOT_REACHED", {
                "no Read response was merged into its QP's ", "job: the line rate was not reached"
                });
        if (mode == "linerate" && e.counter("A", "rx_drop_12") != 0)
            omr_log::error("READ_LINE_RATE_DROP", $sformatf(
                           "A's RX parser dropped %0d frames as BUF_FULL on a loss-free link",
                           e.counter(
                               "A", "rx_drop_12"
                           )
                           ));
        // every lost response is replayed once, by a READ_REQ shortened to start at it
        if (e.sb.n_read_resent != drops || e.sb.n_read_short != ((drop_k != 0) ? drops : 0))
            omr_log::error("READ_LONG_REPLAYS", $sformatf(
                           {
                               "%s: %0d READ_REQs resent (%0d shortened) after %0d lost responses ",
                               "at p + %0d: expected one replay per lost response"
                           },
                           mode,
                           e.sb.n_read_resent,
                           e.sb.n_read_short,
                           drops,
                           drop_k
                           ));
        super.final_check();
    endfunction
endclass
