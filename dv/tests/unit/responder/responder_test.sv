// responder_test: unit test of omr_responder's PSN logic (Responder document: PSN check,
// acknowledgement and coalescing, Write with immediate; transport document: PSN arithmetic,
// acknowledgement). The RX side (resp_src) sends Write packets of 40 QPs, Go-Back-N and
// selective repeat, many starting just below the 24-bit PSN wrap, a few not ready-to-send and a
// few without receive WQEs, MTU 256 bytes or, for a quarter of them, the configuration's largest
// (4096, boot-25g 1024), each QP's context carrying its MTU code; the context cache
// (resp_ctx), the scatter DMA client (resp_dma) and the ACK and CQE consumers (resp_sink) are
// models with random latency, order and ready. Every
// output is checked against the reference model (resp_model): ACK/NAK/RNR NAK per QP in order,
// placements in order with their bytes, CQEs, the responder's context words after each phase,
// and the counter events. Phases:
//   stream   - in-order packets mixed with gaps (packets skipped, resent later: Go-Back-N
//              from the expected PSN, selective repeat only the missing one), duplicates and
//              packets beyond the selective-repeat window; coalescing count 1, 4, 16 (with a
//              slow ACK consumer and slow context reads) and 0; SLVERR on some write
//              responses (the QP's NAK 0x63, its QP error report, its receive CQEs with status
//              8 and its later packets dropped; re-created by firmware at the phase end); RNR
//              NAKs followed by out-of-sequence packets without a sequence-error NAK (the RNR
//              NAK's episode); each phase ends with every gap repaired and the RQs of the RNR
//              QPs filled;
//   timer    - coalescing count 255, ack-request bits mostly clear, bursts on up to 40 QPs and
//              then silence: an ACK per QP left unacknowledged, not before the programmed time,
//              and immediate ACKs once the 32-entry timer queue is full;
//   invalid  - Send packets made of the expected Write packet (a Write message open, or the
//              offset field not 0): refused with NAK invalid request, PSN kept;
//   refused  - directed refusals of the transport document (Refused requests, steps 2 to 5) on
//              Go-Back-N and selective-repeat QPs of both MTUs, with no message open and with
//              one open: the model's NAK (PSN e, syndrome 0x61 or 0x62, MSN), nothing placed,
//              the expected PSN and open message kept; an out-of-sequence packet while the
//              refused flag is set is discarded without a NAK;
//   reset    - a reset under traffic; the responder then goes on from the context.
// The test fails if a corner case listed in final_check() was never reached.
class responder_test #(
    int DATA_W = 512
) extends omr_test;
    localparam int unsigned NQ = 40;
    localparam int unsigned TIMER = 4000;

    virtual tb_resp_if #(.DATA_W(DATA_W)) vif;
    int unsigned num_qp;
    resp_model model;
    resp_ctx #(DATA_W) ctx;
    resp_dma #(DATA_W) dma;
    resp_src #(DATA_W) src;
    resp_sink #(DATA_W) sink;
    resp_qp qs[$];
    longint unsigned cycle;
    int unsigned n_evt[8];

    function new(virtual omr_clk_if ci, virtual tb_resp_if #(.DATA_W(DATA_W)) vif,
                 int unsigned num_qp);
        super.new("responder_test", ci, 3000000);
        this.vif    = vif;
        this.num_qp = num_qp;
        env         = new("env");
        model       = new("model");
        ctx         = new("ctx", vif);
        dma         = new("dma", vif, model);
        src         = new("src", vif, model);
        sink        = new("sink", vif, model);
        cycle       = 0;
        foreach (n_evt[i]) n_evt[i] = 0;
        build_qps();
    endfunction

    protected function void build_qps();
        int unsigned used[int unsigned];
        for (int unsigned i = 0; i < NQ; i++) begin
            int unsigned q;
            resp_qp      p;
            do q = rng.range(0, num_qp - 1); while (used.exists(q));
            used[q] = 1;
            p = new($sformatf("qp%0d", q), q, 64'h0000_0100_0000_0000 + 64'(q) * 64'h100_0000);
            if (i < 3) p.state = 3'd1;  // initialized, not ready-to-send
            if (i >= 3 && i < 7) p.rq_pi = p.rq_ci;  // no receive WQE: RNR NAKs
            // a quarter of the QPs at the configuration's largest MTU (payloads of many beats)
            if (i % 4 == 3) p.mtu = (DATA_W == 128) ? 1024 : 4096;
            qs.push_back(p);
            model.qps[q] = p;
            ctx.lines[q] = p.line();
        end
    endfunction

    protected task tick();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            ctx.cycle  = cycle;
            dma.cycle  = cycle;
            src.cycle  = cycle;
            sink.cycle = cycle;
            ctx.sample();
            dma.sample();
            src.sample();
            sink.sample();
            if (!vif.rst) for (int b = 0; b < 8; b++) if (vif.evt[b]) n_evt[b]++;
            ctx.drive();
            dma.drive();
            src.drive();
            sink.drive();
        end
    endtask

    // ----- Stimulus -----
    protected function resp_pkt next_pkt(resp_qp q);
        int unsigned        r;
        bit          [23:0] e;
        e = q.epsn;
        r = rng.range(0, 99);
        if (r < 6) begin
            bit [23:0] p;
            p = 24'(e - 24'(rng.range(1, 8)));
            if (q.by_psn.exists(int'(p))) return q.pkt(p);
        end else if (r < 12) begin
            if (24'(q.np - e) < 100) q.np = 24'(q.np + 24'(rng.range(1, 3)));
        end else if (r < 14) begin
            return q.pkt(24'(e + 24'(rng.range(129, 200))));
        end else if (r < 26 && q.np != e) begin
            if (!q.sr) q.np = e;
            else return q.pkt(e);
        end
        q.np++;
        return q.pkt(24'(q.np - 24'd1));
    endfunction

    protected task send(resp_pkt p);
        while (src.todo.size() >= 2) @(posedge clk_vif.clk);
        src.todo.push_back(p);
    endtask

    protected task quiesce(string phase, int unsigned limit = 100000);
        int unsigned quiet;
        int unsigned n;
        quiet = 0;
        n     = 0;
        while (quiet < 100) begin
            @(posedge clk_vif.clk);
            n++;
            if (!src.idle() || !ctx.idle() || !dma.idle() || model.acks_owed() != 0 ||
                model.exp_place.size() != 0 || model.exp_cqe.size() != 0 ||
                model.exp_qperr.size() != 0)
                quiet = 0;
            else quiet++;
            if (n == limit) begin
                omr_log::error("RESP_HANG", $sformatf(
                               {
                                   "%s: not idle after %0d cycles: %0d ACKs, %0d writes, %0d CQEs ",
                                   "owed, source idle %0d"
                               },
                               phase,
                               n,
                               model.acks_owed(),
                               model.exp_place.size(),
                               model.exp_cqe.size(),
                               src.idle()
                               ));
                foreach (model.exp_ack[q]) begin
                    if (model.exp_ack[q].size() != 0) begin
                        omr_log::info("RESP_HANG", $sformatf(
                                      "QP %0d owes psn 0x%06h synd 0x%02h",
                                      q,
                                      model.exp_ack[q][0].psn,
                                      model.exp_ack[q][0].synd
                                      ));
                    end
                end
                return;
            end
        end
    endtask

    protected task set_cfg(int unsigned count, int unsigned timer);
        vif.cfg_count <= 8'(count);
        vif.cfg_timer <= 16'(timer);
        model.cfg_count = count;
        model.cfg_timer = timer;
        @(posedge clk_vif.clk);
    endtask

    // Every gap repaired (the requester resends from the expected PSN), RQs filled
    protected task repair_all(string phase);
        quiesce({phase, " before repair"});
        foreach (qs[i]) begin
            if (qs[i].rq_pi == qs[i].rq_ci) begin
                qs[i].rq_pi                                  = 16'(qs[i].rq_ci + 16'd500);
                ctx.lines[qs[i].qpn][`OMR_CTX_RQ_PI_LSB+:16] = qs[i].rq_pi;
            end
        end
        foreach (qs[i]) begin
            resp_qp      q;
            int unsigned guard;
            q     = qs[i];
            guard = 0;
            if (q.state != `OMR_QPS_RTS || q.rsp_err) continue;
            // a QP whose scatter write fails meanwhile is left as it is (re-created later)
            while (q.epsn != q.next_new && guard < 2000 && !q.rsp_err && !model.hold.exists(
                q.qpn
            )) begin
                send(q.pkt(q.epsn));
                while (!src.idle()) @(posedge clk_vif.clk);
                guard++;
            end
            q.np = q.epsn;
        end
        quiesce({phase, " after repair"});
    endtask

    // The responder's words of each QP's context against the model. A QP whose scatter write
    // failed: rsp_err set, ack_pend and nak_sent not compared (the specification does not give
    // them after the error's NAK)
    protected function void check_context(string phase);
        foreach (qs[i]) begin
            resp_qp          q;
            bit     [1023:0] l;
            bit              pend_ok;
            q = qs[i];
            l = ctx.lines[q.qpn];
            pend_ok = q.rsp_err || (l[`OMR_CTX_ACK_PEND_LSB+:8] == 8'(q.ack_pend) &&
                                    l[`OMR_CTX_NAK_SENT_LSB] == q.nak_sent);
            if (l[`OMR_CTX_RSP_ERR_LSB] != q.rsp_err) begin
                omr_log::error("RESP_CTX_STATE", $sformatf(
                               "%s: QP %0d context rsp_err %0d, expected %0d",
                               phase,
                               q.qpn,
                               l[`OMR_CTX_RSP_ERR_LSB],
                               q.rsp_err
                               ));
            end
            if (l[`OMR_CTX_EPSN_LSB+:24] != q.epsn || l[`OMR_CTX_RMSN_LSB+:24] != q.rmsn ||
                l[`OMR_CTX_RQ_CI_LSB+:16] != q.rq_ci || !pend_ok ||
                l[`OMR_CTX_SR_BITMAP_LSB+:128] != q.bitmap) begin
                omr_log::error("RESP_CTX_STATE", $sformatf(
                               {
                                   "%s: QP %0d context epsn %06h rmsn %06h rq_ci %0d ack_pend %0d ",
                                   "nak_sent %0d bitmap %032h; expected %06h %06h %0d %0d %0d %032h"
                               },
                               phase,
                               q.qpn,
                               l[`OMR_CTX_EPSN_LSB+:24],
                               l[`OMR_CTX_RMSN_LSB+:24],
                               l[`OMR_CTX_RQ_CI_LSB+:16],
                               l[`OMR_CTX_ACK_PEND_LSB+:8],
                               l[`OMR_CTX_NAK_SENT_LSB],
                               l[`OMR_CTX_SR_BITMAP_LSB+:128],
                               q.epsn,
                               q.rmsn,
                               q.rq_ci,
                               q.ack_pend,
                               q.nak_sent,
                               q.bitmap
                               ));
            end
        end
    endfunction

    // The open message of each QP's context (word 12) against the model: its state, the
    // refused flag, and the bytes received where a Write message is open or none is
    protected function void check_msg_state(string phase);
        foreach (qs[i]) begin
            resp_qp          q;
            bit     [1023:0] l;
            bit              off_ok;
            q = qs[i];
            l = ctx.lines[q.qpn];
            if (q.rsp_err) continue;  // its open message is not given after the error
            off_ok = (q.msg_state == `OMR_MSG_RESYNC) || l[`OMR_CTX_RECV_OFF_LSB+:32] == q.recv_off;
            if (l[`OMR_CTX_MSG_STATE_LSB+:2] != q.msg_state ||
                l[`OMR_CTX_REFUSED_LSB] != q.refused || !off_ok) begin
                omr_log::error("RESP_CTX_MSG", $sformatf(
                               {
                                   "%s: QP %0d context msg_state %0d refused %0d recv_off %0d; ",
                                   "expected %0d %0d %0d"
                               },
                               phase,
                               q.qpn,
                               l[`OMR_CTX_MSG_STATE_LSB+:2],
                               l[`OMR_CTX_REFUSED_LSB],
                               l[`OMR_CTX_RECV_OFF_LSB+:32],
                               q.msg_state,
                               q.refused,
                               q.recv_off
                               ));
            end
        end
    endfunction

    // A QP's MTU changes only between messages (close_messages first); the context's word 0
    // carries the new code, as firmware would write it
    protected function void set_mtu(resp_qp q, int unsigned mtu);
        q.mtu                                 = mtu;
        ctx.lines[q.qpn][`OMR_CTX_MTU_LSB+:3] = q.mtu_code();
    endfunction

    // Every message being generated is finished (its remaining packets generated, each asking
    // for an ACK, and sent in order by repair_all), so that no message is open afterwards
    protected task close_messages(string phase);
        foreach (qs[i]) begin
            while (qs[i].in_msg && !qs[i].rsp_err) begin
                resp_pkt p;
                p         = qs[i].pkt(qs[i].next_new);
                p.ack_req = 1'b1;
            end
        end
        repair_all(phase);
    endtask

    protected function resp_pkt directed_pkt(resp_qp q, bit [7:0] op, int unsigned len,
                                             longint unsigned msg_len, longint unsigned raddr);
        resp_pkt p;
        p             = new();
        p.qpn         = q.qpn;
        p.psn         = q.epsn;
        p.opcode      = op;
        p.payload_len = len;
        p.msg_len     = 32'(msg_len);
        p.raddr       = raddr;
        p.ack_req     = 1'b1;
        p.key         = rng.next32();
        p.imm         = rng.next32();
        p.msn         = 24'(rng.next32());
        p.payload     = new[len];
        foreach (p.payload[i]) p.payload[i] = rng.next8();
        return p;
    endfunction

    // One directed packet at the expected PSN that the transport document's step refuses: the
    // model answers it with the step's NAK and places nothing (the DMA and ACK checkers compare)
    protected task refuse(resp_qp q, resp_pkt p, int unsigned step, string what);
        int unsigned        n0;
        bit          [23:0] e0;
        n0 = model.n_refused[step];
        e0 = q.epsn;
        send(p);
        quiesce({"refused: ", what});
        if (model.n_refused[step] != n0 + 1 || q.epsn != e0) begin
            omr_log::error("RESP_REFUSE_CASE", $sformatf(
                           "QP %0d %s: the model did not refuse it at step %0d", q.qpn, what, step
                           ));
        end
    endtask

    protected task refusals_on(resp_qp q);
        longint unsigned a;
        int unsigned     m;
        m = q.mtu;
        a = q.region + 64'h1000;
        // no message open
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_MIDDLE, m, 4 * m, a), 2, "middle, none open");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_LAST, 10, 10, a), 2, "last, none open");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_ONLY, m + 1, m + 1, a), 3, "only over the MTU");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_FIRST, m - 8, 4 * m, a), 3, "first short");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_ONLY, 20, 21, a), 4, "only, length 21");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_FIRST, m, 64'h8000_0001, a), 4, "length 2^31+1");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_FIRST, m, m - 1, a), 4, "first, length MTU-1");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_ONLY_IMM, 64, 64, 64'h0001_0000_0000_0000 | a), 5,
               "address bit 48");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_ONLY, 64, 64, 64'h0000_FFFF_FFFF_FFE0), 5,
               "address past 2^48");
        // refused flag set: an out-of-sequence packet is discarded without a NAK (also under
        // selective repeat), then the expected packets are accepted and clear the flag
        begin
            resp_pkt p1;
            p1 = q.pkt(24'(q.epsn + 24'd1));
            send(p1);
            quiesce("refused: out of sequence while refused");
            if (q.bitmap != '0) omr_log::error("RESP_REFUSE_CASE", "bitmap set while refused");
            send(q.pkt(q.epsn));
            send(p1);
            quiesce("refused: accepted after refusals");
        end
        // a message open (the generator's first or middle packets accepted)
        while (!q.in_msg || q.epsn != q.next_new) begin
            send(q.pkt(q.epsn));
            quiesce("refused: open a message");
        end
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_ONLY, 10, 10, a), 2, "only, message open");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_FIRST, m, 4 * m, a), 2, "first, message open");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_LAST, 4, q.msg_off + 5, a), 4, "last, r+4 != L");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_MIDDLE, m, q.msg_off + m - 1, a), 4,
               "middle, r+MTU > L");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_LAST, m + 1, q.msg_off + m + 1, a), 3,
               "last over the MTU");
        refuse(q, directed_pkt(q, `OMR_OP_WRITE_LAST, 16, q.msg_off + 16, 64'hFFFF_0000_0000_0000),
               5, "last, address bits 63:48");
        check_msg_state("refused, message open");
        close_messages("refused: message closed");
    endtask

    // Directed refusals on one QP of each kind (Go-Back-N or selective repeat, small or large
    // MTU), ready-to-send with receive WQEs
    protected task phase_refused();
        bit done[4];
        close_messages("refused: start");
        foreach (done[k]) done[k] = 1'b0;
        foreach (qs[i]) begin
            int unsigned k;
            if (i < 7 || qs[i].state != `OMR_QPS_RTS) continue;
            k = {qs[i].sr, qs[i].mtu != 256};
            if (done[k]) continue;
            done[k] = 1'b1;
            refusals_on(qs[i]);
        end
        check_context("refused");
        check_msg_state("refused");
    endtask

    // Firmware re-creates every QP whose scatter write failed (transport document, Send and
    // receive WQEs: the QP's packets are dropped until then), with the responder idle
    protected function void recreate_failed(string phase);
        foreach (qs[i]) begin
            if (!qs[i].rsp_err) continue;
            omr_log::info("RESP_RECREATE", $sformatf("%s: QP %0d re-created", phase, qs[i].qpn));
            qs[i].recreate();
            ctx.lines[qs[i].qpn] = qs[i].line();
        end
    endfunction

    protected task phase_stream(int unsigned count, int unsigned n);
        string ph;
        ph = $sformatf("stream count %0d", count);
        set_cfg(count, 0);
        dma.err_pct = 3;
        for (int unsigned i = 0; i < n; i++) begin
            resp_qp q;
            q = qs[rng.range(0, qs.size()-1)];
            send(next_pkt(q));
        end
        dma.err_pct = 0;
        repair_all(ph);
        check_context(ph);
        check_msg_state(ph);
        recreate_failed(ph);
        omr_log::info("RESP_PHASE", $sformatf("%s: done at cycle %0d", ph, cycle));
    endtask

    // Send requests at the expected PSN: NAK invalid request, the expected PSN stays (the packet
    // then becomes the Write it was and is sent again). Read requests are served (Transport,
    // RDMA Read) and are checked by the top-level Read tests, not here.
    protected task phase_invalid();
        int unsigned n;
        n = 0;
        foreach (qs[i]) begin
            resp_pkt           p;
            bit          [7:0] op;
            int unsigned       len;
            if (qs[i].state != `OMR_QPS_RTS || n == 8) continue;
            qs[i].np = qs[i].epsn;
            p        = qs[i].pkt(qs[i].np);
            op       = p.opcode;
            len      = p.payload_len;
            p.opcode = `OMR_OP_SEND_ONLY;
            send(p);
            quiesce("invalid request");
            p.opcode      = op;
            p.payload_len = len;
            n++;
        end
        repair_all("invalid request");
        check_context("invalid request");
    endtask

    // A reset under traffic: afterwards the responder goes on from what the context holds
    protected task phase_reset(int unsigned n);
        set_cfg(4, 0);
        fork
            begin
                for (int unsigned i = 0; i < n; i++) begin
                    resp_qp q;
                    q = qs[rng.range(0, qs.size()-1)];
                    send(next_pkt(q));
                end
            end
            begin
                repeat (rng.range(300, 1500)) @(posedge clk_vif.clk);
                omr_log::info("RESP_PHASE", $sformatf("reset under traffic at cycle %0d", cycle));
                clk_vif.pulse_reset(rng.range(2, 10));
                // the cycle reset ends: context writes of the old slots are all in
                @(posedge clk_vif.clk);
                model.resync(ctx.lines, n_evt);
                dma.n_err = n_evt[7];
            end
        join
        repair_all("reset");
        check_context("reset");
        check_msg_state("reset");
    endtask

    protected task phase_timer(int unsigned rounds);
        int unsigned mtu[$];
        // small packets, so that a burst stays far shorter than the timer: every QP at MTU 256
        // from a message boundary on, its context with it
        close_messages("timer start");
        foreach (qs[i]) begin
            qs[i].ack_last_pct  = 20;
            qs[i].ack_other_pct = 0;
            mtu.push_back(qs[i].mtu);
            set_mtu(qs[i], 256);
        end
        set_cfg(255, TIMER);
        // Every QP acknowledged (no pending count left from earlier phases), then one packet
        // on every QP in one burst: more QPs arm the timer than its queue holds
        foreach (qs[i]) begin
            resp_pkt p;
            qs[i].np = qs[i].epsn;
            p        = qs[i].pkt(qs[i].np);
            qs[i].np++;
            p.ack_req = 1'b1;
            send(p);
        end
        quiesce("timer clear");
        foreach (qs[i]) begin
            resp_pkt p;
            p = qs[i].pkt(qs[i].np);
            qs[i].np++;
            p.ack_req = 1'b0;
            send(p);
        end
        while (!src.idle()) @(posedge clk_vif.clk);
        model.expire_timers();
        repeat (TIMER) @(posedge clk_vif.clk);
        quiesce("timer queue full");
        for (int unsigned r = 0; r < rounds; r++) begin
            int unsigned     burst;
            longint unsigned t0;
            burst = rng.range(20, 70);
            foreach (qs[i]) qs[i].np = qs[i].epsn;
            t0 = cycle;
            // in order only (no gaps), and far shorter than the timer, so that no entry
            // expires before the burst is over
            for (int unsigned i = 0; i < burst; i++) begin
                resp_qp q;
                q = qs[rng.range(0, qs.size()-1)];
                send(q.pkt(q.np));
                q.np++;
            end
            while (!src.idle()) @(posedge clk_vif.clk);
            if (cycle - t0 > TIMER / 2) begin
                omr_log::error("RESP_TIMER_BURST", $sformatf(
                               {
                                   "burst of %0d packets took %0d cycles, too long for ",
                                   "the %0d-cycle ",
                                   "timer"
                               },
                               burst,
                               cycle - t0,
                               TIMER
                               ));
            end
            model.expire_timers();
            repeat (TIMER) @(posedge clk_vif.clk);
            quiesce($sformatf("timer round %0d", r));
        end
        check_context("timer");
        close_messages("timer end");
        foreach (qs[i]) begin
            qs[i].ack_last_pct  = 100;
            qs[i].ack_other_pct = 10;
            set_mtu(qs[i], mtu[i]);
        end
        set_cfg(1, 0);
    endtask

    virtual task body();
        fork
            tick();
        join_none
        vif.cfg_count <= 8'd1;
        vif.cfg_timer <= 16'd0;
        while (clk_vif.rst !== 1'b1) @(posedge clk_vif.clk);
        while (clk_vif.rst !== 1'b0) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
        phase_stream(1, 1000);
        phase_stream(4, 1000);
        phase_timer(4);
        phase_invalid();
        phase_refused();
        // ACK consumer and context cache slow: the ACK FIFO fills, slots wait for context
        sink.ack_ready_pct = 5;
        ctx.lat_min        = 40;
        ctx.lat_max        = 150;
        phase_stream(16, 300);
        sink.ack_ready_pct = 80;
        ctx.lat_min        = 2;
        ctx.lat_max        = 30;
        phase_stream(0, 400);
        phase_reset(600);
    endtask

    virtual function void final_check();
        string names[8] = '{
            "accepted",
            "duplicate",
            "out of sequence",
            "ACK",
            "NAK",
            "RNR NAK",
            "QP_STATE drop",
            "write error"
        };
        int unsigned exp7;
        exp7 = dma.n_err;
        for (int b = 0; b < 8; b++) begin
            int unsigned e;
            e = (b == 7) ? exp7 : model.n_evt[b];
            $display("MEASURE resp events: %s %0d (model %0d)", names[b], n_evt[b], e);
            if (n_evt[b] != e) begin
                omr_log::error("RESP_EVT", $sformatf(
                               "event %0d (%s) counted %0d, expected %0d", b, names[b], n_evt[b], e
                               ));
            end
            if (e == 0) begin
                omr_log::error("RESP_NOT_REACHED", $sformatf("no %s event was produced", names[b]));
            end
        end
        $display(
            "%s",
            $sformatf(
                {"MEASURE resp: %0d headers, %0d ACK/NAKs, %0d CQEs, %0d writes (%0d bytes), %0d ",
                 "context reads answered out of order, %0d PSN wraps, %0d gap-fill ACKs, ",
                 "%0d timer ",
                 "ACKs (at most %0d cycles past the deadline), %0d immediate ACKs with the timer ",
                 "queue full, %0d selective-repeat placements across the wrap"}, src.n_hdr,
                    sink.n_ack, sink.n_cqe, dma.n_total, dma.n_placed_bytes, ctx.n_ooo,
                    model.n_wraps, model.n_gap_fill_acks, model.n_timer_acks, sink.max_timer_late,
                    model.n_timer_full, model.n_sr_wrap));
        $display("%s", $sformatf(
                           {"MEASURE resp refusals (model): opcode %0d, sequence %0d, MTU %0d, ",
                            "length %0d, address %0d"}, model.n_refused[1], model.n_refused[2],
                               model.n_refused[3], model.n_refused[4], model.n_refused[5]));
        $display("%s", $sformatf(
                           {"MEASURE resp scatter errors (model): %0d QPs failed, %0d packets ",
                            "dropped after, %0d CQEs with status 8 (%0d required), %0d ",
                            "errors not given, %0d packets held back; %0d out-of-sequence ",
                            "packets in RNR NAK episodes"}, model.n_scatter_err, model.n_err_drops,
                               sink.n_cqe_err, model.n_cqe_err_must, dma.n_err_cancel, src.n_held,
                               model.n_rnr_quiet));
        if (sink.n_qperr != model.n_scatter_err || model.exp_qperr.size() != 0) begin
            omr_log::error(
                "RESP_QPERR", $sformatf(
                "%0d QP error reports for %0d scatter errors", sink.n_qperr, model.n_scatter_err));
        end
        if (model.n_scatter_err == 0 || model.n_err_drops == 0 || model.n_cqe_err_must == 0 ||
            model.n_rnr_quiet == 0) begin
            omr_log::error("RESP_NOT_REACHED",
                           "a scatter-error or RNR-episode case was not reached");
        end
        if (model.n_wraps == 0 || model.n_gap_fill_acks == 0 || model.n_timer_acks == 0 ||
            model.n_timer_full == 0 || model.n_sr_wrap == 0 || sink.n_cqe == 0 ||
            model.n_invalid == 0 || model.n_refused[2] == 0 || model.n_refused[3] == 0 ||
            model.n_refused[4] == 0 || model.n_refused[5] == 0) begin
            omr_log::error("RESP_NOT_REACHED", "a listed corner case was never reached");
        end
    endfunction
endclass
