// seg_recreate: a requester QP created again while a long turn of its earlier life is in
// progress, with instance B as the requester (rx_inject_err_test: the test plays the peer).
// Rules: Data structures document, QP context (firmware creates a QP by writing the whole line
// in the reset state with the initial PSNs, then word 0 ready-to-send; words 6 to 8 belong to
// the segmenter); Architecture document, "QP notice" (a notice of the reset or init state
// ends the QP's work in every unit; a packet command already presented completes by its
// handshake); Transport document (the new life sends from its own initial PSN).
// Scenario (boot-25g, MTU 256, Go-Back-N, timeout code 0: no retransmission, burst 0: 256
// packets a turn): QP 20 of B, initial PSN p1 from the seed, posts one Write of +pkts1 packets
// (default 128, one turn) from buffer A. Once +trig frames of it have left B (+case=seg, MAC
// always ready), firmware writes word 0 with the reset state (the reset notice), then creates
// the QP again: the whole line in the reset state with initial PSN p2 = p1 + 0x1000 (+ring=new:
// new rings; +ring=same: the same SQ ring, its index 0 rewritten with the new life's WQE), then
// word 0 ready-to-send. The corner is checked with the probes (omr_tb_probe_pkg::sr_*; a run
// that misses it fails with CORNER_SEG_RECREATE): the earlier life's turn was handed to the
// segmenter before the reset notice, had packet commands left, and its turn done was not taken
// before the notice.
// Checks (SEG_RECREATE): after the notice the segmenter hands out at most one packet command of
// the earlier life (the one presented then), and B sends at most the earlier-life frames whose
// commands had reached the TX frame builder by the notice, plus that one; the earlier turn's
// turn done is taken (its slot freed) within 20,000 cycles; words 6 to 8 of the new life, read
// back through the debug window before its first doorbell (and after the earlier turn ended),
// are those firmware wrote, and word 0 is ready-to-send. Then the new life posts a Write of 3
// packets from buffer C: its frames carry PSNs p2, p2 + 1, p2 + 2, its remote address and C's
// bytes; the peer's ACK at p2 + 2 completes it (a send CQE of its wr_id, status 0).
// Control (+control=1): the reset write only once the earlier life's Write was all sent and its
// turn done taken; every other check is the same (and must pass on any tree). txb_recreate_test
// derives from this class (+case=txb).
class seg_recreate_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 20;
    localparam int unsigned MTU = 256;
    localparam int unsigned NEW_PKTS = 3;
    localparam int unsigned NEW_LEN = 2 * MTU + 88;
    localparam bit [63:0] RADDR_OLD = 64'h0000_0600_0000;
    localparam bit [63:0] RADDR_NEW = 64'h0000_0700_0000;
    localparam bit [63:0] WR_ID_OLD = 64'h0000_0000_0000_A001;
    localparam bit [63:0] WR_ID_NEW = 64'h0000_0000_0000_B001;
    localparam bit [3:0] AEQ_QP_ERROR = 4'd4;  // Data structures document, event code 4

    string kind;  // "seg" or "txb"
    bit same_ring;
    bit control;  // the reset write only after the earlier turn ended
    int unsigned pkts1;  // packets of the earlier life's Write
    bit [23:0] p1;  // initial PSN of the earlier life
    bit [23:0] p2;  // initial PSN of the new life
    longint unsigned buf_a;  // the earlier life's source buffer
    longint unsigned buf_c;  // the new life's source buffer
    longint unsigned t_notice;  // the reset notice taken ($time)
    int unsigned n_old_frames;  // frames of the earlier life's Write B sent
    int first_new;  // index in got[] of the new life's first frame, -1 when none

    function new(`OMR_TB_VIFS_T(CONFIG) vifs, string name = "seg_recreate");
        super.new(name, vifs, 2000000);
        kind = "seg";
    endfunction

    function void probe_clear();
        omr_tb_probe_pkg::sr_sched_t.delete();
        omr_tb_probe_pkg::sr_pkt_t.delete();
        omr_tb_probe_pkg::sr_pkt_psn.delete();
        omr_tb_probe_pkg::sr_wr_t.delete();
        omr_tb_probe_pkg::sr_wr_mask.delete();
        omr_tb_probe_pkg::sr_turn_t.delete();
        omr_tb_probe_pkg::sr_turn_reason.delete();
        omr_tb_probe_pkg::sr_turn_pkts.delete();
        omr_tb_probe_pkg::sr_txb_pkt_t.delete();
        omr_tb_probe_pkg::sr_txb_pkt_psn.delete();
        omr_tb_probe_pkg::sr_fstart_t.delete();
        omr_tb_probe_pkg::rr_notice_t.delete();
        omr_tb_probe_pkg::rr_notice_qpn.delete();
    endfunction

    // Number of entries of a probe's time record at or before time t
    static function int unsigned n_upto(ref longint unsigned q[$], input longint unsigned t);
        int unsigned n;
        n = 0;
        foreach (q[i]) if (q[i] <= t) n++;
        return n;
    endfunction

    // Cycles of B's core clock between two $time values
    static function longint cycles(longint unsigned from, longint unsigned to);
        return (longint'(to) - longint'(from)) / longint'(CORE_PS);
    endfunction

    // 1 when PSN psn is one of the n PSNs from base on (mod 2^24)
    static function bit psn_in(bit [23:0] psn, bit [23:0] base, int unsigned n);
        return int'(24'(psn - base)) < n;
    endfunction

    // A request frame of QP QPN from B (to its peer, remote QPN QPN + 7)
    function bit is_req(omr_wire_pkt w);
        return w.ok && !w.is_ack() && w.dqpn == 24'(QPN + 7);
    endfunction

    // An ACK frame from the peer to QP q of B: PSN, syndrome 0, MSN.
    function omr_eth_frame ack(omr_fw_qp q, bit [23:0] psn, bit [23:0] msn);
        omr_frame_builder b;
        b        = new();
        b.dmac   = DUT_MAC;
        b.smac   = PEER_MAC;
        b.sip    = PEER_IP;
        b.dip    = DUT_IP;
        b.sport  = 16'hC000 | 16'(q.qpn + 7);
        b.opcode = `OMR_OP_ACK;
        b.psn    = psn;
        b.flags  = 8'h00;
        b.dqpn   = 24'(q.qpn);
        b.synd   = 8'h00;
        b.msn    = msn;
        return b.build();
    endfunction

    // One-SGE signaled Write WQE of len bytes from src to raddr
    function omr_fw_wqe wr_wqe(longint unsigned src, int unsigned len, bit [63:0] raddr,
                               bit [63:0] wr_id);
        omr_fw_wqe w;
        w = new();
        w.add_sge(src, len);
        w.length   = len;
        w.raddr    = raddr;
        w.signaled = 1'b1;
        w.wr_id    = wr_id;
        return w;
    endfunction

    // q's attributes for either life (initial PSN psn)
    function void qp_attr(omr_fw_qp q, bit [23:0] psn);
        q.dmac        = PEER_MAC;
        q.dip         = PEER_IP;
        q.rqpn        = 24'(QPN + 7);
        q.init_psn    = psn;
        q.init_epsn   = 24'h00_0100;
        q.rcq         = 1;
        q.scq         = 1;
        q.retx_mode   = `OMR_RETX_GBN;
        q.mtu_code    = `OMR_MTU_256;
        q.burst       = 8'd0;  // 256 packets a turn
        q.timeout     = 5'd0;  // no retransmit timer
        q.retry_limit = 3'd7;
    endfunction

    // A request frame of the earlier life's Write (PSN in p1 .. p1 + pkts1 - 1, its remote range)
    function bit is_old(omr_wire_pkt w);
        return is_req(w) && psn_in(w.psn, p1, pkts1) && w.raddr >= RADDR_OLD &&
            w.raddr < RADDR_OLD + 64'(pkts1 * MTU);
    endfunction

    // The earlier-life request frames in got[]
    function int unsigned count_old();
        int unsigned n;
        n = 0;
        foreach (got[i]) if (is_old(got[i])) n++;
        return n;
    endfunction

    // Wait up to n cycles until got[] holds at least k earlier-life frames
    task wait_old(int unsigned k, int unsigned n);
        for (int unsigned t = 0; t < n && count_old() < k; t += 4) e.wait_cycles(4);
    endtask

    // The first QP notice of QPN at or after time t0 (0 when none)
    function longint unsigned notice_after(longint unsigned t0);
        foreach (omr_tb_probe_pkg::rr_notice_t[i])
        if (omr_tb_probe_pkg::rr_notice_qpn[i] == QPN && omr_tb_probe_pkg::rr_notice_t[i] >= t0)
            return omr_tb_probe_pkg::rr_notice_t[i];
        return 0;
    endfunction

    // The corner: the earlier turn handed to the segmenter before the notice, with commands
    // left, and its turn done not taken before the notice.
    function void check_corner(longint unsigned t_ring);
        string       why;
        int unsigned n_cmd;
        why   = "";
        n_cmd = n_upto(omr_tb_probe_pkg::sr_pkt_t, t_notice);
        if (!omr_tb_probe_pkg::sr_on || !omr_tb_probe_pkg::rr_on)
            why = "the probes are not compiled in";
        else if (t_notice == 0) why = "no QP notice of the QP was taken";
        else if (n_upto(omr_tb_probe_pkg::sr_sched_t, t_notice) == 0)
            why = "the earlier life's turn was not handed to the segmenter before the notice";
        else if (n_upto(omr_tb_probe_pkg::sr_turn_t, t_notice) != 0)
            why = "a turn done of the earlier life was taken before the notice";
        else if (n_cmd >= pkts1)
            why = "every packet command of the earlier life's Write was handed out before it";
        if (why != "") begin
            omr_log::error(
                "CORNER_SEG_RECREATE", {
                "the earlier life's turn was not in progress", " at the reset notice: ", why});
            return;
        end
        omr_log::info("CORNER", $sformatf(
                      "%s: reset notice %0d cycles after the doorbell, %0d of %0d %s",
                      kind,
                      cycles(
                          t_ring, t_notice
                      ),
                      n_cmd,
                      pkts1,
                      "packet commands handed to the TX frame builder by then, turn in progress"
                      ));
    endfunction

    // The earlier life's turn done, taken after the notice, within n cycles
    task wait_old_turn_done(int unsigned n);
        int unsigned t;
        for (t = 0; t < n && omr_tb_probe_pkg::sr_turn_t.size() == 0; t += 8) e.wait_cycles(8);
        if (omr_tb_probe_pkg::sr_turn_t.size() == 0) begin
            omr_log::error("SEG_RECREATE", $sformatf(
                           "no turn done of the earlier life's turn %0d cycles after the notice", t
                           ));
            return;
        end
        omr_log::info("SEG_RECREATE", $sformatf(
                      "earlier life's turn done %0d cycles after the notice: reason %0d, %0d pkts",
                      cycles(
                          t_notice, omr_tb_probe_pkg::sr_turn_t[0]
                      ),
                      omr_tb_probe_pkg::sr_turn_reason[0],
                      omr_tb_probe_pkg::sr_turn_pkts[0]
                      ));
    endtask

    // Commands and frames of the earlier life after the notice (the segmenter's bound)
    function void check_old_after(string what);
        int unsigned n_cmd;
        int unsigned n_after;
        int unsigned n_txb;
        n_cmd        = n_upto(omr_tb_probe_pkg::sr_pkt_t, t_notice);
        n_txb        = n_upto(omr_tb_probe_pkg::sr_txb_pkt_t, t_notice);
        n_old_frames = count_old();
        // commands of the earlier life's Write (its PSNs) after the notice
        n_after      = 0;
        foreach (omr_tb_probe_pkg::sr_pkt_t[i])
        if (omr_tb_probe_pkg::sr_pkt_t[i] > t_notice && psn_in(
                24'(omr_tb_probe_pkg::sr_pkt_psn[i]), p1, pkts1
            ))
            n_after++;
        omr_log::info("SEG_RECREATE", $sformatf(
                      "%s: earlier life: %0d packet commands by the notice, %0d after it; %s %0d",
                      what,
                      n_cmd,
                      n_after,
                      "frames sent",
                      n_old_frames
                      ));
        if (n_after > 1)
            omr_log::error("SEG_RECREATE", $sformatf(
                           "%s: the segmenter handed %0d packet commands of the earlier life's %s",
                           what,
                           n_after,
                           "turn to the TX frame builder after the reset notice (at most 1)"
                           ));
        if (n_old_frames > n_txb + 1)
            omr_log::error("SEG_RECREATE", $sformatf(
                           "%s: B sent %0d frames of the earlier life's Write, %s %0d, plus 1",
                           what,
                           n_old_frames,
                           "its commands taken by the TX frame builder by the reset notice",
                           n_txb
                           ));
    endfunction

    // Words 6 to 8 and word 0 of the new life against the line firmware wrote
    task check_line(omr_fw_qp q, string what);
        bit [`OMR_CTX_W-1:0] line;
        bit [`OMR_CTX_W-1:0] fw_line;
        fw_line = q.ctx_line(`OMR_QPS_RTS);
        e.fw_b.read_ctx(QPN, line);
        for (int w = 6; w <= 8; w++)
            if (line[64*w+:64] != fw_line[64*w+:64])
                omr_log::error("SEG_RECREATE", $sformatf(
                               "%s: context word %0d 0x%016h, firmware wrote 0x%016h",
                               what,
                               w,
                               line[64*w+:64],
                               fw_line[64*w+:64]
                               ));
        if (line[`OMR_CTX_STATE_LSB+:3] != `OMR_QPS_RTS)
            omr_log::error(
                "SEG_RECREATE", $sformatf(
                "%s: state %0d, expected ready-to-send", what, line[`OMR_CTX_STATE_LSB+:3]));
        omr_log::info("SEG_RECREATE", $sformatf(
                      "%s: words 6 to 8 read back 0x%016h 0x%016h 0x%016h",
                      what,
                      line[64*6+:64],
                      line[64*7+:64],
                      line[64*8+:64]
                      ));
    endtask

    // The new life's Write: its frames and its completion
    task new_life(omr_fw_qp q);
        omr_cqe      c;
        int unsigned from;
        int unsigned seen;
        int unsigned t;
        from      = got.size();
        first_new = -1;
        e.fw_b.post_send(q, wr_wqe(buf_c, NEW_LEN, RADDR_NEW, WR_ID_NEW));
        e.fw_b.ring_sq(q);
        seen = 0;
        for (t = 0; t < 6000 && seen < NEW_PKTS; t += 8) begin
            e.wait_cycles(8);
            seen = 0;
            for (int i = from; i < got.size(); i++)
            if (is_req(got[i]) && psn_in(got[i].psn, p2, NEW_PKTS)) seen++;
        end
        for (int i = from; i < got.size(); i++) begin
            omr_wire_pkt w;
            int unsigned k;
            w = got[i];
            if (!is_req(w) || is_old(w)) continue;  // the earlier life's: check_old_after()
            k = int'(24'(w.psn - p2));
            if (first_new < 0) begin
                first_new = i;
                if (w.psn != p2)
                    omr_log::error("SEG_RECREATE", $sformatf(
                                   "new life: first frame at PSN 0x%06h, expected the new %s",
                                   w.psn,
                                   $sformatf(
                                       "initial PSN 0x%06h", p2
                                   )
                                   ));
            end
            if (k >= NEW_PKTS || w.raddr != RADDR_NEW + 64'(k * MTU) ||
                w.payload_len != ((k + 1 < NEW_PKTS) ? MTU : NEW_LEN - k * MTU)) begin
                omr_log::error("SEG_RECREATE", {"new life: unexpected frame ", w.convert2string()});
                continue;
            end
            for (int unsigned b = 0; b < w.payload_len; b++)
            if (got_f[i].data[w.payload_off+b] != e.acc_b.read_byte(buf_c + k * MTU + b)) begin
                omr_log::error(
                    "SEG_RECREATE", $sformatf(
                    "new life: packet at PSN 0x%06h, byte %0d differs from buffer C", w.psn, b));
                break;
            end
        end
        if (seen < NEW_PKTS) begin
            omr_log::error("SEG_RECREATE", $sformatf(
                           "new life: %0d of its %0d frames sent in %0d cycles", seen, NEW_PKTS, t
                           ));
            return;
        end
        send(ack(q, p2 + 24'(NEW_PKTS - 1), 24'd1));
        c = null;
        for (t = 0; t < 4000 && c == null; t += 16) begin
            e.wait_cycles(16);
            c = find_send_cqe(WR_ID_NEW);
        end
        if (c == null)
            omr_log::error(
                "SEG_RECREATE", $sformatf(
                "new life: no CQE of its Write (wr_id 0x%0h) %0d cycles after its ACK", WR_ID_NEW, t
                ));
        else if (c.status != 8'd0)
            omr_log::error("SEG_RECREATE", {
                           "new life: its Write completed with an error: ", c.convert2string()});
        else omr_log::info("SEG_RECREATE", {"new life: Write completed: ", c.convert2string()});
    endtask

    // The first send CQE of QP QPN in B's CQ 1 with wr_id id; null when none
    function omr_cqe find_send_cqe(bit [63:0] id);
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn == 24'(QPN) && !c.is_recv() && c.wr_id == id) return c;
        end
        return null;
    endfunction

    // No QP error of the new life: no CQE of the QP with an error status, no event "QP moved to
    // the error state" of it, state ready-to-send
    task check_no_qp_error(string what);
        bit [2:0] st;
        bit       rsp_err;
        drain_events();
        foreach (events[i])
            if (events[i][31:24] == 8'(AEQ_QP_ERROR) && events[i][15:0] == 16'(QPN))
                omr_log::error(
                    "RECREATE_QPERR", $sformatf(
                    "%s: event 0x%08h: the QP was moved to the error state", what, events[i]));
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn == 24'(QPN) && c.status != 8'd0)
                omr_log::error("RECREATE_QPERR", {what, ": error CQE ", c.convert2string()});
        end
        qp_status(qps[QPN], st, rsp_err);
        if (st != `OMR_QPS_RTS)
            omr_log::error("RECREATE_QPERR", $sformatf(
                           "%s: the new life is in state %0d, not ready-to-send", what, st));
    endtask

    // The earlier life: QP created, its long Write posted and rung (MAC paced by the caller)
    task earlier_life(output omr_fw_qp q, output longint unsigned t_ring);
        q = new("B", QPN);
        qp_attr(q, p1);
        e.fw_b.create_qp(q, 1'b1, 1'b1, `OMR_QPS_RESET);
        qps[QPN] = q;
        e.fw_b.post_send(q, wr_wqe(buf_a, pkts1 * MTU, RADDR_OLD, WR_ID_OLD));
        t_ring = longint'($time);
        e.fw_b.ring_sq(q);
    endtask

    // Firmware's re-creation after the reset write: the whole line in the reset state with the
    // new initial PSN (new rings, or the same SQ ring), then word 0 ready-to-send
    task recreate(omr_fw_qp q);
        string how;
        how = same_ring ? "the same SQ ring" : "new rings";
        qp_attr(q, p2);
        e.fw_b.create_qp(q, !same_ring, 1'b1, `OMR_QPS_RESET);
        omr_log::info("SEG_RECREATE", $sformatf(
                      "QP %0d created again: initial PSN 0x%06h, %s", QPN, p2, how));
    endtask

    // Called before the earlier life's doorbell (the MAC's pacing); nothing here
    virtual task before_ring();
    endtask

    // Further checks of the frames B sent (txb_recreate); nothing here
    virtual function void check_frames_after(string what);
    endfunction

    // The race: B sends the earlier life's Write at line rate; after trig frames the reset write
    virtual task race(omr_fw_qp q, longint unsigned t_ring);
        longint unsigned t0;
        int unsigned     trig;
        trig = control ? pkts1 : plusarg_int("trig", 4);
        wait_old(trig, 20000);
        if (count_old() < trig) begin
            omr_log::error("SEG_RECREATE", $sformatf(
                           "the earlier life's Write: %0d of %0d frames before the reset write",
                           count_old(),
                           trig
                           ));
            return;
        end
        if (control) begin
            // the earlier turn's end before the reset write
            for (int unsigned t = 0; t < 20000 && omr_tb_probe_pkg::sr_turn_t.size() == 0; t += 8)
            e.wait_cycles(8);
            e.wait_cycles(200);
        end
        t0 = longint'($time);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        t_notice = notice_after(t0);
        if (!control) check_corner(t_ring);
        else if (n_upto(omr_tb_probe_pkg::sr_turn_t, t_notice) == 0)
            omr_log::error("SEG_RECREATE", "control: the earlier turn had not ended at the notice");
        recreate(q);
    endtask

    virtual task body();
        omr_fw_qp        q;
        longint unsigned t_ring;
        string           ring;
        void'($value$plusargs("case=%s", kind));
        ring = "new";
        void'($value$plusargs("ring=%s", ring));
        if ((kind != "seg" && kind != "txb") || (ring != "new" && ring != "same")) begin
            omr_log::error("TEST", {
                           "+case must be seg or txb and +ring new or same, not ", kind, " / ", ring
                           });
            return;
        end
        same_ring = (ring == "same");
        pkts1     = plusarg_int("pkts1", 128);
        control   = plusarg_int("control", 0) != 0;
        p1        = 24'(rng.next32());
        p2        = p1 + 24'h00_1000;
        fast_setup();
        setup();
        start_collect();
        omr_tb_probe_pkg::sr_qpn = QPN;
        omr_tb_probe_pkg::rr_qpn = QPN;
        buf_a                    = e.fw_b.alloc_buffer(pkts1 * MTU, 0, 64);
        buf_c                    = e.fw_b.alloc_buffer(NEW_LEN, 0, 64);
        e.fw_b.fill_random(buf_a, pkts1 * MTU);
        e.fw_b.fill_random(buf_c, NEW_LEN);
        omr_log::info("TEST", $sformatf(
                      "%s: QP %0d, %0d-packet Write at p1 0x%06h, new life at p2 0x%06h, %s ring",
                      kind,
                      QPN,
                      pkts1,
                      p1,
                      p2,
                      ring
                      ));
        probe_clear();
        before_ring();
        earlier_life(q, t_ring);
        race(q, t_ring);
        if (omr_log::n_errors != 0) return;
        // the earlier turn's end, then the line as firmware wrote it (before any doorbell)
        wait_old_turn_done(20000);
        e.wait_cycles(500);
        check_line(q, "new life before its first doorbell");
        new_life(q);
        e.wait_cycles(2000);
        check_old_after("at the end");
        check_frames_after("at the end");
        check_no_qp_error("at the end");
        if (omr_log::n_errors == 0)
            omr_log::info("SEG_RECREATE", $sformatf(
                          "%s: %0d earlier-life frames sent, new life from PSN 0x%06h completed",
                          kind,
                          n_old_frames,
                          p2
                          ));
    endtask
endclass
