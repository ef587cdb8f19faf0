// write_loss: link drops and corruptions on some QPs while others run clean. Retransmission is
// not built, so every message of a lossy QP is marked as possibly lost: the scoreboard checks
// that each of its destination bytes is either unwritten or correct, that no guard byte or
// other memory is written, and that the CQEs it does get are right; the clean QPs must complete
// byte-exact with every CQE. Targeted rules (in the A to B direction, on three lossy QPs): the
// second packet of a four-packet Write dropped (the responder then sees a gap: out of sequence
// and, for the QP's episode, one sequence-error NAK), one payload bit of a packet flipped (the
// UDP checksum drops it: UDP_CSUM), one packet with the MAC's error flag (MAC_ERR); +drop_ppm and
// +corrupt_ppm add random ones on the lossy QPs. Corruptions are placed past the UDP header
// (corrupt_min_offset 46), so each one's drop reason is known: the RX drop counters must equal
// the reference model's count per reason, the responders' counters and NAK frames the model's
// prediction, and every rule must have fired with its effect seen.
class write_loss_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_loss", vifs, 20000000);
    endfunction

    omr_fw_qp lossy[$];

    task post_lossy(omr_fw_qp q, int unsigned len, output bit [23:0] psn);
        omr_fw_wqe  w;
        omr_ref_msg m;
        w = e.make_write(q, len, 2, 1'b0);
        e.post_write(q, w, m);
        m.may_be_lost = 1'b1;
        psn           = m.first_psn;
    endtask

    virtual task body();
        omr_fw_cq        cq;
        omr_fw_qp        clean[$];
        omr_fw_qp        q;
        bit       [23:0] psn;
        e.link.corrupt_min_offset = 46;
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        make_pairs(plusarg_int("qps", 4), 16, 40, 0, 1, clean, 1'b1);
        for (int i = 0; i < 3; i++) begin
            q          = e.new_pair(8 + i, 32 + i, `OMR_MTU_256, 1'b0);
            q.peer.scq = 1;
            q.peer.rcq = 1;
            e.create_pair(q);
            lossy.push_back(q);
            e.link.loss_ok[0][32+i] = 1'b1;
        end
        // mark every message of the lossy QPs as possibly lost, and let the ACKs and sequence
        // NAKs of their responders be judged by the model alone
        post_lossy(lossy[0], 4 * 256, psn);
        e.link.add_rule(OMR_LINK_A2B, 32, psn + 24'd1, OMR_LINK_DROP);
        post_lossy(lossy[1], 3 * 256, psn);
        e.link.add_rule(OMR_LINK_A2B, 33, psn + 24'd1, OMR_LINK_CORRUPT);
        post_lossy(lossy[2], 3 * 256, psn);
        e.link.add_rule(OMR_LINK_A2B, 34, psn + 24'd2, OMR_LINK_CORRUPT_FCS);
        e.link.set_rates(OMR_LINK_A2B, plusarg_int("drop_ppm", 5000), 0, 0, plusarg_int(
                         "corrupt_ppm", 5000));
        foreach (lossy[i]) e.sb.no_msn_check[$sformatf("A.%0d", lossy[i].qpn)] = 1'b1;
        fork
            random_traffic(clean, plusarg_int("msgs", 40), 16384, 4, 24, 30);
            begin
                for (int n = 0; n < plusarg_int("lossy_msgs", 12); n++)
                post_lossy(lossy[n%3], rng.range(1, 2048), psn);
            end
        join
        e.wait_done();
    endtask

    virtual function void final_check();
        omr_ref_resp r;
        r = e.model.resp;
        super.final_check();
        if (r.drops_expected(
                "B", (`OMR_DROP_UDP_CSUM)
            ) < 1 || r.drops_expected(
                "B", (`OMR_DROP_MAC_ERR)
            ) < 1)
            omr_log::error("RULE_EFFECT", $sformatf(
                           "corrupted frames delivered to B: %0d UDP_CSUM, %0d MAC_ERR; the rules give at least one each",
                           r.drops_expected(
                               "B", (`OMR_DROP_UDP_CSUM)
                           ),
                           r.drops_expected(
                               "B", (`OMR_DROP_MAC_ERR)
                           )
                           ));
        if (!e.sb.obs_resp.exists("B.32"))
            omr_log::error("RULE_EFFECT", "no ACK frame at all from responder QP B.32");
        else begin
            bit nak;
            nak = 1'b0;
            foreach (e.sb.obs_resp["B.32"][i])
            if (e.sb.obs_resp["B.32"][i].synd == 8'h60) nak = 1'b1;
            if (!nak)
                omr_log::error("RULE_EFFECT",
                               "the dropped frame of QP B.32 gave no sequence-error NAK");
        end
    endfunction
endclass
