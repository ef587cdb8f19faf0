// read_req: RDMA Read end to end, requester and responder (Transport, "RDMA Read" and "RDMA
// Read, requester"): the reference model predicts each Read's READ_REQ (span n = max(1,
// ceil(L / MTU)) PSNs, ack-request bit set), the responder's n response packets (opcodes,
// PSNs, offsets, length, MSN, payload from the source in the peer's memory) and the send CQE
// (opcode READ, byte_len L, after every placement write of the Read is answered); the
// scoreboard checks the requester's local memory along the WQE's SGEs byte for byte with the
// guard bytes around each SGE unwritten. +mode selects the stimulus:
// - directed: on four pairs (MTU 256 Go-Back-N with its PSN just below 2^24, so that Reads span
//   the wrap; the configuration's largest MTU under selective repeat; MTU 512; MTU 1,024 in the
//   B to A direction), Reads of 0, 1, MTU - 1, MTU, MTU + 1 and 3 MTU + 5 bytes over 1 to 4
//   SGEs, 16 SGEs with zero-length ones, each between Writes and Sends on the same QP, and one
//   Read of 1 MB + 3 bytes into 16 SGEs;
// - random: Reads, Writes, Writes with immediate, Sends and Sends with immediate at random on
//   +qps pairs in both directions (+read_pct, +send_pct), lengths 0 to +max_len, 1 to +max_sge
//   SGEs, MTUs 256 to the configuration's largest, both retransmission modes, PSNs near 2^24;
//   the link duplicates frames (duplicate Reads answered from the read-request table, duplicate
//   responses dropped by the requester);
// - lossy: pairs of both policies whose Read responses are dropped at random (+resp_drop_ppm)
//   and by rules (a middle response of an 8-MTU Read, the last response of a 3-MTU Read): the
//   requester's implied NAK replays the rest of the Read with a shortened READ_REQ (PSN p + k,
//   address + k x MTU, length L - k x MTU), a lost last response is recovered by the retransmit
//   timer. The run fails unless an implied NAK was counted (placement unit event IMPLIED_NAK)
//   and a shortened READ_REQ was seen.
// The frame checker's per-connection sequence check is off (a Read's span moves the next PSN by
// n); the scoreboard checks PSNs against the model.
class read_req_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    // The placement unit's counter events (Read response placement document, "Events":
    // indices 112 + bit), from the definition the unit adds when it is built
`ifdef OMR_EVT_RDQ_LSB
    localparam int unsigned RDQ_EVT = `OMR_EVT_RDQ_LSB;
