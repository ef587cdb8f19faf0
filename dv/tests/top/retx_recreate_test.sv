// retx_recreate: the retransmit timer of a QP created again while its earlier life's timer runs,
// with instance B as the requester (rx_inject_err_test: its requests reach no peer, so no ACK
// ever comes). Rule: Retransmit timer wheel document, "When it fires": a timeout of T = 2^k
// ticks (k = timeout code - 1, k <= LINK_K) comes between T and T + 1 ticks after the arm that
// started it; Data structures document, QP context: a QP created again starts with word 15
// zero, so nothing of its earlier life's timer may time out its new packets.
// Scenario: RETX_TICK 64 cycles, timeout code 5 (T = 16 ticks = 1,024 cycles), MTU 256,
// Go-Back-N. Control: a fresh QP (QPN 30, initial PSN 0x000200) sends one 64-byte Write. Case
// created again: QP 31 sends one Write at 0x000200 (its timer armed); 200 cycles after that
// frame firmware writes word 0 with the reset state and creates the QP again (new rings,
// initial PSN 0x000800), and 500 cycles later posts one Write of the new life. In both cases
// the Write's first resend must come no earlier than T less one tick after its first send
// (the frame is seen at B's MAC up to tens of cycles after the arm), and within 3,000 cycles.
class retx_recreate_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK
    localparam int unsigned TICK = 64;
    localparam bit [4:0] TIMEOUT_CODE = 5'd5;
    localparam int unsigned TIMEOUT = TICK * (1 << (TIMEOUT_CODE - 1));
    localparam bit [23:0] OLD_PSN = 24'h00_0200;
    localparam bit [23:0] NEW_PSN = 24'h00_0800;

    longint unsigned cyc;  // core_clk cycles since the collection started
    longint unsigned stamp[$];  // cycle at which each frame of got[] was taken

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("retx_recreate", vifs, 2000000);
    endfunction

    // A signaled 64-byte Write WQE of q (one SGE, a source buffer per QP).
    function omr_fw_wqe wr_wqe(omr_fw_qp q);
        omr_fw_wqe w;
        w = new();
        w.add_sge(64'h0000_0500_0000 + 64'(q.qpn) * 4096, 64);
        w.length   = 64;
        w.raddr    = 64'h0000_0600_0000;
        w.signaled = 1'b1;
        return w;
    endfunction

    // Cycle stamps of B's request frames to q's peer with PSN psn, from got[from] on (frames
    // already stamped).
    function void sends_of(omr_fw_qp q, bit [23:0] psn, int from, ref longint unsigned t[$]);
        t.delete();
        for (int i = from; i < stamp.size(); i++)
        if (got[i].ok && !got[i].is_ack() && got[i].dqpn == 24'(q.qpn + 7) && got[i].psn == psn)
            t.push_back(stamp[i]);
    endfunction

    // Create q (new rings, whole line in init, then word 0 ready-to-send) with the test's
    // timeout code and initial PSN psn.
    task create(omr_fw_qp q, bit [23:0] psn);
        q.timeout     = TIMEOUT_CODE;
        q.retry_limit = 3'd7;
        q.init_psn    = psn;
        e.fw_b.create_qp(q, 1'b1, 1'b1);
        qps[q.qpn] = q;
    endtask

    // Post one Write WQE on q, ring, and wait up to timeout cycles for its first frame (PSN
    // psn); its cycle stamp, or 0 when it was not sent.
    task send_write(omr_fw_qp q, bit [23:0] psn, int unsigned timeout, output longint unsigned t0,
                    output int from);
        longint unsigned t [$];
        int unsigned     w;
        from = got.size();
        e.fw_b.post_send(q, wr_wqe(q));
        e.fw_b.ring_sq(q);
        w = 0;
        sends_of(q, psn, from, t);
        while (t.size() == 0 && w < timeout) begin
            e.wait_cycles(4);
            w += 4;
            sends_of(q, psn, from, t);
        end
        t0 = (t.size() > 0) ? t[0] : 0;
    endtask

    // One case: the Write of the new life (recreate) or of a fresh QP, and its first resend.
    task one(int unsigned qpn, bit recreate);
        omr_fw_qp               q;
        longint unsigned        t    [$];
        longint unsigned        t0;
        longint unsigned        gap;
        string                  what;
        int                     from;
        bit              [23:0] psn;
        what = $sformatf("QP %0d (fresh)", qpn);
        if (recreate) what = $sformatf("QP %0d (created again)", qpn);
        q           = new("B", qpn);
        q.dmac      = PEER_MAC;
        q.dip       = PEER_IP;
        q.rqpn      = 24'(qpn + 7);
        q.init_epsn = 24'h00_0100;
        q.rcq       = 1;
        q.scq       = 1;
        q.retx_mode = `OMR_RETX_GBN;
        q.mtu_code  = `OMR_MTU_256;
        create(q, OLD_PSN);
        psn = OLD_PSN;
        if (recreate) begin
            send_write(q, OLD_PSN, 3000, t0, from);
            if (t0 == 0) begin
                omr_log::error(
                    "RECREATE_TMR", $sformatf(
                    "%s: its earlier life's Write at PSN 0x%06h was not sent", what, OLD_PSN));
                return;
            end
            e.wait_cycles(200);
            e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
            create(q, NEW_PSN);
            omr_log::info("RECREATE_TMR", $sformatf(
                          "%s: earlier life's Write sent at cycle %0d, created again by cycle %0d",
                          what,
                          t0,
                          cyc
                          ));
            e.wait_cycles(500);
            psn = NEW_PSN;
        end
        send_write(q, psn, 3000, t0, from);
        e.wait_cycles(3000);
        sends_of(q, psn, from, t);
        if (t.size() < 2) begin
            omr_log::error("RECREATE_TMR", $sformatf(
                           "%s: %0d sends of its Write at PSN 0x%06h in 3,000 cycles, expected 2",
                           what,
                           t.size(),
                           psn
                           ));
            return;
        end
        gap = t[1] - t[0];
        omr_log::info("RECREATE_TMR", $sformatf(
                      "%s: Write at PSN 0x%06h sent at cycle %0d, resent at %0d (%0d cycles)",
                      what,
                      psn,
                      t[0],
                      t[1],
                      gap
                      ));
        if (gap < TIMEOUT - TICK)
            omr_log::error("RECREATE_TMR", $sformatf(
                           "%s: Write at PSN 0x%06h resent %0d cycles after its first send, %s",
                           what,
                           psn,
                           gap,
                           $sformatf(
                               "before its timeout of %0d cycles", TIMEOUT
                           )
                           ));
    endtask

    virtual task body();
        setup();
        start_collect();
        fork
            forever begin
                e.wait_cycles(1);
                cyc++;
                while (stamp.size() < got.size()) stamp.push_back(cyc);
            end
        join_none
        e.fw_b.wr(REG_RETX_TICK, 32'(TICK));
        one(30, 1'b0);
        one(31, 1'b1);
    endtask
endclass
