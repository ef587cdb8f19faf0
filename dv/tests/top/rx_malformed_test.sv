// rx_malformed: every frame of dv/tests/cases/rx_malformed (built by make_rx_cases.py, one per
// check on receive, listed in its index.txt) is sent into B's RX stream, one at a time. B is
// 02:4f:4d:52:00:01 / 10.77.0.1, UDP port 0x4D52, with QP 1 (and QP 64 in enclosure-100g) in
// ready-to-send, expected PSN 0x10, peer 02:4f:4d:52:00:02 / 10.77.0.2. For each frame:
// - expected drop reason (index column of the configuration): RX_DROP_TOTAL advances by one,
//   RX_DROP_LAST.reason is the reason and, for the checks after the UDP header, .qpn is the
//   frame's destination QPN; no write to memory, no ACK;
// - expected to pass (OMR_DROP_NONE): RX_DROP_TOTAL unchanged, the 64 payload bytes at the
//   frame's remote address in B's memory, one ACK frame from B (PSN 0x10, MSN 1, to the peer);
//   the Write with immediate gives the receive CQE. QP 1 (or 64) is created again before each
//   such frame so that PSN 0x10 is expected again.
// At the end the drop counters (counter events 48 + reason) must equal the number of frames
// expected with each reason. The link from B to A is disabled; A only idles.
// +index=<file> sends the frames of another index of the folder instead (fields.txt: fields
// that are not checked, stacked VLAN tags), +index=none none; +runts=<file> then sends the
// runts of that list, each after its predecessor frame: every runt must be dropped with reason
// LENGTH and last-drop QPN 0 whatever came before it.
class rx_malformed_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    omr_fw_qp qp1;
    omr_fw_qp qp64;
    omr_fw_cq cq;
    mailbox #(omr_eth_frame) b_tx;
    int unsigned n_recv_cqes;
    int unsigned n_frames;
    int unsigned n_checked;
    int unsigned per_reason[int];

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rx_malformed", vifs, 6000000);
    endfunction

    static function int reason_code(string s);
        case (s)
            "OMR_DROP_NONE": return `OMR_DROP_NONE;
            "OMR_DROP_MAC_ERR": return `OMR_DROP_MAC_ERR;
            "OMR_DROP_ETHERTYPE": return `OMR_DROP_ETHERTYPE;
            "OMR_DROP_IP_HDR": return `OMR_DROP_IP_HDR;
            "OMR_DROP_IP_CSUM": return `OMR_DROP_IP_CSUM;
            "OMR_DROP_LENGTH": return `OMR_DROP_LENGTH;
            "OMR_DROP_UDP_PORT": return `OMR_DROP_UDP_PORT;
            "OMR_DROP_UDP_CSUM": return `OMR_DROP_UDP_CSUM;
            "OMR_DROP_CRC": return `OMR_DROP_CRC;
            "OMR_DROP_OPCODE": return `OMR_DROP_OPCODE;
            "OMR_DROP_QPN": return `OMR_DROP_QPN;
            "OMR_DROP_QP_STATE": return `OMR_DROP_QP_STATE;
            "OMR_DROP_BUF_FULL": return `OMR_DROP_BUF_FULL;
            "OMR_DROP_TOO_LONG": return `OMR_DROP_TOO_LONG;
            default: return -1;
        endcase
    endfunction

    task make_qp(int unsigned qpn, output omr_fw_qp q);
        q           = new("B", qpn);
        q.dmac      = 48'h02_4f_4d_52_00_02;
        q.dip       = 32'h0a_4d_00_02;
        q.rqpn      = 24'(qpn + 7);
        q.init_psn  = 24'h000100;
        q.init_epsn = 24'h000010;
        q.rcq       = 1;
        q.scq       = 1;
        q.mtu_code  = `OMR_MTU_1024;
        e.fw_b.create_qp(q);
    endtask

    // Recreate the QP a passing frame goes to, with a receive WQE posted.
    task prepare_qp(int unsigned qpn);
        omr_fw_qp  q;
        omr_fw_wqe rw;
        make_qp(qpn, q);
        rw = new();
        rw.add_sge(64'h0000_0300_0000, 64);
        e.fw_b.post_recv(q, rw);
        e.fw_b.ring_rq(q);
        if (qpn == 1) qp1 = q;
        else qp64 = q;
    endtask

    // Expected reasons of the frames of one index file (column of this configuration)
    function bit load_index(string path, output string files[$], ref int reasons[string],
                            ref bit tusers[string]);
        int    fd;
        string line;
        files.delete();
        fd = $fopen(path, "r");
        if (fd == 0) begin
            omr_log::error("RX_CASES", {"cannot open ", path});
            return 1'b0;
        end
        while (!$feof(
            fd
        )) begin
            string fname;
            string r_enc;
            string r_boot;
            int    tuser;
            int    exp;
            line = "";
            if ($fgets(line, fd) == 0) break;
            if (line.len() == 0 || line[0] == "#") continue;
            if ($sscanf(line, "%s %s %s %d", fname, r_enc, r_boot, tuser) != 4) continue;
            exp = reason_code((CONFIG == `OMR_CFG_BOOT_25G) ? r_boot : r_enc);
            if (exp < 0) begin
                omr_log::error("RX_CASES", {"unknown reason in ", line});
                continue;
            end
            files.push_back(fname);
            reasons[fname] = exp;
            tusers[fname]  = (tuser != 0);
        end
        $fclose(fd);
        return 1'b1;
    endfunction

    // Send one frame into B's RX and check its outcome: a drop with reason exp (and, when
    // qpn_zero, a last-drop QPN of 0), or for OMR_DROP_NONE the placement, ACK and CQE.
    task send_case(string fname, omr_eth_frame f, int exp, bit qpn_zero = 1'b0);
        omr_wire_pkt            w;
        bit              [31:0] tot0;
        bit              [31:0] tot1;
        bit              [31:0] last;
        longint unsigned        frames_before;
        int unsigned            t;
        w = omr_wire_pkt::decode(f);
        if (exp == `OMR_DROP_NONE) prepare_qp(w.dqpn);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot0);
        frames_before = e.mac_b.rx.n_frames;
        e.mac_b.send(f);
        while (e.mac_b.rx.n_frames == frames_before) e.wait_cycles(8);
        if (exp != `OMR_DROP_NONE) begin
            // the drop is counted within a few hundred cycles of the last beat
            t = 0;
            do begin
                e.wait_cycles(16);
                t += 16;
                e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot1);
            end while (tot1 == tot0 && t < 1200);
            e.wait_cycles(16);
        end else begin
            e.wait_cycles(400);
        end
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_TOTAL, tot1);
        e.fw_b.rd(omr_fw_agent::REG_RX_DROP_LAST, last);
        n_frames++;
        if (!per_reason.exists(exp)) per_reason[exp] = 0;
        per_reason[exp]++;
        if (exp != `OMR_DROP_NONE) begin
            if (tot1 != tot0 + 1 || last[3:0] != 4'(exp))
                omr_log::error("RX_DROP", $sformatf(
                               "%s: RX_DROP_TOTAL %0d -> %0d, RX_DROP_LAST reason %0d qpn 0x%0h; expected one drop with reason %0d",
                               fname,
                               tot0,
                               tot1,
                               last[3:0],
                               last[31:8],
                               exp
                               ));
            else if (qpn_zero && last[31:8] != 0)
                omr_log::error("RX_DROP", $sformatf(
                               "%s: RX_DROP_LAST qpn 0x%0h, expected 0 (dropped before the transport header)",
                               fname,
                               last[31:8]
                               ));
            else if ((exp == `OMR_DROP_UDP_PORT || exp == `OMR_DROP_UDP_CSUM ||
                      exp == `OMR_DROP_CRC || exp == `OMR_DROP_OPCODE ||
                      exp == `OMR_DROP_QPN) && last[31:8] != w.dqpn)
                omr_log::error("RX_DROP", $sformatf(
                               "%s: RX_DROP_LAST qpn 0x%0h, expected the frame's 0x%0h",
                               fname,
                               last[31:8],
                               w.dqpn
                               ));
            else n_checked++;
        end else begin
            if (tot1 != tot0)
                omr_log::error("RX_DROP", $sformatf(
                               "%s: expected to pass, but RX_DROP_TOTAL %0d -> %0d (last reason %0d)",
                               fname,
                               tot0,
                               tot1,
                               last[3:0]
                               ));
            check_passed(fname, f, w);
        end
        omr_log::info("RX_CASES", $sformatf(
                      "%s: expected %0d, drop total %0d -> %0d, last reason %0d qpn 0x%0h",
                      fname,
                      exp,
                      tot0,
                      tot1,
                      last[3:0],
                      last[31:8]
                      ));
    endtask

    virtual task body();
        string       root;
        string       dir;
        string       index_name;
        string       runts_name;
        string       files      [$];
        int          reasons    [string];
        bit          tusers     [string];
        int unsigned n_runts;
        root = repo_root();
        dir  = {root, "/dv/tests/cases/rx_malformed"};
        if (!$value$plusargs("index=%s", index_name)) index_name = "index.txt";
        if (!$value$plusargs("runts=%s", runts_name)) runts_name = "";
        e.fw_b.src_mac = 48'h02_4f_4d_52_00_01;
        e.fw_b.src_ip  = 32'h0a_4d_00_01;
        e.fw_a.src_mac = 48'h02_4f_4d_52_00_02;
        e.fw_a.src_ip  = 32'h0a_4d_00_02;
        e.link.set_enabled(OMR_LINK_B2A, 1'b0);
        e.sb.ignore["B"] = 1'b1;
        e.fw_b.polling   = 1'b0;
        n_recv_cqes      = 0;
        n_frames         = 0;
        n_checked        = 0;
        e.sb.set_addr("B", e.fw_b.src_mac, e.fw_b.src_ip, e.fw_b.udp_port);
        b_tx                   = e.mac_b.tx_frames();
        pcap_may_be_empty["A"] = 1'b1;
        frame_sequence         = 1'b0;  // every ACK answers the same PSN of a recreated QP
        e.bring_up();
        e.create_cq("B", 1, 6, cq);
        e.sb.add_region("B", 64'h10000, 64, "other");
        e.sb.add_region("B", 64'h0000_1800_0000, 128 * longint'(e.num_qp), "ctx");
        // the frames of index.txt are always loaded: the runts name them as predecessors
        if (!load_index({dir, "/index.txt"}, files, reasons, tusers)) return;
        if (index_name != "none") begin
            if (index_name != "index.txt" && !load_index(
                    {dir, "/", index_name}, files, reasons, tusers
                ))
                return;
            foreach (files[i]) begin
                omr_eth_frame f;
                f = new();
                if (!f.load_hex({dir, "/", files[i]})) continue;
                f.tuser = tusers[files[i]];
                send_case(files[i], f, reasons[files[i]]);
            end
            if (n_frames < 10)
                omr_log::error("RX_CASES", $sformatf("only %0d frames in %s", n_frames, index_name
                               ));
        end
        n_runts = 0;
        if (runts_name != "") begin
            int    fd;
            string line;
            fd = $fopen({dir, "/", runts_name}, "r");
            if (fd == 0) begin
                omr_log::error("RX_CASES", {"cannot open ", dir, "/", runts_name});
                return;
            end
            while (!$feof(
                fd
            )) begin
                string        pred;
                string        src;
                int           len;
                omr_eth_frame p;
                omr_eth_frame r;
                line = "";
                if ($fgets(line, fd) == 0) break;
                if (line.len() == 0 || line[0] == "#") continue;
                if ($sscanf(line, "%s %s %d", pred, src, len) != 3) continue;
                if (!reasons.exists(pred)) begin
                    omr_log::error("RX_CASES", {"runt predecessor not in index.txt: ", line});
                    continue;
                end
                p = new();
                r = new();
                if (!p.load_hex({dir, "/", pred}) || !r.load_hex({dir, "/", src})) continue;
                p.tuser = tusers[pred];
                if (len < 1 || len >= r.data.size()) begin
                    omr_log::error("RX_CASES", {"runt length out of range: ", line});
                    continue;
                end
                while (r.data.size() > len) void'(r.data.pop_back());
                send_case(pred, p, reasons[pred]);
                send_case($sformatf("runt of %0d bytes of %s after %s", len, src, pred), r,
                          `OMR_DROP_LENGTH, 1'b1);
                n_runts++;
            end
            $fclose(fd);
            if (n_runts < 100)
                omr_log::error("RX_CASES", $sformatf("only %0d runts in %s", n_runts, runts_name));
        end
        // ACK frames: one per passing frame, nothing else
        e.wait_cycles(2000);
        if (b_tx.num() != 0)
            omr_log::error("RX_ACK", $sformatf("%0d unexpected frames from B", b_tx.num()));
        e.read_counters("B");
        foreach (per_reason[r]) begin
            if (r == `OMR_DROP_NONE) continue;
            if (e.counter("B", $sformatf("rx_drop_%0d", r)) != per_reason[r])
                omr_log::error("RX_COUNT", $sformatf(
                               "drop counter of reason %0d counts %0d, %0d frames sent",
                               r,
                               e.counter(
                                   "B", $sformatf("rx_drop_%0d", r)
                               ),
                               per_reason[r]
                               ));
        end
        omr_log::info("RX_CASES", $sformatf(
                      "%0d frames, %0d drops checked, %0d runts", n_frames, n_checked, n_runts));
        e.read_counters_at_end = 1'b0;
    endtask

    // A frame that passes the RX parser: payload placed, one ACK, receive CQE for _IMM.
    task check_passed(string fname, omr_eth_frame f, omr_wire_pkt w);
        omr_eth_frame a;
        omr_wire_pkt  aw;
        int           bad;
        int           t;
        bad = 0;
        for (int unsigned i = 0; i < w.payload_len; i++)
            if (e.acc_b.read_byte(w.raddr + 64'(i)) != f.data[w.payload_off+i]) bad++;
        if (bad != 0)
            omr_log::error("RX_PLACE", $sformatf(
                           "%s: %0d of %0d payload bytes at 0x%0h differ from the frame",
                           fname,
                           bad,
                           w.payload_len,
                           w.raddr
                           ));
        t = 0;
        while (b_tx.num() == 0 && t < 4000) begin
            e.wait_cycles(8);
            t += 8;
        end
        if (b_tx.num() == 0) begin
            omr_log::error("RX_ACK", $sformatf("%s: no ACK from B", fname));
            return;
        end
        void'(b_tx.try_get(a));
        aw = omr_wire_pkt::decode(a);
        if (!aw.ok || !aw.is_ack() || aw.synd != 0 || aw.psn != w.psn || aw.msn != 24'd1 ||
            aw.dqpn != w.dqpn + 7 || aw.dmac != 48'h02_4f_4d_52_00_02 || aw.dip != 32'h0a_4d_00_02)
            omr_log::error("RX_ACK", $sformatf(
                           "%s: ACK from B wrong: %s (expected PSN 0x%06h, MSN 1, QPN %0d)",
                           fname,
                           aw.convert2string(),
                           w.psn,
                           w.dqpn + 7
                           ));
        if (w.opcode == `OMR_OP_WRITE_ONLY_IMM) begin
            omr_cqe c;
            // read the next slot of CQ 1 through the backdoor (the scoreboard ignores B here)
            t = 0;
            while (e.acc_b.read_byte(
                cq.slot_addr(16'(n_recv_cqes)) + 31
            ) != 8'h01 && t < 4000) begin
                e.wait_cycles(8);
                t += 8;
            end
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(n_recv_cqes)), 32));
            n_recv_cqes++;
            if (t >= 4000) begin
                omr_log::error("RX_CQE", $sformatf("%s: no receive CQE in CQ 1", fname));
            end else if (c.opcode != `OMR_CQE_OP_RECV_WRITE_IMM || c.imm != w.imm ||
                         c.byte_len != w.msg_len || c.qpn != w.dqpn || c.wqe_idx != 0 ||
                         c.wr_id != 0 || c.flags != 8'h03 || c.status != 0 || !c.reserved_zero())
            begin
                omr_log::error("RX_CQE", $sformatf(
                               "%s: receive CQE wrong: %s", fname, c.convert2string()));
            end
        end
    endtask
endclass