`else
    localparam int unsigned RDQ_EVT = 112;
`endif
    int unsigned timeout_code;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_req", vifs, 20000000);
        frame_sequence = 1'b0;
        e.add_counter("rdq_accepted", RDQ_EVT + 0);
        e.add_counter("rdq_dup", RDQ_EVT + 1);
        e.add_counter("rdq_unexpected", RDQ_EVT + 2);
        e.add_counter("rdq_malformed", RDQ_EVT + 3);
        e.add_counter("rdq_implied_nak", RDQ_EVT + 4);
        e.add_counter("rdq_failed", RDQ_EVT + 6);
        e.add_counter("rdq_read_done", RDQ_EVT + 7);
        e.enable_read();
        e.enable_recv();
    endfunction

    virtual function void pair_hook(omr_fw_qp q);
        q.timeout          = 5'(timeout_code);
        q.peer.timeout     = 5'(timeout_code);
        q.retry_limit      = 3'd7;
        q.peer.retry_limit = 3'd7;
    endfunction

    function int unsigned mtu_of(omr_fw_qp q);
        return e.model.mtu_of(q);
    endfunction

    task read_one(omr_fw_qp q, int unsigned len, int unsigned nsge, bit ring = 1'b1);
        omr_fw_wqe  w;
        omr_ref_msg m;
        w          = e.make_read(q, len, nsge);
        w.signaled = 1'b1;
        e.post_read(q, w, m, ring);
    endtask

    task write_one(omr_fw_qp q, int unsigned len, int unsigned nsge, bit imm, bit send);
        omr_fw_wqe  w;
        omr_ref_msg m;
        w = e.make_write(q, len, nsge, imm);
        if (send) w.opcode = imm ? `OMR_WQE_OP_SEND_IMM : `OMR_WQE_OP_SEND;
        e.post_write(q, w, m, 1'b1, 1'b0, rng.range(1, 4));
    endtask

    task make_directed_pair(int unsigned qa, int unsigned qb, int unsigned code, bit sr,
                            bit [23:0] psn, output omr_fw_qp q);
        q               = e.new_pair(qa, qb, code, sr);
        q.init_psn      = psn;
        q.peer.init_psn = 24'hFF_FFF0;
        q.scq           = 0;
        q.rcq           = 1;
        q.peer.scq      = 4;
        q.peer.rcq      = 5;
        pair_hook(q);
        e.create_pair(q);
    endtask

    task directed();
        omr_fw_qp    qs       [$];
        omr_fw_qp    q;
        int unsigned max_code;
        int unsigned n_done;
        max_code = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5;
        make_directed_pair(20, 30, 1, 1'b0, 24'hFF_FFF8, q);
        qs.push_back(q);
        make_directed_pair(21, 31, max_code, 1'b1, 24'(rng.next32()), q);
        qs.push_back(q);
        make_directed_pair(22, 32, 2, 1'b0, 24'hFF_FFFE, q);
        qs.push_back(q);
        make_directed_pair(23, 33, 3, 1'b0, 24'(rng.next32()), q);
        qs.push_back(q.peer);  // Reads from B
        n_done = 0;
        foreach (qs[i]) begin
            automatic omr_fw_qp dq = qs[i];
            fork
                begin
                    int unsigned m;
                    int unsigned lens[6];
                    m    = mtu_of(dq);
                    lens = '{0, 1, m - 1, m, m + 1, 3 * m + 5};
                    foreach (lens[j]) begin
                        read_one(dq, lens[j], 1 + j % 4);
                        write_one(dq, rng.range(1, 2 * m), rng.range(1, 3), rng.percent(30),
                                  j % 2 == 1);
                    end
                    read_one(dq, 5000, 16);
                    write_one(dq, 700, 2, 1'b0, 1'b1);
                    n_done++;
                end
            join_none
        end
        while (n_done != qs.size()) e.wait_cycles(16);
        // one long Read: 1 MB + 3 bytes into 16 SGEs, behind a Write on the same QP
        write_one(qs[1], 3000, 3, 1'b0, 1'b0);
        read_one(qs[1], 1048576 + 3, 16);
        write_one(qs[1], 100, 1, 1'b1, 1'b0);
    endtask

    task lossy(int unsigned n_qp, int unsigned n_msgs, int unsigned max_len);
        omr_fw_qp    qs  [$];
        omr_fw_qp    req [$];
        omr_fw_qp    q0;
        omr_ref_msg  m;
        omr_fw_wqe   w;
        int unsigned mtu;
        make_pairs(n_qp, 16, 40, 0, 4, qs, 1'b1, 3, 1, 16, 4);
        foreach (qs[i]) begin
            req.push_back(qs[i]);
            e.link.resp_loss_ok[1][qs[i].qpn] = 1'b1;
        end
        e.link.set_rates(OMR_LINK_B2A, 0, 0, 0, 0);
        e.link.set_rates(OMR_LINK_A2B, 0, 0, 0, 0);
        begin
            int unsigned drop;
            drop = plusarg_int("resp_drop_ppm", 20000);
            e.link.set_rates(OMR_LINK_B2A, drop, 0, 0, 0);
        end
        // directed: the response at p + 3 of an 8-MTU Read (implied NAK when p + 4 arrives),
        // the last response of a 3-MTU Read (the timer)
        q0  = qs[0];
        mtu = mtu_of(q0);
        w   = e.make_read(q0, 8 * mtu, 3);
        e.post_read(q0, w, m);
        e.link.add_rule(OMR_LINK_B2A, q0.qpn, m.first_psn + 24'd3, OMR_LINK_DROP);
        w = e.make_read(q0, 3 * mtu, 2);
        e.post_read(q0, w, m);
        e.link.add_rule(OMR_LINK_B2A, q0.qpn, m.first_psn + 24'd2, OMR_LINK_DROP);
        random_traffic(req, n_msgs, max_len, 16, 16, 20, 1'b1, 0, 60);
    endtask

    virtual task body();
        omr_fw_cq cq;
        omr_fw_qp qps  [$];
        omr_fw_qp req  [$];
        string    mode;
        if (!$value$plusargs("mode=%s", mode)) mode = "directed";
        timeout_code = plusarg_int("timeout", 3);
        pair_hook_on = 1'b1;
        e.bring_up();
        for (int c = 0; c < 4; c++) begin
            e.create_cq("A", c, 12, cq);
            e.create_cq("B", c + 4, 12, cq);
        end
        if (mode == "directed") begin
            e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 2000), 0, 0);
            e.link.set_rates(OMR_LINK_B2A, 0, plusarg_int("dup_ppm", 2000), 0, 0);
            directed();
        end else if (mode == "random") begin
            e.link.set_rates(OMR_LINK_A2B, 0, plusarg_int("dup_ppm", 3000), 0, 0);
            e.link.set_rates(OMR_LINK_B2A, 0, plusarg_int("dup_ppm", 3000), 0, 0);
            make_pairs(plusarg_int("qps", 6), 16, 40, 0, 4, qps, 1'b1, 3, 1, 16, 4);
            foreach (qps[i]) begin
                req.push_back(qps[i]);
                if (i % 2 == 0) req.push_back(qps[i].peer);
            end
            random_traffic(req, plusarg_int("msgs", 80), plusarg_int("max_len", 262144),
                           plusarg_int("max_sge", 16), plusarg_int("inflight", 24), 30, 1'b1,
                           plusarg_int("send_pct", 20), plusarg_int("read_pct", 40));
        end else if (mode == "lossy") begin
            lossy(plusarg_int("qps", 4), plusarg_int("msgs", 40), plusarg_int("max_len", 65536));
        end else begin
            omr_log::error("TEST", $sformatf("read_req: unknown +mode=%s", mode));
        end
        e.wait_done();
    endtask

    virtual function void final_check();
        longint unsigned inak;
        inak = e.counter("A", "rdq_implied_nak");
        omr_log::info("READ_REQ", $sformatf(
                      {
                          "%0d Read response frames, %0d sent again, %0d READ_REQs resent ",
                          "(%0d shortened), implied NAKs A %0d B %0d, duplicate responses ",
                          "dropped A %0d B %0d"
                      },
                      e.sb.n_resp_frames,
                      e.sb.n_resp_again,
                      e.sb.n_read_resent,
                      e.sb.n_read_short,
                      inak,
                      e.counter(
                          "B", "rdq_implied_nak"
                      ),
                      e.counter(
                          "A", "rdq_dup"
                      ),
                      e.counter(
                          "B", "rdq_dup"
                      )
                      ));
        if (e.sb.n_resp_frames == 0)
            omr_log::error("READ_NOT_REACHED", "no Read response frame was sent");
        if (plusarg_int("need_implied", 0) != 0 && (inak == 0 || e.sb.n_read_short == 0))
            omr_log::error("READ_NOT_REACHED", $sformatf(
                           "implied NAK not reached: %0d counted, %0d shortened READ_REQs",
                           inak,
                           e.sb.n_read_short
                           ));
        super.final_check();
    endfunction
endclass
