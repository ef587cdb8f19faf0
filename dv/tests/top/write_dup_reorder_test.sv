// write_dup_reorder: random Writes in both directions while the link duplicates request frames
// of every QP and reorders those of selective-repeat QPs that carry Writes without immediate
// (Go-Back-N has no retransmission yet to repair a reordered frame). Besides the random
// impairments (+dup_ppm, +reorder_ppm), targeted rules duplicate one request frame of a
// Go-Back-N QP in each direction and of a selective-repeat QP, and hold back one frame of the
// selective-repeat QP behind the next. The scoreboard expects full delivery, byte-exact memory
// and every CQE once; the reference model's responder prediction (from the frames the link
// delivered) must match the responders' duplicate, out-of-sequence, in-order and NAK counters
// and their ACK and NAK frames, and a sequence-error NAK is an error for any QP whose frames
// were not reordered. The test fails unless every rule fired and its effect was seen: the
// duplicated frames as duplicates at their responder (a duplicate ACK), the held-back frame as
// an out-of-sequence arrival with its sequence-error NAK and the gap-filling ACK.
class write_dup_reorder_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_dup_reorder", vifs, 20000000);
    endfunction

    omr_fw_qp gbn_ab;  // Go-Back-N, A requester
    omr_fw_qp gbn_ba;  // Go-Back-N, B requester
    omr_fw_qp sr_ab;  // selective repeat, Writes only, A requester

    // Post one Write of len bytes on q and return its first PSN.
    task post_one(omr_fw_qp q, int unsigned len, bit imm, output bit [23:0] psn);
        omr_fw_wqe  w;
        omr_ref_msg m;
        w = e.make_write(q, len, 1, imm);
        e.post_write(q, w, m);
        psn = m.first_psn;
    endtask

    virtual task body();
        omr_fw_cq           cq;
        omr_fw_qp           qps    [$];
        omr_fw_qp           srl    [$];
        bit          [23:0] psn;
        int unsigned        n_msgs;
        n_msgs = plusarg_int("msgs", 60);
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        make_pairs(plusarg_int("qps", 4), 16, 40, 0, 1, qps, 1'b1);
        // the targeted pairs
        gbn_ab          = e.new_pair(8, 32, `OMR_MTU_256, 1'b0);
        gbn_ba          = e.new_pair(10, 34, `OMR_MTU_512, 1'b0);
        sr_ab           = e.new_pair(12, 36, `OMR_MTU_256, 1'b1);
        gbn_ab.scq      = 0;
        gbn_ab.rcq      = 0;
        gbn_ab.peer.scq = 1;
        gbn_ab.peer.rcq = 1;
        gbn_ba.scq      = 0;
        gbn_ba.rcq      = 0;
        gbn_ba.peer.scq = 1;
        gbn_ba.peer.rcq = 1;
        sr_ab.scq       = 0;
        sr_ab.rcq       = 0;
        sr_ab.peer.scq  = 1;
        sr_ab.peer.rcq  = 1;
        e.create_pair(gbn_ab);
        e.create_pair(gbn_ba);
        e.create_pair(sr_ab);
        // SR QPs of random pairs carry Writes only and may be reordered
        foreach (qps[i]) begin
            if (qps[i].retx_mode == `OMR_RETX_SR) begin
                e.link.reorder_ok[0][qps[i].rqpn] = 1'b1;
                srl.push_back(qps[i]);
            end
        end
        e.link.reorder_ok[0][36] = 1'b1;
        // rules: the third packet of a 4-packet Write duplicated (GBN, both directions; SR), the
        // second packet of an SR Write held behind the third
        post_one(gbn_ab, 4 * 256, 1'b0, psn);
        e.link.add_rule(OMR_LINK_A2B, 32, psn + 24'd2, OMR_LINK_DUP);
        post_one(gbn_ba.peer, 4 * 512, 1'b1, psn);
        e.link.add_rule(OMR_LINK_B2A, 10, psn + 24'd2, OMR_LINK_DUP);
        post_one(sr_ab, 4 * 256, 1'b0, psn);
        e.link.add_rule(OMR_LINK_A2B, 36, psn + 24'd2, OMR_LINK_DUP);
        post_one(sr_ab, 4 * 256, 1'b0, psn);
        e.link.add_rule(OMR_LINK_A2B, 36, psn + 24'd1, OMR_LINK_REORDER);
        e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 20000), plusarg_int(
                         "reorder_ppm", 30000), 0);
        e.link.set_rates(OMR_LINK_B2A, 0, plusarg_int("dup_ppm", 20000), 0, 0);
        fork
            begin
                omr_fw_qp both[$];
                foreach (qps[i]) begin
                    if (qps[i].retx_mode == `OMR_RETX_GBN) both.push_back(qps[i].peer);
                    both.push_back(qps[i]);
                end
                random_traffic(both, n_msgs, 16384, 4, 24, 30, 1'b0);
            end
            if (srl.size() != 0) random_traffic(srl, n_msgs / 4, 8192, 4, 24, 0);
        join
        e.wait_done();
    endtask

    // Each rule fired (the link reports a rule that did not) and its effect was seen.
    virtual function void final_check();
        omr_ref_resp r;
        string       dup_qps[$];
        r       = e.model.resp;
        dup_qps = {"B.32", "A.10", "B.36"};
        super.final_check();
        if (r.n_dup["B"] < 2 || r.n_dup["A"] < 1)
            omr_log::error("RULE_EFFECT", $sformatf(
                           "duplicates delivered: %0d to B, %0d to A; the rules give at least 2 and 1",
                           r.n_dup["B"],
                           r.n_dup["A"]
                           ));
        foreach (dup_qps[i])
        if (!predicted_dup(dup_qps[i]))
            omr_log::error("RULE_EFFECT", $sformatf(
                           "responder QP %s: no duplicate delivered (its targeted duplicate had no effect)",
                           dup_qps[i]
                           ));
        if (!has_resp("B.36", 8'h60))
            omr_log::error("RULE_EFFECT",
                           "the held-back frame of responder QP B.36 gave no sequence-error NAK");
        if (r.n_oos["B"] < 1) omr_log::error("RULE_EFFECT", "no out-of-sequence arrival at B");
    endfunction

    // The model predicted a duplicate ACK of responder QP k (the scoreboard checks that every
    // predicted response was seen)
    function bit predicted_dup(string k);
        if (!e.model.resp.exp_resp.exists(k)) return 1'b0;
        foreach (e.model.resp.exp_resp[k][i])
        if (e.model.resp.exp_resp[k][i].why.substr(0, 8) == "duplicate") return 1'b1;
        return 1'b0;
    endfunction

    // An ACK frame of syndrome synd was seen from responder QP k
    function bit has_resp(string k, bit [7:0] synd);
        if (!e.sb.obs_resp.exists(k)) return 1'b0;
        foreach (e.sb.obs_resp[k][i]) if (e.sb.obs_resp[k][i].synd == synd) return 1'b1;
        return 1'b0;
    endfunction
endclass
