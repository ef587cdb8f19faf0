// send_random: random mixes of Write, Write with immediate, Send and Send with immediate on the
// same QP pairs, in both directions: lengths 0 B to +max_len (64 KB by default), 1 to +max_sge
// send SGEs, receive WQEs of 1 to +max_sge SGEs posted on the peer before each consuming message,
// MTUs 256 .. the configuration's maximum, Go-Back-N and selective repeat, initial PSNs near
// 2^24 on about half the QPs, random classes, bursts, DSCP, ports and tags (as write_random).
// The link duplicates frames at random (+dup_ppm; duplicates are acknowledged, not placed
// again). Plusargs: +qps, +msgs, +max_len, +max_sge, +inflight, +send_pct.
class send_random_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("send_random", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq cq;
        omr_fw_qp qps[$];
        omr_fw_qp req[$];
        e.enable_recv();
        e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 3000), 0, 0);
        e.link.set_rates(OMR_LINK_B2A, 0, plusarg_int("dup_ppm", 3000), 0, 0);
        e.bring_up();
        for (int c = 0; c < 4; c++) begin
            e.create_cq("A", c, 12, cq);
            e.create_cq("B", c + 4, 12, cq);
        end
        make_pairs(plusarg_int("qps", 8), 16, 40, 0, 4, qps, 1'b1, 3, 1, 16, 4);
        foreach (qps[i]) begin
            req.push_back(qps[i]);
            if (i % 2 == 0) req.push_back(qps[i].peer);
        end
        random_traffic(req, plusarg_int("msgs", 120), plusarg_int("max_len", 65536), plusarg_int(
                       "max_sge", 16), plusarg_int("inflight", 32), 40, 1'b1, plusarg_int(
                       "send_pct", 50));
        e.wait_done();
    endtask
endclass
