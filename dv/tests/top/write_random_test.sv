// write_random: random Writes and Writes with immediate in both directions over many QP pairs at
// once: lengths 0 B to +max_len (256 KB by default), 1 to +max_sge SGEs (16; zero-length SGEs
// included), MTUs 256 .. the configuration's maximum, Go-Back-N and selective repeat, initial
// PSNs near 2^24 on about half the QPs (PSN wrap inside messages), random service classes,
// bursts, DSCP, UDP source ports and 802.1Q tags, doorbells rung per WQE or per batch. The link
// duplicates frames at random (+dup_ppm). Selective-repeat pairs that carry only Writes also get
// reordered frames (+reorder_ppm) and one targeted reorder across the PSN wrap (a PSN wrap
// inside a selective-repeat window); sequence-error NAKs are allowed for them. One more pair
// starts a message at PSN 0.
// Plusargs: +qps, +msgs, +max_len, +max_sge, +inflight.
class write_random_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_random", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps      [$];
        omr_fw_qp    req      [$];
        omr_fw_qp    sr_q;
        omr_fw_qp    wrap_q;
        int unsigned n_qp;
        int unsigned n_msgs;
        int unsigned max_len;
        int unsigned max_sge;
        int unsigned inflight;
        n_qp     = plusarg_int("qps", 12);
        n_msgs   = plusarg_int("msgs", 150);
        max_len  = plusarg_int("max_len", 262144);
        max_sge  = plusarg_int("max_sge", 16);
        inflight = plusarg_int("inflight", 48);
        e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 3000), 0, 0);
        e.link.set_rates(OMR_LINK_B2A, 0, plusarg_int("dup_ppm", 3000), 0, 0);
        e.bring_up();
        for (int c = 0; c < 4; c++) begin
            e.create_cq("A", c, 12, cq);
            e.create_cq("B", c + 4, 12, cq);
        end
        make_pairs(n_qp, 16, 40, 0, 4, qps, 1'b1, 3, 1, 16, 4);
        // spread the QPs over the CQs
        foreach (qps[i]) begin
            req.push_back(qps[i]);
            if (i % 3 == 0) req.push_back(qps[i].peer);
        end
        // one selective-repeat pair with Writes only, PSN starting just below the wrap, with
        // the frame at PSN 0xFFFFFF held back behind the one at PSN 0
        sr_q          = e.new_pair(9, 11, `OMR_MTU_256, 1'b1);
        sr_q.init_psn = 24'hFF_FFFC;
        sr_q.scq      = 1;
        sr_q.rcq      = 1;
        sr_q.peer.scq = 5;
        sr_q.peer.rcq = 5;
        e.create_pair(sr_q);
        e.link.add_rule(OMR_LINK_A2B, 11, 24'hFF_FFFF, OMR_LINK_REORDER);
        e.link.reorder_ok[0][11] = 1'b1;
        e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 3000), plusarg_int(
                         "reorder_ppm", 20000), 0);
        e.sb.allow_nak_seq       = 1'b1;
        e.sb.no_msn_check["A.9"] = 1'b1;
        begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(sr_q, 6 * 256 + 5, 3, 1'b0);
            e.post_write(sr_q, w, m);
        end
        // one Go-Back-N pair whose second message starts at PSN 0 (a wrap at a message start)
        wrap_q          = e.new_pair(13, 15, `OMR_MTU_1024, 1'b0);
        wrap_q.init_psn = 24'hFF_FFFF;
        wrap_q.scq      = 2;
        wrap_q.rcq      = 2;
        wrap_q.peer.scq = 6;
        wrap_q.peer.rcq = 6;
        e.create_pair(wrap_q);
        begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(wrap_q, 100, 1, 1'b0);
            e.post_write(wrap_q, w, m);
            w = e.make_write(wrap_q, 2000, 2, 1'b1);
            e.post_write(wrap_q, w, m);
        end
        fork
            random_traffic(req, n_msgs, max_len, max_sge, inflight);
            begin
                omr_fw_qp srl[$];
                srl.push_back(sr_q);
                random_traffic(srl, n_msgs / 8, 16384, max_sge, inflight, 0);
            end
        join
        e.wait_done();
    endtask
endclass
