// retx_random: requester retransmission under the link model's impairments (Transport, "PSN
// arithmetic" and "Retransmission"; Architecture, "Streams between units": timer wheel, ACK
// handling decisions, segmenter replay). Random Writes and Writes with immediate in both
// directions over many QP pairs (write_random's attributes: MTUs, PSNs near 2^24, classes,
// bursts, tags), the policy of every pair from +policy (gbn: word 0 retx_mode 0, sr: 1, mix:
// random), with random drops, corruptions (past the UDP header, so each drop's reason is known),
// duplicates and reorders of request frames (+drop_ppm, +corrupt_ppm, +dup_ppm, +reorder_ppm) and
// drops and duplicates of ACK frames (+ack_drop_ppm) in both directions. Every QP has timeout
// code +timeout and retry limit 7. The scoreboard accepts resends (each compared byte for byte
// with its PSN's prediction; a new PSN only in order) and expects full delivery, byte-exact
// memory and every CQE exactly once; the responder model follows the delivered frames, so the
// responders' NAKs, duplicate ACKs and counters are checked against it. The MSN of the ACKs of
// selective-repeat pairs is not judged (messages placed out of order; as write_random).
// Corner cases that the run must reach when asked (it fails otherwise):
// - +need_race=1: an ACK arriving at the ACK handling in the cycle its QP's timer fires (the
//   ACK/timer race probe, omr_tb_probes.sv); timeouts are short (+timeout) and the B to A
//   direction may be delayed (+lat, mac_clk cycles) so that timers fire while ACKs arrive.
//   Directed stimulus for it: after the random traffic, a race phase sets A's RETX_TICK to 4
//   cycles (Registers) and runs +race_msgs one-packet Writes over four more loss-free pairs
//   (A.28..31 to B.52..55, default timeout code, +race_inflight in flight), so that A's timer
//   wheel hands each of those QPs to the ACK handling every few tens of cycles while each of
//   their messages brings an ACK; then RETX_TICK returns to its reset value; +race_stop=N
//   ends the phase's posting once the race has been reached N times (the Writes posted
//   complete and are checked; 0, the default, posts all +race_msgs);
// - +need_wrap=1: a PSN wrap inside a selective-repeat window with a loss inside it: one more
//   selective-repeat pair (A.9 to B.11, MTU 256, initial PSN 0xFFFFF0, no random impairments,
//   timeout code +wrap_timeout) sends a 32-packet Write whose packet at PSN 0xFFFFFE is dropped
//   by a targeted rule; reached when the resend of 0xFFFFFE is seen while the QP's newest new
//   PSN is past the wrap; the QP must resend exactly that one packet (selective repeat) and
//   the message completes byte-exact.
class retx_random_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("retx_random", vifs, 20000000);
    endfunction

    int unsigned timeout_code;
    int policy_sr;
    omr_fw_qp wrap_q;

    virtual function void pair_hook(omr_fw_qp q);
        q.timeout          = 5'(timeout_code);
        q.peer.timeout     = 5'(timeout_code);
        q.retry_limit      = 3'd7;
        q.peer.retry_limit = 3'd7;
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps      [$];
        omr_fw_qp    req      [$];
        string       policy;
        int          sr_mode;
        int unsigned drop;
        int unsigned corrupt;
        int unsigned dup;
        int unsigned reorder;
        int unsigned ack_drop;
        if (!$value$plusargs("policy=%s", policy)) policy = "mix";
        sr_mode      = (policy == "gbn") ? 0 : (policy == "sr") ? 1 : -1;
        policy_sr    = sr_mode;
        timeout_code = plusarg_int("timeout", 2);
        drop         = plusarg_int("drop_ppm", 10000);
        corrupt      = plusarg_int("corrupt_ppm", 5000);
        dup          = plusarg_int("dup_ppm", 5000);
        reorder      = plusarg_int("reorder_ppm", 10000);
        ack_drop     = plusarg_int("ack_drop_ppm", 20000);
        e.enable_retx();
        e.link.corrupt_min_offset = 46;
        e.bring_up();
        for (int c = 0; c < 4; c++) begin
            e.create_cq("A", c, 12, cq);
            e.create_cq("B", c + 4, 12, cq);
        end
        pair_hook_on = 1'b1;
        make_pairs(plusarg_int("qps", 8), 16, 40, 0, 4, qps, 1'b1, 3, 1, 16, 4, sr_mode);
        pair_hook_on = 1'b0;
        foreach (qps[i]) begin
            req.push_back(qps[i]);
            if (i % 2 == 0) req.push_back(qps[i].peer);
            e.link.loss_ok[0][qps[i].peer.qpn]    = 1'b1;
            e.link.reorder_ok[0][qps[i].peer.qpn] = 1'b1;
            e.link.loss_ok[1][qps[i].qpn]         = 1'b1;
            e.link.reorder_ok[1][qps[i].qpn]      = 1'b1;
            e.link.ack_ok[0][qps[i].peer.qpn]     = 1'b1;
            e.link.ack_ok[1][qps[i].qpn]          = 1'b1;
            // selective repeat places out of order: the ACK's MSN is then not judged (as in
            // write_random's reordered pair)
            if (qps[i].retx_mode) begin
                e.sb.no_msn_check[$sformatf("A.%0d", qps[i].qpn)]      = 1'b1;
                e.sb.no_msn_check[$sformatf("B.%0d", qps[i].peer.qpn)] = 1'b1;
            end
        end
        if (plusarg_int("need_wrap", 0) != 0) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            wrap_q             = e.new_pair(9, 11, `OMR_MTU_256, 1'b1);
            wrap_q.init_psn    = 24'hFF_FFF0;
            wrap_q.scq         = 1;
            wrap_q.rcq         = 1;
            wrap_q.peer.scq    = 5;
            wrap_q.peer.rcq    = 5;
            wrap_q.timeout     = 5'(plusarg_int("wrap_timeout", 4));
            wrap_q.retry_limit = 3'd7;
            e.create_pair(wrap_q);
            e.link.add_rule(OMR_LINK_A2B, 11, 24'hFF_FFFE, OMR_LINK_DROP);
            e.sb.no_msn_check["A.9"] = 1'b1;
            w                        = e.make_write(wrap_q, 32 * 256, 3, 1'b0);
            e.post_write(wrap_q, w, m);
        end
        e.link.set_rates(OMR_LINK_A2B, drop, dup, reorder, corrupt);
        e.link.set_rates(OMR_LINK_B2A, drop, dup, reorder, corrupt);
        e.link.ack_drop_ppm      = ack_drop;
        // +lat: delivery latency of the B to A direction (mac_clk cycles), so that A's ACKs
        // arrive near their QPs' timeouts (the ACK/timer race)
        e.link.latency_cycles[1] = plusarg_int("lat", 0);
        random_traffic(req, plusarg_int("msgs", 150), plusarg_int("max_len", 65536), plusarg_int(
                       "max_sge", 16), plusarg_int("inflight", 32), 30);
        if (plusarg_int("need_race", 0) != 0) race_phase();
        e.wait_done();
    endtask

    // Directed stimulus for the ACK/timer race (header above)
    task race_phase();
        omr_fw_qp               rq              [$];
        bit              [31:0] tick0;
        longint unsigned        race_stop;
        bit                     race_watch_done;
        e.wait_done();
        make_pairs(4, 28, 52, 0, 4, rq, 1'b0, 3, 1, 16, 1, (policy_sr < 0) ? 0 : policy_sr);
        e.fw("A").rd(32'h0000_0068, tick0);
        e.fw("A").wr(32'h0000_0068, 32'd4);
        race_stop       = plusarg_int("race_stop", 0);
        race_watch_done = 1'b0;
        if (race_stop != 0)
            fork
                begin
                    while (omr_tb_probe_pkg::race_hits < race_stop && !race_watch_done)
                    e.wait_cycles(64);
                    if (!race_watch_done) stop_traffic = 1'b1;
                end
            join_none
        random_traffic(rq, plusarg_int("race_msgs", 600), 256, 1, plusarg_int("race_inflight", 8),
                       0);
        race_watch_done = 1'b1;
        stop_traffic    = 1'b0;
        e.wait_done();
        e.fw("A").wr(32'h0000_0068, tick0);
        omr_log::info("RETX", $sformatf(
                      "race phase done: %0d ACK/timer race hits so far", omr_tb_probe_pkg::race_hits
                      ));
    endtask

    virtual function void final_check();
        super.final_check();
        omr_log::info("RETX", $sformatf(
                      "%0d resends seen; link: %0d/%0d dropped, %0d/%0d corrupted, %0d/%0d duplicated, %0d/%0d reordered (A to B / B to A)",
                      e.sb.n_resent_total,
                      e.link.n_drop[0],
                      e.link.n_drop[1],
                      e.link.n_corrupt[0],
                      e.link.n_corrupt[1],
                      e.link.n_dup[0],
                      e.link.n_dup[1],
                      e.link.n_reorder[0],
                      e.link.n_reorder[1]
                      ));
        if (e.link.n_drop[0] + e.link.n_drop[1] + e.link.n_corrupt[0] + e.link.n_corrupt[1] != 0 &&
            e.sb.n_resent_total == 0)
            omr_log::error("RETX_NONE", "frames were lost but no request was ever resent");
        if (plusarg_int("need_race", 0) != 0) begin
            if (!omr_tb_probe_pkg::race_on)
                omr_log::error("CORNER_ACK_TIMER", {
                               "ACK/timer race not observable: the probe on the ACK handling's ",
                               "timer fire stream is not compiled (no timer stream in this RTL)"
                               });
            else if (omr_tb_probe_pkg::race_hits == 0)
                omr_log::error("CORNER_ACK_TIMER", $sformatf(
                               "ACK/timer race never reached: %0d timer fires, %0d ACKs at the ACK handling, never the same QP in one cycle",
                               omr_tb_probe_pkg::race_fires,
                               omr_tb_probe_pkg::race_acks
                               ));
            else
                omr_log::info("CORNER", $sformatf(
                              "ACK/timer race reached %0d times (last QPN %0d; %0d fires, %0d ACKs)",
                              omr_tb_probe_pkg::race_hits,
                              omr_tb_probe_pkg::race_last_qpn,
                              omr_tb_probe_pkg::race_fires,
                              omr_tb_probe_pkg::race_acks
                              ));
        end
        if (wrap_q != null) begin
            bit reached;
            reached = 1'b0;
            if (e.sb.resends.exists("A.9"))
                foreach (e.sb.resends["A.9"][i]) begin
                    omr_e2e_sb::resend_t r;
                    r = e.sb.resends["A.9"][i];
                    if (r.psn == 24'hFF_FFFE && r.front < r.psn && omr_e2e_sb::psn_at_or_before(
                            r.psn, r.front
                        ))
                        reached = 1'b1;
                end
            if (!reached)
                omr_log::error("CORNER_SR_WRAP", $sformatf(
                               "PSN wrap inside a selective-repeat window with a loss never reached: no resend of PSN 0xFFFFFE on QP A.9 after PSN 0 was sent (%0d resends on the QP)",
                               e.sb.n_resent.exists(
                                   "A.9"
                               ) ? e.sb.n_resent["A.9"] : 0
                               ));
            else if (e.sb.n_resent["A.9"] != 1)
                omr_log::error("SR_RESEND", $sformatf(
                               "selective repeat: QP A.9 lost one packet and resent %0d (one expected)",
                               e.sb.n_resent["A.9"]
                               ));
            else
                omr_log::info("CORNER",
                              "PSN wrap inside a selective-repeat window with a loss reached");
        end
    endfunction
endclass
