// read_recreate: the Reads of a QP created again, by injection as read_resp, against the Data
// structures document (QP context: firmware creates a QP by writing the whole line in the reset
// state with the initial PSNs agreed with the peer, words 6 to 15 otherwise zero, so rmsn starts
// at 0, then word 0 with ready-to-send) and the Transport document (RDMA Read: the responses of
// a Read at PSN p of L bytes, MSN rmsn after the Read; "Duplicate Read": a duplicate is answered
// from the entry of the QP's Read whose PSN range holds it, and not at all when no Read of the
// QP holds it; "Refused requests": after re-creation traffic is served from the new epsn). A
// QP created again shares nothing with its earlier life. MTU 256, Go-Back-N; two source
// buffers A and B of 510 bytes (two response packets each) filled by the test with random
// bytes that differ at every position; every response byte is compared with the test's copy
// (case d's longer buffer C: with B's memory, which the test filled and never changes).
// +case=a: a Read at p of A; firmware writes word 0 with the reset state, the whole line in the
// reset state with the same initial PSNs, then word 0 ready-to-send; a Read at p of B; the same
// READ_REQ again (a duplicate): both responses carry B's bytes (PSNs p and p + 1, FIRST and
// LAST, MSN 1), not A's. QPN 2670 at enclosure-100g (46 at boot-25g). With +fill=N, N one-packet
// Reads on another QP come first, so that the table's ring wraps between the two lives (N =
// entries - 1: the earlier life's entry is the last one, the new life's the first).
// +case=b: the earlier life's Reads at p - 10, p - 8 and p - 6 (PSN wrap: p is 4); the QP is
// created again at epsn p and reads B at p; a duplicate at p - 8 (behind the new epsn: a
// duplicate, and a PSN only the earlier life used) gets no response frame (4,000 quiet cycles)
// and is counted as not found (read-request table event 2, counter index 110); a duplicate at p
// afterwards is answered with B's bytes and a new Read at p + 2 with A's.
// +case=c: a word-0 write that keeps the QP in ready-to-send (the class changed, as firmware may
// do on a live QP) does not end its Reads: a Read at p of A, the word-0 write, then the
// duplicate: answered with A's bytes; a Read at p + 2 of B and a duplicate at p again: A's.
// +case=d: the QP is created again while the response of a Read of +npkt (64) MTUs is being
// sent: the rest of that response is not sent (fewer than npkt of its packets leave B, the first
// ones in order), and a Read of B at p and its duplicate are then answered with B's bytes.
// ACK frames are not expected (no Write is sent and a Read is not acknowledged by an ACK).
class read_recreate_test #(
    int CONFIG = 0
) extends read_resp_test #(CONFIG);
    localparam int unsigned LEN = 510;
    localparam int unsigned QUIET = 4000;

    byte unsigned    buf_a  [$];
    byte unsigned    buf_b  [$];
    longint unsigned addr_a;
    longint unsigned addr_b;
    string           tcase;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new(vifs, "read_recreate");
        e.add_counter("rdrsp_recorded", `OMR_EVT_RDRSP_LSB + 0);
        e.add_counter("rdrsp_dup_answered", `OMR_EVT_RDRSP_LSB + 1);
        e.add_counter("rdrsp_dup_not_found", `OMR_EVT_RDRSP_LSB + 2);
    endfunction

    // Buffers A and B in B's memory: random bytes, B's differing from A's at every position.
    task make_buffers();
        addr_a = e.fw_b.alloc_buffer(LEN, 8, 64);
        addr_b = e.fw_b.alloc_buffer(LEN, 24, 64);
        buf_a.delete();
        buf_b.delete();
        for (int unsigned i = 0; i < LEN; i++) begin
            byte unsigned a;
            byte unsigned b;
            a = rng.next8();
            b = rng.next8();
            if (b == a) b = a ^ 8'h5A;
            buf_a.push_back(a);
            buf_b.push_back(b);
            e.acc_b.write_byte(addr_a + 64'(i), a);
            e.acc_b.write_byte(addr_b + 64'(i), b);
        end
    endtask

    // A QP of B for this test's Reads: Go-Back-N, MTU 256, expected PSN p.
    task new_qp(int unsigned qpn, bit [23:0] p, output omr_fw_qp q);
        make_qp(qpn, 1'b0, `OMR_MTU_256, p, q);
        next_psn[qpn] = p;
        rmsn[qpn]     = '0;
    endtask

    // Firmware creates q again with responder epsn p: word 0 with the reset state, the whole
    // line in the reset state (the same rings), then word 0 with ready-to-send.
    task recreate(omr_fw_qp q, bit [23:0] p);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        q.init_epsn = p;
        e.fw_b.create_qp(q, 1'b0, 1'b1, `OMR_QPS_RESET);
        next_psn[q.qpn] = p;
        rmsn[q.qpn]     = '0;
        omr_log::info("TEST", $sformatf("QP B.%0d created again, epsn 0x%06h", q.qpn, p));
    endtask

    // A Read of LEN bytes of buffer A (use_b 0) or B at the QP's next PSN.
    function rd_t buf_read(omr_fw_qp q, bit use_b);
        src_base[q.qpn] = use_b ? addr_b : addr_a;
        return new_read(q, 0, LEN);
    endfunction

    // Which buffer the payload of x is, for packet i of a Read of LEN bytes.
    function string whose(rx_t x, int unsigned i);
        int unsigned off;
        bit          is_a;
        bit          is_b;
        off = i * 256;
        if (off >= LEN) return "neither buffer";
        is_a = 1'b1;
        is_b = 1'b1;
        if (x.w.payload_len != ((LEN - off < 256) ? LEN - off : 256)) return "neither buffer";
        for (int unsigned k = 0; k < x.w.payload_len; k++) begin
            if (x.f.data[x.w.payload_off+k] != buf_a[off+k]) is_a = 1'b0;
            if (x.f.data[x.w.payload_off+k] != buf_b[off+k]) is_b = 1'b0;
        end
        return is_a ? "buffer A" : (is_b ? "buffer B" : "neither buffer");
    endfunction

    // The next two frames from B are Read r's responses, with the bytes of buffer B (exp_b 1) or
    // A: every header field by check_resp (which compares the payload with the source buffer
    // the Read names), and every payload byte against the test's own copy of the buffer.
    task expect_buf(string what, rd_t r, bit exp_b);
        for (int unsigned i = 0; i < r.npkt; i++) begin
            rx_t         x;
            bit          ok;
            string       got_buf;
            int unsigned bad;
            int unsigned off;
            next_frame(what, x, ok);
            if (!ok) return;
            off     = i * 256;
            got_buf = whose(x, i);
            bad     = 0;
            if (x.w.ok && x.w.payload_len == ((LEN - off < 256) ? LEN - off : 256))
                for (int unsigned k = 0; k < x.w.payload_len; k++)
                if (x.f.data[x.w.payload_off+k] != (exp_b ? buf_b[off+k] : buf_a[off+k])) bad++;
            if (got_buf != (exp_b ? "buffer B" : "buffer A"))
                omr_log::error("READ_RECREATE", $sformatf(
                               "case %s, %s: response %0d (PSN 0x%06h expected) on QP B.%0d carries %s's bytes (%0d of %0d bytes differ from %s), expected %s's: %s",
                               tcase,
                               what,
                               i,
                               r.psn + 24'(i),
                               r.q.qpn,
                               got_buf,
                               bad,
                               x.w.payload_len,
                               exp_b ? "B" : "A",
                               exp_b ? "buffer B" : "buffer A",
                               x.w.convert2string()
                               ));
            void'(check_resp($sformatf("case %s, %s", tcase, what), r, i, x));
        end
    endtask

    // Nothing leaves B for QUIET cycles (no response frame, no NAK, no ACK).
    task expect_quiet(string what);
        int unsigned a0;
        a0 = n_acks;
        e.wait_cycles(QUIET);
        while (got.size() != 0) begin
            rx_t x;
            x = got.pop_front();
            omr_log::error("READ_RECREATE", $sformatf(
                           "case %s, %s: a frame left B, none may: %s (%s)",
                           tcase,
                           what,
                           x.w.convert2string(),
                           x.w.ok ? whose(
                               x, int'(x.w.raddr / 256)
                           ) : "undecodable"
                           ));
        end
        if (n_acks != a0)
            omr_log::error("READ_RECREATE", $sformatf(
                           "case %s, %s: %0d ACK frames left B, none may", tcase, what, n_acks - a0
                           ));
    endtask

    task case_a();
        omr_fw_qp               q;
        rd_t                    ra;
        rd_t                    rb;
        int unsigned            qpn;
        bit              [23:0] p;
        longint unsigned        ans;
        qpn = (CONFIG == `OMR_CFG_BOOT_25G) ? 46 : 2670;
        p   = 24'(rng.range(0, 24'hFF_FFFF));
        new_qp(qpn, p, q);
        ra = buf_read(q, 1'b0);
        send(read_frame(ra));
        expect_buf("Read of A in the earlier life", ra, 1'b0);
        recreate(q, p);
        rb = buf_read(q, 1'b1);
        send(read_frame(rb));
        expect_buf("Read of B after the QP was created again", rb, 1'b1);
        e.read_counters("B");
        send(read_frame(rb));
        expect_buf("duplicate of the Read of B", rb, 1'b1);
        e.read_counters("B");
        ans = e.counter("B", "rdrsp_dup_answered");
        if (ans != 1)
            omr_log::error("READ_RECREATE", $sformatf(
                           "case a: duplicate answered %0d times by the read-request table (event 1), expected 1",
                           ans
                           ));
    endtask

    task case_b();
        omr_fw_qp               q;
        rd_t                    old [$];
        rd_t                    rb;
        rd_t                    ra;
        rd_t                    d;
        int unsigned            qpn;
        bit              [23:0] p;
        longint unsigned        nf;
        longint unsigned        ans;
        qpn = (CONFIG == `OMR_CFG_BOOT_25G) ? 47 : 2671;
        p   = 24'd4;
        new_qp(qpn, p - 24'd10, q);
        for (int k = 0; k < 3; k++) begin
            old.push_back(buf_read(q, 1'b0));
            send(read_frame(old[k]));
            expect_buf($sformatf("earlier life's Read %0d of A", k), old[k], 1'b0);
        end
        recreate(q, p);
        rb = buf_read(q, 1'b1);
        send(read_frame(rb));
        expect_buf("Read of B after the QP was created again", rb, 1'b1);
        // the earlier life's Read at p - 8, as a duplicate of the new life
        d = old[1];
        e.read_counters("B");
        send(read_frame(d));
        expect_quiet($sformatf("duplicate at PSN 0x%06h, a PSN only the earlier life used", d.psn));
        e.read_counters("B");
        nf  = e.counter("B", "rdrsp_dup_not_found");
        ans = e.counter("B", "rdrsp_dup_answered");
        if (nf != 1 || ans != 0)
            omr_log::error("READ_RECREATE", $sformatf(
                           "case b: the duplicate at PSN 0x%06h counted %0d times as not found (event 2) and %0d times as answered (event 1), expected 1 and 0",
                           d.psn,
                           nf,
                           ans
                           ));
        send(read_frame(rb));
        expect_buf("duplicate of the Read of B", rb, 1'b1);
        ra = buf_read(q, 1'b0);
        send(read_frame(ra));
        expect_buf("new Read of A at p + 2", ra, 1'b0);
    endtask

    task case_c();
        omr_fw_qp           q;
        rd_t                ra;
        rd_t                rb;
        int unsigned        qpn;
        bit          [23:0] p;
        qpn = (CONFIG == `OMR_CFG_BOOT_25G) ? 45 : 2669;
        p   = 24'(rng.range(0, 24'hFF_FFFF));
        new_qp(qpn, p, q);
        ra = buf_read(q, 1'b0);
        send(read_frame(ra));
        expect_buf("Read of A", ra, 1'b0);
        q.cls = 2'(q.cls + 1);
        e.fw_b.set_qp_state(q, `OMR_QPS_RTS);
        omr_log::info("TEST", $sformatf(
                      "QP B.%0d: word 0 written in ready-to-send with class %0d", qpn, q.cls));
        send(read_frame(ra));
        expect_buf("duplicate of the Read of A after the word-0 write", ra, 1'b0);
        rb = buf_read(q, 1'b1);
        send(read_frame(rb));
        expect_buf("Read of B after the word-0 write", rb, 1'b1);
        send(read_frame(ra));
        expect_buf("second duplicate of the Read of A", ra, 1'b0);
    endtask

    // n one-packet Reads of A on another QP, each answered before the next: the read-request
    // table's allocation pointer moves n entries (ring order), so that with n = ENTRIES - 1 the
    // earlier life's Read of case a takes the last entry and the new life's the first one.
    task fill_table(int unsigned n);
        omr_fw_qp q;
        rd_t      r;
        if (n == 0) return;
        new_qp((CONFIG == `OMR_CFG_BOOT_25G) ? 44 : 2668, 24'h00_0040, q);
        for (int unsigned k = 0; k < n; k++) begin
            src_base[q.qpn] = addr_a;
            r               = new_read(q, 0, 100);
            send(read_frame(r));
            expect_read($sformatf("case %s, table fill Read %0d", tcase, k), r);
        end
    endtask

    // A Read of npkt MTUs of buffer C (its own random bytes) at p; once its first response has
    // left B, firmware creates the QP again with epsn p while the response is still being sent.
    // The earlier life's response stops (Transport, "Duplicate Read": the re-creation stops the
    // response being sent at a packet boundary): the frames of it that still leave B are its
    // first packets in order, fewer than npkt. Then a Read of B at p and its duplicate: B's bytes,
    // and no frame of the earlier life among or after them.
    task case_d();
        omr_fw_qp               q;
        rd_t                    rc;
        rd_t                    rb;
        int unsigned            qpn;
        int unsigned            npkt;
        int unsigned            k;
        int unsigned            t;
        bit              [23:0] p;
        longint unsigned        addr_c;
        qpn    = (CONFIG == `OMR_CFG_BOOT_25G) ? 43 : 2667;
        npkt   = plusarg_int("npkt", 64);
        p      = 24'(rng.range(0, 24'hFF_FFFF));
        addr_c = e.fw_b.alloc_buffer(npkt * 256, 40, 64);
        e.fw_b.fill_random(addr_c, npkt * 256);
        new_qp(qpn, p, q);
        src_base[qpn] = addr_c;
        rc            = new_read(q, 0, npkt * 256);
        e.mac_b.send(read_frame(rc));
        t = 0;
        while (got.size() == 0 && t < 20000) begin
            @(posedge vifs.core_b.clk);
            t++;
        end
        recreate(q, p);
        e.wait_cycles(QUIET);
        // the earlier life's responses that left B: its first packets, in order, not all
        k = 0;
        while (got.size() != 0) begin
            rx_t x;
            x = got.pop_front();
            if (k < rc.npkt)
                void'(check_resp($sformatf("case d, earlier life's Read (%0d)", k), rc, k, x));
            else
                omr_log::error("READ_RECREATE", $sformatf(
                               "case d: a frame after the earlier life's %0d responses: %s",
                               rc.npkt,
                               x.w.convert2string()
                               ));
            k++;
        end
        if (k >= rc.npkt)
            omr_log::error("READ_RECREATE", $sformatf(
                           "case d: all %0d responses of the earlier life's Read at PSN 0x%06h left B: its response was not stopped when the QP was created again",
                           rc.npkt,
                           rc.psn
                           ));
        else
            omr_log::info(
                "READ_RECREATE", $sformatf(
                "case d: %0d of %0d responses of the earlier life's Read left B", k, rc.npkt));
        rb = buf_read(q, 1'b1);
        send(read_frame(rb));
        expect_buf("Read of B after the QP was created again", rb, 1'b1);
        send(read_frame(rb));
        expect_buf("duplicate of the Read of B", rb, 1'b1);
    endtask

    virtual task body();
        if (!$value$plusargs("case=%s", tcase)) tcase = "a";
        setup();
        collector();
        make_buffers();
        fill_table(plusarg_int("fill", 0));
        case (tcase)
            "a": case_a();
            "b": case_b();
            "c": case_c();
            "d": case_d();
            default: omr_log::error("READ_RECREATE", {"unknown +case=", tcase});
        endcase
        expect_quiet("end of the run");
        omr_log::info(
            "READ", $sformatf(
            "case %s: %0d response frames checked, %0d ACK frames", tcase, n_resp_ok, n_acks));
    endtask
endclass
