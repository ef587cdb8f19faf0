// read_resp: the RDMA Read responder of instance B by injection (Transport, "Transport header",
// "Opcodes", "PSN arithmetic"). The test plays B's requester peer (rx_inject_test): it builds
// READ_REQ frames (PSN, remote address = start address in B's memory, message length, key, no
// payload) into B's RX and checks every response frame B sends against its own model: a Read of
// L bytes at PSN p is answered by n = max(1, ceil(L / MTU)) packets (MTU = 128 << the QP's mtu
// code), READ_RESP_ONLY when n = 1, else FIRST, MIDDLE..., LAST, PSNs p .. p + n - 1 (mod 2^24),
// packet i carrying bytes i x MTU .. of the source buffer (one MTU each except the last; none
// for L = 0), remote address field = the packet's byte offset, message length L, addressed to
// the peer (destination MAC, IP and QPN from B's QP context), key, immediate, syndrome and flags
// zero, MSN = the responder's message count after the Read (Writes and Reads accepted on the QP,
// from 0); the next request's PSN is p + n (a Read's span is its response count; Transport,
// "RDMA Read").
// B's source buffers are filled with random bytes through the memory backdoor and never change.
// Phases: (1) on three QPs (MTU 256 Go-Back-N, MTU 1,024 selective repeat with its expected PSN
// just below 2^24, the configuration's largest MTU), Reads of 0, 1, MTU - 1, MTU, MTU + 1,
// 3 MTU + 5, 8 KB and 64 KB + 7 bytes one at a time, each followed on the first QP by a Write
// at the next PSN (its ACK checked); (2) +pipe Reads of random lengths injected back to back on
// each QP, the responses checked in order; (3) with +table_full=1, a burst of +table_n one-MTU
// Reads on a fresh QP, faster than their responses can leave: the responder answers the first K
// in order and refuses request K with an RNR NAK (value min_rnr) at its PSN (the read-request
// table full; never a stall, never a dropped frame), sends nothing for the requests behind it
// (the NAK episode), and serves the requests again from request K when they are resent.
// A NAK where none is expected fails the test; ACK frames (syndrome kind 0) are counted and
// otherwise ignored.
class read_resp_test #(
    int CONFIG = 0
) extends rx_inject_test #(CONFIG);
    typedef struct {
        omr_fw_qp        q;
        bit [23:0]       psn;
        longint unsigned addr;
        int unsigned     len;
        int unsigned     npkt;
        bit [31:0]       rkey;
        bit [23:0]       msn;
    } rd_t;

    typedef struct {
        omr_wire_pkt     w;
        omr_eth_frame    f;
        longint unsigned t;
    } rx_t;

    rx_t got[$];  // frames from B not yet consumed
    int unsigned n_acks;
    int unsigned n_resp_ok;
    int unsigned max_mtu;
    bit [23:0] next_psn[int unsigned];  // per QP of B: the requester's next PSN
    bit [23:0] rmsn[int unsigned];  // per QP of B: the responder's message count (Writes, Reads)
    longint unsigned src_base[int unsigned];  // per QP: its source buffer in B's memory
    int unsigned src_len;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs, string name = "read_resp");
        super.new(name, vifs, 20000000);
        max_mtu   = (CONFIG == `OMR_CFG_BOOT_25G) ? 1024 : 4096;
        n_acks    = 0;
        n_resp_ok = 0;
        src_len   = 65536 + 4096 + 64;
    endfunction

    function int unsigned mtu_of(omr_fw_qp q);
        int unsigned m;
        m = 128 << q.mtu_code;
        if (m > max_mtu) m = max_mtu;
        return m;
    endfunction

    // Every frame B sends goes to got[] with its time; ACK frames are counted here.
    task collector();
        fork
            forever begin
                omr_eth_frame f;
                rx_t          r;
                b_tx.get(f);
                r.f = f;
                r.w = omr_wire_pkt::decode(f);
                r.t = longint'($time);
                if (r.w.ok && r.w.is_ack() && r.w.synd[7:5] == `OMR_SYND_KIND_ACK) n_acks++;
                else got.push_back(r);
            end
        join_none
    endtask

    // A QP on B with a source buffer of src_len random bytes; next PSN = epsn.
    task read_qp(int unsigned qpn, bit sr, int unsigned mtu_code, bit [23:0] epsn,
                 output omr_fw_qp q);
        make_qp(qpn, sr, mtu_code, epsn, q);
        next_psn[qpn] = epsn;
        rmsn[qpn]     = '0;
        src_base[qpn] = e.fw_b.alloc_buffer(src_len, 8 * qpn % 64, 64);
        e.fw_b.fill_random(src_base[qpn], src_len);
    endtask

    // A Read of len bytes at offset off of q's source buffer at the QP's next PSN.
    function rd_t new_read(omr_fw_qp q, int unsigned off, int unsigned len);
        rd_t         r;
        int unsigned mtu;
        mtu    = mtu_of(q);
        r.q    = q;
        r.psn  = next_psn[q.qpn];
        r.addr = src_base[q.qpn] + 64'(off);
        r.len  = len;
        r.npkt = (len == 0) ? 1 : (len + mtu - 1) / mtu;
        r.rkey = 32'h0000_0101 + 32'(q.qpn);
        next_psn[q.qpn] += 24'(r.npkt);
        rmsn[q.qpn] += 24'd1;
        r.msn = rmsn[q.qpn];
        return r;
    endfunction

    function omr_eth_frame read_frame(rd_t r);
        return req(r.q, `OMR_OP_READ_REQ, r.psn, 0, r.addr, r.len, 0, 1'b1);
    endfunction

    // Wait for the next non-ACK frame from B (error after timeout cycles)
    task next_frame(string what, output rx_t r, output bit ok, input int unsigned timeout = 20000);
        int unsigned t;
        t = 0;
        // after a first error the run only drains: no more long waits
        if (omr_log::n_errors != 0) timeout = 200;
        while (got.size() == 0 && t < timeout) begin
            e.wait_cycles(8);
            t += 8;
        end
        ok = got.size() != 0;
        if (!ok) begin
            omr_log::error("READ_RESP", $sformatf("%s: no frame from B in %0d cycles", what, t));
            return;
        end
        r = got.pop_front();
    endtask

    // Check one frame against response packet i of Read r.
    function bit check_resp(string what, rd_t r, int unsigned i, rx_t x);
        string             d;
        omr_wire_pkt       w;
        int unsigned       mtu;
        int unsigned       off;
        int unsigned       plen;
        bit          [7:0] op;
        w    = x.w;
        mtu  = mtu_of(r.q);
        off  = i * mtu;
        plen = (r.len == 0) ? 0 : ((r.len - off < mtu) ? r.len - off : mtu);
        if (r.npkt == 1) op = `OMR_OP_READ_RESP_ONLY;
        else if (i == 0) op = `OMR_OP_READ_RESP_FIRST;
        else if (i == r.npkt - 1) op = `OMR_OP_READ_RESP_LAST;
        else op = `OMR_OP_READ_RESP_MIDDLE;
        d = "";
        if (!w.ok) d = {d, $sformatf(" undecodable (%s)", w.err)};
        else begin
            if (w.opcode != op) d = {d, $sformatf(" opcode %02h/%02h", w.opcode, op)};
            if (w.psn != r.psn + 24'(i))
                d = {d, $sformatf(" psn %06h/%06h", w.psn, r.psn + 24'(i))};
            if (w.dqpn != r.q.rqpn) d = {d, $sformatf(" dqpn %0d/%0d", w.dqpn, r.q.rqpn)};
            if (w.dmac != PEER_MAC) d = {d, " dmac"};
            if (w.dip != PEER_IP || w.sip != DUT_IP) d = {d, " ip addresses"};
            if (w.synd != 0) d = {d, $sformatf(" synd %02h", w.synd)};
            if (w.flags != 0) d = {d, $sformatf(" flags %02h", w.flags)};
            if (w.msn != r.msn) d = {d, $sformatf(" msn %0d/%0d", w.msn, r.msn)};
            if (w.imm != 0) d = {d, $sformatf(" imm %08h", w.imm)};
            if (w.raddr != 64'(off)) d = {d, $sformatf(" offset %0d/%0d", w.raddr, off)};
            if (w.msg_len != r.len) d = {d, $sformatf(" msg_len %0d/%0d", w.msg_len, r.len)};
            if (w.key != 0) d = {d, $sformatf(" key %0h", w.key)};
            if (w.payload_len != plen)
                d = {d, $sformatf(" payload %0d/%0d bytes", w.payload_len, plen)};
            else
                for (int unsigned b = 0; b < plen; b++) begin
                    byte unsigned exp;
                    exp = e.acc_b.read_byte(r.addr + 64'(off + b));
                    if (x.f.data[w.payload_off+b] != exp) begin
                        d = {
                            d,
                            $sformatf(
                                " payload byte %0d %02h/%02h",
                                off + b,
                                x.f.data[w.payload_off+b],
                                exp
                            )
                        };
                        break;
                    end
                end
        end
        if (d != "") begin
            omr_log::error("READ_RESP", $sformatf(
                           "%s: response %0d of %0d of the Read at PSN 0x%06h (%0d bytes) on QP B.%0d: observed/expected:%s (%s)",
                           what,
                           i,
                           r.npkt,
                           r.psn,
                           r.len,
                           r.q.qpn,
                           d,
                           w.convert2string()
                           ));
            return 1'b0;
        end
        n_resp_ok++;
        return 1'b1;
    endfunction

    // The next r.npkt frames from B are Read r's responses, in order.
    task expect_read(string what, rd_t r);
        for (int unsigned i = 0; i < r.npkt; i++) begin
            rx_t x;
            bit  ok;
            next_frame(what, x, ok);
            if (!ok) return;
            if (!check_resp(what, r, i, x)) return;
        end
    endtask

    task do_read(string what, omr_fw_qp q, int unsigned off, int unsigned len);
        rd_t r;
        r = new_read(q, off, len);
        send(read_frame(r));
        expect_read(what, r);
    endtask

    // A Write of len bytes at the QP's next PSN, and its ACK
    task do_write(omr_fw_qp q, int unsigned len);
        longint unsigned        a;
        bit              [23:0] p;
        rx_t                    x;
        int unsigned            n0;
        int unsigned            t;
        a = new_buf(len);
        allow(a, len);
        p = next_psn[q.qpn];
        next_psn[q.qpn] += 24'd1;
        rmsn[q.qpn] += 24'd1;
        n0 = n_acks;
        send(req(q, `OMR_OP_WRITE_ONLY, p, len, a, -1, int'(p[7:0])));
        t = 0;
        while (n_acks == n0 && got.size() == 0 && t < 20000) begin
            e.wait_cycles(8);
            t += 8;
        end
        if (n_acks == n0)
            omr_log::error("READ_WRITE", $sformatf(
                           "QP B.%0d: no ACK for the Write at PSN 0x%06h after the Reads", q.qpn, p
                           ));
        placed($sformatf("Write after Reads on B.%0d", q.qpn), a, len, int'(p[7:0]));
    endtask

    task phase_basic(omr_fw_qp qs[$]);
        foreach (qs[k]) begin
            int unsigned mtu;
            int unsigned lens[$];
            mtu  = mtu_of(qs[k]);
            lens = '{0, 1, mtu - 1, mtu, mtu + 1, 3 * mtu + 5, 8192, 65536 + 7};
            foreach (lens[i]) begin
                do_read($sformatf("QP B.%0d Read of %0d bytes", qs[k].qpn, lens[i]), qs[k],
                        (i * 37) % 512, lens[i]);
                if (k == 0 && i % 3 == 1) do_write(qs[k], 100 + i);
            end
        end
    endtask

    task phase_pipe(omr_fw_qp qs[$], int unsigned n);
        foreach (qs[k]) begin
            rd_t rs[$];
            for (int unsigned i = 0; i < n; i++) begin
                int unsigned len;
                len = rng.percent(20) ? rng.range(0, 16) : rng.range(1, 6 * mtu_of(qs[k]));
                rs.push_back(new_read(qs[k], rng.range(0, 4096), len));
            end
            foreach (rs[i]) e.mac_b.send(read_frame(rs[i]));
            foreach (rs[i])
            expect_read($sformatf("pipelined Read %0d on QP B.%0d", i, qs[k].qpn), rs[i]);
        end
    endtask

    // A burst of n one-MTU Reads on q, all injected at once
    task phase_table_full(omr_fw_qp q, int unsigned n);
        rd_t                rs       [$];
        int unsigned        mtu;
        int unsigned        k;
        int                 nak_at;
        bit          [31:0] tot0;
        bit          [31:0] tot1;
        bit          [ 7:0] nak_synd;
        int unsigned        quiet;
        bit          [23:0] msn0;
        mtu  = mtu_of(q);
        msn0 = rmsn[q.qpn];
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot0);
        for (int unsigned i = 0; i < n; i++) rs.push_back(new_read(q, (i * 64) % 4096, mtu));
        foreach (rs[i]) e.mac_b.send(read_frame(rs[i]));
        // responses in order for requests 0 .. K-1, one NAK at request K's PSN (it may overtake
        // responses: ACK frames go first), nothing for the requests behind K
        k      = 0;
        nak_at = -1;
        quiet  = 0;
        while (quiet < 20000) begin
            if (got.size() == 0) begin
                e.wait_cycles(8);
                quiet += 8;
                continue;
            end
            quiet = 0;
            begin
                rx_t x;
                x = got.pop_front();
                if (x.w.ok && x.w.is_ack()) begin
                    if (nak_at >= 0) begin
                        omr_log::error("READ_TABLE", $sformatf(
                                       "a second NAK in the burst (the first: syndrome 0x%02h at request %0d, PSN 0x%06h; the requests behind a NAK get no NAK of their own): %s",
                                       nak_synd,
                                       nak_at,
                                       rs[nak_at].psn,
                                       x.w.convert2string()
                                       ));
                        continue;
                    end
                    nak_at   = 0;
                    nak_synd = x.w.synd;
                    foreach (rs[i]) if (rs[i].psn == x.w.psn) nak_at = i;
                    if (rs[nak_at].psn != x.w.psn)
                        omr_log::error(
                            "READ_TABLE", $sformatf(
                            "NAK at PSN 0x%06h, the PSN of no request of the burst", x.w.psn));
                    continue;
                end
                if (k >= n) begin
                    omr_log::error("READ_TABLE", $sformatf(
                                   "a frame after all responses: %s", x.w.convert2string()));
                    continue;
                end
                void'(check_resp("table-full burst", rs[k], 0, x));
                k++;
            end
        end
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot1);
        if (tot1 != tot0)
            omr_log::error("READ_TABLE", $sformatf(
                           "%0d request frames of the burst dropped on receive (the table-full case needs them all received)",
                           tot1 - tot0
                           ));
        if (nak_at < 0)
            omr_log::error("READ_TABLE", $sformatf(
                           "table full never reached: %0d of %0d Reads answered, no NAK", k, n));
        else if (nak_synd != {`OMR_SYND_KIND_RNR, q.min_rnr})
            omr_log::error("READ_TABLE", $sformatf(
                           "table full answered with syndrome 0x%02h, an RNR NAK 0x%02h expected",
                           nak_synd,
                           {
                               `OMR_SYND_KIND_RNR, q.min_rnr
                           }
                           ));
        else if (nak_at != int'(k))
            omr_log::error("READ_TABLE", $sformatf(
                           "NAK at request %0d (PSN 0x%06h), but %0d requests were answered",
                           nak_at,
                           rs[nak_at].psn,
                           k
                           ));
        else begin
            omr_log::info("CORNER", $sformatf(
                          "read-request table full: %0d Reads answered, NAK syndrome 0x%02h at request %0d",
                          k,
                          nak_synd,
                          nak_at
                          ));
            // the requester resends from request K: served again
            next_psn[q.qpn] = rs[k].psn;
            rmsn[q.qpn]     = msn0 + 24'(k);
            for (int unsigned i = 0; i < 4; i++)
            do_read($sformatf("Read resent after the table-full NAK (%0d)", i), q, 0, mtu);
        end
    endtask

    virtual task body();
        omr_fw_qp q;
        omr_fw_qp qs[$];
        setup();
        collector();
        read_qp(3, 1'b0, `OMR_MTU_256, 24'h00_1234, q);
        qs.push_back(q);
        read_qp(4, 1'b1, `OMR_MTU_1024, 24'hFF_FFF8, q);
        qs.push_back(q);
        read_qp(5, 1'b0, (CONFIG == `OMR_CFG_BOOT_25G) ? `OMR_MTU_1024 : `OMR_MTU_4096, 24'h7F_FFFE,
                q);
        qs.push_back(q);
        phase_basic(qs);
        phase_pipe(qs, plusarg_int("pipe", 8));
        if (plusarg_int("table_full", 0) != 0) begin
            read_qp(6, 1'b0, `OMR_MTU_1024, 24'h00_0100, q);
            phase_table_full(q, plusarg_int("table_n", 400));
        end
        e.wait_cycles(2000);
        while (got.size() != 0) begin
            rx_t x;
            x = got.pop_front();
            omr_log::error("READ_RESP", $sformatf(
                           "unexpected frame from B at the end: %s", x.w.convert2string()));
        end
        omr_log::info("READ", $sformatf(
                      "%0d response frames checked, %0d ACK frames", n_resp_ok, n_acks));
    endtask
endclass
