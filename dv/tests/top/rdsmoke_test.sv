// rdsmoke: RDMA Read requester smoke run. Instance A posts +n Read WQEs (lengths 0, 1, 1023,
// 1024, 1025, 3077, 8192, 20000, then random up to 40,000 bytes; 1 to 5 local SGEs each) to B,
// with +mix percent-30 Writes among them when +mix=1, doorbells every +batch WQEs. Optional
// impairments: +drop1/+drop2=K drop B's frame to A with PSN init_psn + K (init_psn is the PSN
// of A's first request; a lost middle response: implied NAK, a lost last response: A's
// retransmit timeout), +dropa=K A's request with that PSN (the link model fails the run unless
// each rule fired); +wrap=1 starts the PSNs just below the 24-bit wrap. +timeout is both QPs'
// timeout code (default 14: 2^13 ticks, about 8.4 million cycles at the reset RETX_TICK), so a
// run that loses a last response or a request sets a short one. Checks: every WQE completes
// once, in order, with status 0, its opcode (READ 4, WRITE 0) and length, A's local buffers
// hold B's source bytes (Reads) or B holds A's (Writes) byte for byte, and A's QP made one
// replay decision per dropped frame (+nak_check=1: and counted no NAK). The end-to-end
// scoreboard is not used for A and B (its model has no Read requester); the CQEs not yet seen
// are the work the progress watchdog waits for (n_pending).
class rdsmoke_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rdsmoke", vifs, 6000000);
        cqes_awaited = 0;
    endfunction

    int unsigned cqes_awaited;  // CQEs on A the body still waits for

    virtual function int unsigned n_pending();
        int unsigned n;
        n = super.n_pending();
        if (e.sb.n_cqes < cqes_awaited) n += cqes_awaited - e.sb.n_cqes;
        return n;
    endfunction

    typedef struct {
        longint unsigned src;
        int unsigned     len;
        longint unsigned dst[$];
        int unsigned     dlen[$];
        bit [63:0]       wr_id;
        bit              is_write;
    } rd_t;

    virtual task body();
        omr_fw_cq    cqa;
        omr_fw_cq    cqb;
        omr_fw_qp    q;
        omr_fw_agent fa;
        omr_fw_agent fb;
        rd_t         rds   [$];
        int unsigned n;
        int unsigned lens  [$];
        int unsigned nerr;
        int unsigned mix;
        int unsigned batch;
        e.bring_up();
        e.create_cq("A", 1, 8, cqa);
        e.create_cq("B", 2, 6, cqb);
        q          = e.new_pair(3, 5, plusarg_int("mtu", `OMR_MTU_1024));
        q.scq      = 1;
        q.rcq      = 1;
        q.peer.scq = 2;
        q.peer.rcq = 2;
        if (plusarg_int("wrap", 0) != 0) begin
            q.init_psn = 24'hFFFFF0;
        end
        q.timeout      = 5'(plusarg_int("timeout", 14));
        q.peer.timeout = 5'(plusarg_int("timeout", 14));
        e.create_pair(q);
        // +drop1/+drop2=K: drop the response frame to A's QP with PSN init_psn + K (the first
        // frame B sends with that PSN: a Read response), +dropa=K the request A sends with it
        if (plusarg_int("drop1", 0) != 0) begin
            e.link.add_rule(OMR_LINK_B2A, q.qpn, q.init_psn + 24'(plusarg_int("drop1", 0)),
                            OMR_LINK_DROP);
        end
        if (plusarg_int("drop2", 0) != 0) begin
            e.link.add_rule(OMR_LINK_B2A, q.qpn, q.init_psn + 24'(plusarg_int("drop2", 0)),
                            OMR_LINK_DROP);
        end
        if (plusarg_int("dropa", 0) != 0) begin
            e.link.add_rule(OMR_LINK_A2B, q.peer.qpn, q.init_psn + 24'(plusarg_int("dropa", 0)),
                            OMR_LINK_DROP);
        end
        // A replay resends from una_psn, so A's request PSNs go back after a loss; the
        // scoreboard, which would count the resent requests, ignores A and B here
        if (e.link.rules.size() != 0) frame_sequence = 1'b0;
        e.sb.ignore["A"] = 1'b1;
        e.sb.ignore["B"] = 1'b1;
        fa               = e.fw("A");
        fb               = e.fw("B");
        n                = plusarg_int("n", 8);
        mix              = plusarg_int("mix", 0);
        batch            = plusarg_int("batch", 1);
        lens             = '{0, 1, 1023, 1024, 1025, 3077, 8192, 20000};
        for (int unsigned k = 0; k < n; k++) begin
            rd_t         r;
            omr_fw_wqe   w;
            int unsigned nsge;
            int unsigned left;
            r.len      = (k < lens.size()) ? lens[k] : rng.range(0, 40000);
            r.is_write = (mix != 0) && rng.percent(30);
            nsge       = (r.len == 0) ? 0 : rng.range(1, 5);
            if (nsge > r.len) nsge = r.len;
            r.src = fb.alloc_buffer(r.len, rng.range(0, 63), 64);
            if (!r.is_write) fb.fill_random(r.src, r.len);
            e.sb.add_region("B", r.src, r.len + 1, "scratch");
            w    = new();
            left = r.len;
            for (int unsigned i = 0; i < nsge; i++) begin
                int unsigned     l;
                longint unsigned a;
                l = (i == nsge - 1) ? left : rng.range(1, left - (nsge - 1 - i));
                left -= l;
                a = fa.alloc_buffer(l, rng.range(0, 63), 16);
                if (r.is_write) fa.fill_random(a, l);
                e.sb.add_region("A", a, l + 1, "scratch");
                w.add_sge(a, l, 32'h100 + i);
                r.dst.push_back(a);
                r.dlen.push_back(l);
            end
            w.opcode = r.is_write ? `OMR_WQE_OP_WRITE : `OMR_WQE_OP_READ;
            w.length = r.len;
            w.raddr  = r.src;
            w.rkey   = 32'h55;
            w.wr_id  = 64'h1000 + k;
            r.wr_id  = w.wr_id;
            fa.post_send(q, w);
            cqes_awaited = k + 1;
            if (((k + 1) % batch) == 0 || k == n - 1) fa.ring_sq(q);
            rds.push_back(r);
        end
        // wait for all CQEs on A
        begin
            longint unsigned t;
            t = 0;
            while (e.sb.n_cqes < n && t < 5000000) begin
                e.wait_cycles(100);
                t += 100;
            end
            omr_log::info("RDSMOKE", $sformatf(
                          "CQEs seen %0d of %0d after %0d cycles", e.sb.n_cqes, n, t));
            if (e.sb.n_cqes < n) begin
                omr_log::error("RDSMOKE_HANG", $sformatf("only %0d of %0d CQEs", e.sb.n_cqes, n));
            end
        end
        nerr = 0;
        for (int unsigned k = 0; k < n; k++) begin
            byte unsigned         b [$];
            bit           [255:0] v;
            omr_cqe               c;
            e.acc("A").read_bytes(cqa.slot_addr(16'(k)), 32, b);
            for (int i = 0; i < 32; i++) v[8*i+:8] = b[i];
            c = new();
            c.unpack(v);
            if (c.wr_id != rds[k].wr_id || c.status != 0 ||
                c.opcode != (rds[k].is_write ? 8'd0 : 8'd4) || c.byte_len != rds[k].len) begin
                omr_log::error("RDSMOKE_CQE", $sformatf(
                               "CQE %0d: %s (len %0d)", k, c.convert2string(), rds[k].len));
                nerr++;
            end
        end
        for (int unsigned k = 0; k < n; k++) begin
            byte unsigned s [$];
            int unsigned  o;
            e.acc("B").read_bytes(rds[k].src, rds[k].len, s);
            o = 0;
            for (int unsigned i = 0; i < rds[k].dst.size(); i++) begin
                byte unsigned d[$];
                e.acc("A").read_bytes(rds[k].dst[i], rds[k].dlen[i], d);
                for (int unsigned j = 0; j < rds[k].dlen[i]; j++) begin
                    if (d[j] != s[o+j]) begin
                        omr_log::error(
                            "RDSMOKE_MEM", $sformatf(
                            "Read %0d SGE %0d byte %0d: %02h != %02h", k, i, j, d[j], s[o+j]));
                        nerr++;
                        break;
                    end
                end
                o += rds[k].dlen[i];
            end
        end
        // One replay decision per lost frame (Transport, "RDMA Read, requester" step 3, and
        // "Retransmission"): a lost middle response opens one implied-NAK episode (the
        // responses behind it decide nothing more), a lost last response or a lost request is
        // one timeout. With no other impairment A's retx_count (context word 15) is the number
        // of drop rules. +nak_check=1: and its nak_count is 0 (B sends no NAK to a Read or a
        // Write on such a link, and neither a Read response nor an implied NAK counts as one).
        begin
            bit          [`OMR_CTX_W-1:0] line;
            int unsigned                  n_retx;
            int unsigned                  n_nak;
            fa.read_ctx(q.qpn, line);
            n_retx = int'(line[`OMR_CTX_RETX_COUNT_LSB+:12]);
            n_nak  = int'(line[`OMR_CTX_NAK_COUNT_LSB+:12]);
            omr_log::info("RDSMOKE", $sformatf(
                          "QP A.%0d: %0d replay decisions, nak_count %0d, %0d frames dropped",
                          q.qpn,
                          n_retx,
                          n_nak,
                          e.link.rules.size()
                          ));
            if (n_retx != e.link.rules.size()) begin
                omr_log::error("RDSMOKE_RETX", $sformatf(
                               "QP A.%0d: %0d replay decisions, expected %0d (one per lost frame)",
                               q.qpn,
                               n_retx,
                               e.link.rules.size()
                               ));
                nerr++;
            end
            if (plusarg_int("nak_check", 0) != 0 && n_nak != 0) begin
                omr_log::error("RDSMOKE_NAKS", $sformatf(
                               "QP A.%0d: nak_count %0d, expected 0 (no NAK was sent)", q.qpn, n_nak
                               ));
                nerr++;
            end
        end
        omr_log::info("RDSMOKE", $sformatf("done: %0d errors", nerr));
    endtask
endclass
