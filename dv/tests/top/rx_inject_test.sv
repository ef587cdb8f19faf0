// rx_inject_test: base of the top-level tests that play the peer of instance B themselves: frames
// built by omr_frame_builder go straight into B's RX stream, the link from B to A is disabled and
// B's TX frames are taken and judged by the test (the scoreboard ignores B's frames and CQEs; it
// still flags any memory write of B outside the regions the test registers, so a packet that must
// place nothing and writes anyway fails). B is 02:4f:4d:52:00:01 / 10.77.0.1, UDP port 0x4D52, the
// peer 02:4f:4d:52:00:02 / 10.77.0.2; B's QPs send their ACKs to remote QPN qpn + 7 with CQ 1.
// Helpers: make_qp() creates a QP on B (mode, MTU, expected PSN); req() builds a request frame
// for it; send() injects a frame and waits until its last beat is in; expect_resp() waits for the
// next frame from B and checks it is an ACK or NAK of the given syndrome and PSN (and MSN when
// given); expect_silence() checks that B sends nothing for a while; placed() and unwritten()
// check B's memory through the backdoor; expect_drop() checks RX_DROP_TOTAL and RX_DROP_LAST
// after a frame. Counters are read at the end by the derived test.
class rx_inject_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [47:0] DUT_MAC = 48'h02_4f_4d_52_00_01;
    localparam bit [47:0] PEER_MAC = 48'h02_4f_4d_52_00_02;
    localparam bit [31:0] DUT_IP = 32'h0a_4d_00_01;
    localparam bit [31:0] PEER_IP = 32'h0a_4d_00_02;

    omr_fw_cq cq;
    mailbox #(omr_eth_frame) b_tx;
    omr_fw_qp qps[int unsigned];
    longint unsigned next_buf;  // destination buffers in B's memory, fresh for every packet
    bit [31:0] drop_total;  // RX_DROP_TOTAL after the last expect_drop() or sync_drops()
    int unsigned n_resp_checked;
    int unsigned resp_timeout;

    function new(string name, `OMR_TB_VIFS_T(CONFIG) vifs, longint unsigned watchdog_cycles);
        super.new(name, vifs, watchdog_cycles);
        next_buf       = 64'h0000_0400_0000;
        n_resp_checked = 0;
        resp_timeout   = 4000;
    endfunction

    // Bring both instances up with B as the receiver of injected frames.
    task setup();
        e.fw_b.src_mac = DUT_MAC;
        e.fw_b.src_ip  = DUT_IP;
        e.fw_a.src_mac = PEER_MAC;
        e.fw_a.src_ip  = PEER_IP;
        e.link.set_enabled(OMR_LINK_B2A, 1'b0);
        e.sb.ignore["B"] = 1'b1;
        e.fw_b.polling   = 1'b0;
        e.sb.set_addr("B", e.fw_b.src_mac, e.fw_b.src_ip, e.fw_b.udp_port);
        b_tx                   = e.mac_b.tx_frames();
        pcap_may_be_empty["A"] = 1'b1;
        frame_sequence         = 1'b0;  // B's ACKs answer injected frames, not a requester of A
        e.read_counters_at_end = 1'b0;
        e.bring_up();
        e.create_cq("B", 1, 8, cq);
        e.sb.add_region("B", 64'h0000_1800_0000, 128 * longint'(e.num_qp), "ctx");
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, drop_total);
        check_builder();
    endtask

    // The frame builder against the scapy-built control frame of the malformed-frame set
    task check_builder();
        omr_frame_builder b;
        omr_eth_frame     ref_f;
        omr_eth_frame     f;
        string            diff;
        b         = new();
        b.dmac    = DUT_MAC;
        b.smac    = PEER_MAC;
        b.sip     = PEER_IP;
        b.dip     = DUT_IP;
        b.sport   = 16'hC001;
        b.opcode  = `OMR_OP_WRITE_ONLY;
        b.psn     = 24'h10;
        b.dqpn    = 24'd1;
        b.msn     = 24'd1;
        b.raddr   = 64'h10000;
        b.key     = 32'h101;
        b.msg_len = 32'd64;
        for (int i = 0; i < 64; i++) b.payload.push_back(byte'(i * 7 + 3));
        f     = b.build();
        ref_f = new();
        if (!ref_f.load_hex({repo_root(), "/dv/tests/cases/rx_malformed/good_write_only.hex"}))
            return;
        if (!ref_f.compare(f, diff))
            omr_log::error("FRAME_BUILDER", {"built frame differs from good_write_only.hex: ", diff
                           });
    endtask

    // A QP on B: mode (GBN or SR), MTU code, expected PSN; in ready-to-send unless to_rts is 0.
    task make_qp(int unsigned qpn, bit sr, int unsigned mtu_code, bit [23:0] epsn,
                 output omr_fw_qp q, input bit to_rts = 1'b1);
        q           = new("B", qpn);
        q.dmac      = PEER_MAC;
        q.dip       = PEER_IP;
        q.rqpn      = 24'(qpn + 7);
        q.init_psn  = 24'h000100;
        q.init_epsn = epsn;
        q.rcq       = 1;
        q.scq       = 1;
        q.retx_mode = sr;
        q.mtu_code  = 3'(mtu_code);
        e.fw_b.create_qp(q, 1'b1, to_rts);
        qps[qpn] = q;
    endtask

    // Post a one-segment receive WQE on q and ring its RQ doorbell.
    task post_recv(omr_fw_qp q);
        omr_fw_wqe rw;
        rw = new();
        rw.add_sge(64'h0000_0300_0000, 64);
        e.fw_b.post_recv(q, rw);
        e.fw_b.ring_rq(q);
    endtask

    // A fresh destination buffer of len bytes (64 guard bytes each side, never written).
    function longint unsigned new_buf(int unsigned len);
        longint unsigned a;
        a        = next_buf + 64;
        next_buf = (a + 64'(len) + 64 + 63) & ~64'd63;
        return a;
    endfunction

    // A request frame for QP q of B: opcode, PSN, payload of len bytes (pattern from seed) at
    // raddr, message length msg_len (default len), MSN 1, ack-request bit set.
    function omr_eth_frame req(omr_fw_qp q, bit [7:0] opcode, bit [23:0] psn, int unsigned len,
                               longint unsigned raddr, longint msg_len = -1, int seed = 0,
                               bit ack_req = 1'b1, bit [31:0] imm = 32'h0);
        omr_frame_builder b;
        b         = new();
        b.dmac    = DUT_MAC;
        b.smac    = PEER_MAC;
        b.sip     = PEER_IP;
        b.dip     = DUT_IP;
        b.sport   = 16'hC000 | 16'(q.qpn + 7);
        b.opcode  = opcode;
        b.psn     = psn;
        b.flags   = ack_req ? 8'h80 : 8'h00;
        b.dqpn    = 24'(q.qpn);
        b.msn     = 24'd1;
        b.raddr   = 64'(raddr);
        b.key     = 32'h101;
        b.msg_len = (msg_len < 0) ? 32'(len) : 32'(msg_len);
        b.imm     = imm;
        for (int unsigned i = 0; i < len; i++) b.payload.push_back(byte'(i * 13 + 5 + seed));
        return b.build();
    endfunction

    static function byte unsigned pat(int unsigned i, int seed);
        return byte'(i * 13 + 5 + seed);
    endfunction

    // Inject one frame into B's RX and wait until its last beat was driven.
    task send(omr_eth_frame f);
        longint unsigned n0;
        n0 = e.mac_b.rx.n_frames;
        e.mac_b.send(f);
        while (e.mac_b.rx.n_frames == n0) e.wait_cycles(4);
    endtask

    // The next frame from B: an ACK frame with syndrome synd and PSN psn to the peer (MSN
    // checked when msn >= 0).
    task expect_resp(string what, omr_fw_qp q, bit [7:0] synd, bit [23:0] psn, int msn = -1);
        omr_eth_frame a;
        omr_wire_pkt  w;
        int unsigned  t;
        t = 0;
        while (b_tx.num() == 0 && t < resp_timeout) begin
            e.wait_cycles(8);
            t += 8;
        end
        if (b_tx.num() == 0) begin
            omr_log::error(
                "RX_RESP", $sformatf(
                "%s: no frame from B; expected syndrome 0x%02h PSN 0x%06h", what, synd, psn));
            return;
        end
        void'(b_tx.try_get(a));
        w = omr_wire_pkt::decode(a);
        if (!w.ok || !w.is_ack() || w.synd != synd || w.psn != psn ||
            w.dqpn != 24'(q.qpn + 7) || w.dmac != PEER_MAC || w.dip != PEER_IP ||
            (msn >= 0 && w.msn != 24'(msn)))
            omr_log::error("RX_RESP", $sformatf(
                           "%s: B sent %s; expected an ACK frame with syndrome 0x%02h PSN 0x%06h%s to QPN %0d",
                           what,
                           w.convert2string(),
                           synd,
                           psn,
                           (msn >= 0) ? $sformatf(
                               " MSN %0d", msn
                           ) : "",
                           q.qpn + 7
                           ));
        else n_resp_checked++;
    endtask

    // B sends nothing for cycles cycles.
    task expect_silence(string what, int unsigned cycles = 800);
        e.wait_cycles(cycles);
        while (b_tx.num() != 0) begin
            omr_eth_frame a;
            void'(b_tx.try_get(a));
            omr_log::error(
                "RX_RESP", $sformatf(
                "%s: unexpected frame from B: %s", what, omr_wire_pkt::decode(a).convert2string()));
        end
    endtask

    // The payload of a request (built by req() with seed) is in B's memory at raddr.
    task placed(string what, longint unsigned raddr, int unsigned len, int seed = 0);
        int unsigned bad;
        int unsigned t;
        t = 0;
        // the write may still be in flight: wait for its last byte
        while (len != 0 && !e.acc_b.is_written(
            raddr + 64'(len - 1)
        ) && t < 2000) begin
            e.wait_cycles(8);
            t += 8;
        end
        bad = 0;
        for (int unsigned i = 0; i < len; i++)
            if (!e.acc_b.is_written(
                    raddr + 64'(i)
                ) || e.acc_b.read_byte(
                    raddr + 64'(i)
                ) != pat(
                    i, seed
                ))
                bad++;
        for (int unsigned g = 1; g <= 64; g++)
            if (e.acc_b.is_written(
                    raddr - 64'(g)
                ) || e.acc_b.is_written(
                    raddr + 64'(len + g - 1)
                )) begin
                omr_log::error("RX_GUARD", $sformatf(
                               "%s: guard byte written around 0x%0h", what, raddr));
                break;
            end
        if (bad != 0)
            omr_log::error("RX_PLACE", $sformatf(
                           "%s: %0d of %0d bytes at 0x%0h not placed as sent", what, bad, len, raddr
                           ));
    endtask

    // Nothing of len bytes at raddr (nor the 64 guard bytes on each side) was written.
    function void unwritten(string what, longint unsigned raddr, int unsigned len);
        for (longint unsigned a = raddr - 64; a < raddr + 64'(len) + 64; a++) begin
            if (e.acc_b.is_written(a)) begin
                omr_log::error("RX_PLACE", $sformatf(
                               "%s: byte 0x%0h written, but the packet to 0x%0h must place nothing",
                               what,
                               a,
                               raddr
                               ));
                return;
            end
        end
    endfunction

    // Register a buffer the test expects B to write (else the scoreboard flags the write).
    function void allow(longint unsigned raddr, int unsigned len);
        if (len != 0) e.sb.add_region("B", raddr, len, "dest");
    endfunction

    // After a frame: exactly n more drops in RX_DROP_TOTAL; when n != 0 the last-drop record
    // has reason reason (any when negative) and QPN qpn (any when negative).
    task expect_drop(string what, int unsigned n, int reason = -1, int qpn = -1);
        bit          [31:0] tot;
        bit          [31:0] last;
        int unsigned        t;
        t = 0;
        do begin
            e.wait_cycles(16);
            t += 16;
            e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot);
        end while (tot - drop_total < n && t < 2000);
        e.wait_cycles(32);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_LAST, last);
        if (tot - drop_total != n)
            omr_log::error("RX_DROP", $sformatf(
                           "%s: RX_DROP_TOTAL %0d -> %0d, expected %0d more (last reason %0d qpn 0x%0h)",
                           what,
                           drop_total,
                           tot,
                           n,
                           last[3:0],
                           last[31:8]
                           ));
        else if (n != 0 && ((reason >= 0 && last[3:0] != 4'(reason)) ||
                            (qpn >= 0 && last[31:8] != 24'(qpn))))
            omr_log::error("RX_DROP", $sformatf(
                           "%s: RX_DROP_LAST reason %0d qpn 0x%0h, expected reason %0d qpn 0x%0h",
                           what,
                           last[3:0],
                           last[31:8],
                           reason,
                           qpn
                           ));
        drop_total = tot;
    endtask

    // Read B's counters and compare those named in exp (names of omr_top_env's counters).
    task check_counters(longint unsigned exp[string]);
        e.read_counters("B");
        foreach (exp[n]) begin
            if (e.counter("B", n) != exp[n])
                omr_log::error("RX_COUNT", $sformatf(
                               "B counter %s: %0d, expected %0d", n, e.counter("B", n), exp[n]));
            else omr_log::info("RX_COUNT", $sformatf("B counter %s: %0d as expected", n, exp[n]));
        end
    endtask
endclass
