// retx_arm_lost: the retransmit timer must run while any packet the segmenter has handed out is
// unacknowledged (Transport, "Retransmission": the timer is armed while packets are
// outstanding; Retransmit timer wheel: a check stops the timer only when the window is empty,
// the QP is in error or has no timer). The victim pair A.8 to B.24 (MTU 1,024, Go-Back-N) has
// timeout code +timeout (5: 16 ticks) at RETX_TICK 32; a second pair A.9 to B.25 loads the
// same path. Each of +rounds (3) rounds posts +wqes (10) Writes of 1 to 3,072 bytes on each pair
// and rings them; after +lead (random 300 to 1,500) cycles the link drops every frame from B to
// A for +hold (6,000) cycles (the ACKs of the packets in flight are lost), then runs again;
// with +disable=1 A's CTRL.enable is also cleared for the hold (no scheduling decision, so that
// the turns of both pairs start again together when it is set).
// Expected: every WQE completes (the lost ACKs recovered by a timeout and a replay) within
// +wait_t (8) timeouts after the link came back. A WQE of the victim left incomplete is reported
// with its context (debug window: next_psn, una_psn, word 15 timer state). The run fails unless
// a timer check of the victim came right after an arm of the victim (the wheel handed the QP to
// the ACK handling within 256 cycles after a turn of the QP ended: the case the timer check
// must get right) in at least one round of the run.
class retx_arm_lost_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK
    localparam bit [31:0] REG_CTRL = 32'h0000_0010;  // Registers document, CTRL

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("retx_arm_lost", vifs, 1000000);
        frame_sequence = 1'b0;
        e.enable_retx();
    endfunction

    function longint unsigned hits(int unsigned qpn);
        if (!omr_tb_probe_pkg::arm_fire_hits.exists(qpn)) return 0;
        return omr_tb_probe_pkg::arm_fire_hits[qpn];
    endfunction

    virtual task body();
        omr_fw_cq                         cq;
        omr_fw_qp                         q      [2];
        omr_ref_msg                       ms     [$];
        bit              [`OMR_CTX_W-1:0] line;
        longint unsigned                  t_out;
        longint unsigned                  h0;
        int unsigned                      tick;
        int unsigned                      rounds;
        int unsigned                      t;
        int unsigned                      n_open;
        bit                               dis;
        dis    = plusarg_int("disable", 0) != 0;
        tick   = 32;
        rounds = plusarg_int("rounds", 3);
        e.bring_up();
        if (!omr_tb_probe_pkg::arm_fire_on)
            omr_log::error("RETX_PROBE", "the timer wheel's arm/fire probe is not bound");
        e.fw_a.wr(REG_RETX_TICK, 32'(tick));
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        for (int i = 0; i < 2; i++) begin
            q[i]              = e.new_pair(8 + i, 24 + i, `OMR_MTU_1024, 1'b0);
            q[i].scq          = 0;
            q[i].rcq          = 0;
            q[i].peer.scq     = 1;
            q[i].peer.rcq     = 1;
            q[i].timeout      = 5'(plusarg_int("timeout", 5));
            q[i].peer.timeout = q[i].timeout;
            q[i].retry_limit  = 3'd7;
            e.create_pair(q[i]);
        end
        t_out = (longint'(1) << (q[0].timeout - 1)) * tick;
        h0    = hits(8);
        for (int unsigned r = 0; r < rounds; r++) begin
            ms.delete();
            for (int unsigned j = 0; j < plusarg_int("wqes", 10); j++) begin
                foreach (q[i]) begin
                    omr_fw_wqe  w;
                    omr_ref_msg m;
                    w          = e.make_write(q[i], rng.range(1, 3072), rng.range(1, 3), 1'b0);
                    w.signaled = 1'b1;
                    e.post_write(q[i], w, m, 1'b0);
                    if (i == 0) ms.push_back(m);
                end
            end
            foreach (q[i]) e.ring(q[i]);
            e.wait_cycles(plusarg_int("lead", rng.range(300, 1500)));
            e.link.set_enabled(OMR_LINK_B2A, 1'b0);
            if (dis) e.fw_a.wr(REG_CTRL, 32'h0);
            e.wait_cycles(plusarg_int("hold", 6000));
            if (dis) e.fw_a.wr(REG_CTRL, 32'h1);
            e.link.set_enabled(OMR_LINK_B2A, 1'b1);
            t = 0;
            do begin
                e.wait_cycles(64);
                t += 64;
                n_open = 0;
                foreach (ms[i]) if (!ms[i].complete()) n_open++;
            end while (n_open != 0 && t < plusarg_int(
                "wait_t", 8
            ) * t_out + 4000);
            if (n_open != 0) begin
                e.fw_a.read_ctx(8, line);
                omr_log::error("RETX_TIMER_STOPPED", $sformatf(
                               {
                                   "round %0d: %0d of the victim's %0d WQEs not completed %0d cycles ",
                                   "after the link came back (timeout %0d cycles): QP A.8 next_psn ",
                                   "0x%06h, una_psn 0x%06h, timer state %0d (0 idle): a timer check ",
                                   "stopped the timer while the segmenter's packets were outstanding"
                               },
                               r,
                               n_open,
                               ms.size(),
                               t,
                               t_out,
                               line[`OMR_CTX_NPSN_LSB+:24],
                               line[`OMR_CTX_UNA_PSN_LSB+:24],
                               line[`OMR_CTX_TMR_ST_LSB+:2]
                               ));
                final_check();
                finish();
                return;
            end
            omr_log::info("TEST", $sformatf(
                          "round %0d: every WQE completed %0d cycles after the link came back", r, t
                          ));
        end
        omr_log::info("TEST", $sformatf("timer checks of A.8 right after its arm: %0d", hits(8) - h0
                      ));
        if (hits(8) == h0)
            omr_log::error(
                "RETX_NOT_REACHED", $sformatf(
                "no timer check of QP A.8 within 256 cycles after its arm in %0d rounds", rounds));
        e.wait_done();
    endtask
endclass
