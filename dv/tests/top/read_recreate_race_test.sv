// read_recreate_race: a Read of a QP's earlier life that is still inside instance B when
// firmware starts the QP's re-creation, by injection as read_resp. Rules: Data structures
// document, QP context (firmware creates a QP by writing the whole line in the reset state with
// the initial PSNs, then word 0 with ready-to-send); Transport document, RDMA Read, "Duplicate
// Read" (a QP created again has no entry of its earlier life); Architecture document, "QP
// notice"; RDMA Read responder document, "QP notice". A Read whose packet is in the responder's
// slots (+case=slots), or in the read-request table's input FIFO (+case=fifo), when firmware's
// write of the QP's context word 0 in the reset state is taken is never recorded: none of its
// responses leaves B.
// QP X (MTU 256, Go-Back-N, responder epsn p from the seed) has two source buffers of 510
// random bytes, A and B. slots: X's line is evicted from B's context cache (a QP command on
// 2 x ways other QPs of its set), B's memory read latency is raised to +fill_lat cycles, and
// the READ_REQ at p for A (510 bytes) is injected; once the responder has taken its header,
// firmware writes word 0 in the reset state: the notice is taken while the packet waits for
// its context fill. fifo: the table holds +fifo_reads one-packet Reads of QP Y; two duplicates
// of Y at a PSN no entry holds each walk all of Y's entries, and X's READ_REQ at p for A,
// behind them, waits in the table's input FIFO when the reset write is taken. The corner case
// is checked with the probes (omr_tb_probe_pkg::rr_*; a run that misses it fails with
// CORNER_RECREATE_RACE): slots, the header taken before the notice and not handed to the table
// before it; fifo, handed to the table before the notice and no Read recorded between the two;
// in both, no response command of X and no frame from B before the notice.
// Then firmware creates X again (the whole line in the reset state, the same initial PSNs, then
// word 0 ready-to-send); the peer sends a READ_REQ at p for B (510 bytes), then the same
// READ_REQ again (a duplicate), then a Read at p + 2: every response carries the bytes of its
// own Read (B for the first two) with its PSNs, MSN and fields (read_resp's model). Every frame
// B sends from the race's READ_REQ to the end is judged; a frame with buffer A's bytes names
// the earlier life. With +recreate_early=1 (slots) firmware creates X again right after the
// reset write, while the earlier life's packet still waits for its fill.
class read_recreate_race_test #(
    int CONFIG = 0
) extends read_resp_test #(CONFIG);
    // Context cache document, Parameters: sets and ways of each configuration
    localparam int unsigned CTX_SETS = (CONFIG == `OMR_CFG_BOOT_25G) ? 8 : 128;
    localparam int unsigned CTX_WAYS = (CONFIG == `OMR_CFG_BOOT_25G) ? 2 : 4;
    // RDMA Read responder document, Parameters: read-request table entries
    localparam int unsigned RRT_N = (CONFIG == `OMR_CFG_BOOT_25G) ? 16 : 256;
    localparam int unsigned QPN_X = 10;
    localparam int unsigned QPN_Y = 11;
    localparam int unsigned LEN = 510;

    longint unsigned buf_a;
    longint unsigned buf_b;
    longint unsigned t_inject;  // the race's READ_REQ injected
    int unsigned n_old;  // frames with buffer A's bytes after the race's READ_REQ

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new(vifs, "read_recreate_race");
        n_old = 0;
    endfunction

    function void probe_clear();
        omr_tb_probe_pkg::rr_intake_t.delete();
        omr_tb_probe_pkg::rr_intake_psn.delete();
        omr_tb_probe_pkg::rr_ctx_req_t.delete();
        omr_tb_probe_pkg::rr_ctx_rsp_t.delete();
        omr_tb_probe_pkg::rr_rdreq_t.delete();
        omr_tb_probe_pkg::rr_rdreq_psn.delete();
        omr_tb_probe_pkg::rr_rdreq_dup.delete();
        omr_tb_probe_pkg::rr_rsp_t.delete();
        omr_tb_probe_pkg::rr_rsp_psn.delete();
        omr_tb_probe_pkg::rr_recorded_t.delete();
        omr_tb_probe_pkg::rr_notice_t.delete();
        omr_tb_probe_pkg::rr_notice_qpn.delete();
    endfunction

    // 1 when frame x is a READ_RESP whose payload is byte for byte buffer A at its offset
    function bit carries_a(rx_t x);
        omr_wire_pkt w;
        w = x.w;
        if (!w.ok || w.is_ack() || w.payload_len == 0 || w.raddr + w.payload_len > LEN) return 1'b0;
        if (w.opcode != `OMR_OP_READ_RESP_FIRST && w.opcode != `OMR_OP_READ_RESP_MIDDLE &&
            w.opcode != `OMR_OP_READ_RESP_LAST && w.opcode != `OMR_OP_READ_RESP_ONLY)
            return 1'b0;
        for (int unsigned b = 0; b < w.payload_len; b++)
        if (x.f.data[w.payload_off+b] != e.acc_b.read_byte(buf_a + w.raddr + 64'(b))) return 1'b0;
        return 1'b1;
    endfunction

    // A frame from B that no Read of the new life explains
    function void unexpected(string what, rx_t x);
        string m;
        if (carries_a(x)) begin
            n_old++;
            m = $sformatf("%s: B sent a response with buffer A's bytes, the earlier life's Read",
                          what);
            omr_log::error("RECREATE_RACE", $sformatf(
                           "%s (at %0t, %0t after the race's READ_REQ): %s",
                           m,
                           x.t,
                           x.t - t_inject,
                           x.w.convert2string()
                           ));
        end else
            omr_log::error("RECREATE_RACE", $sformatf(
                           "%s: unexpected frame from B: %s", what, x.w.convert2string()));
    endfunction

    // Every frame now in got[] is unexpected
    function void drain_unexpected(string what);
        while (got.size() != 0) unexpected(what, got.pop_front());
    endfunction

    // The next r.npkt frames are Read r's responses in order; one with A's bytes is named.
    task judge_read(string what, rd_t r);
        for (int unsigned i = 0; i < r.npkt; i++) begin
            rx_t         x;
            bit          ok;
            int unsigned t;
            // next_frame() shortens its wait after a first error: wait here instead
            for (t = 0; t < 6000 && got.size() == 0; t += 8) e.wait_cycles(8);
            if (got.size() == 0) begin
                omr_log::error(
                    "READ_RESP", $sformatf(
                    "%s: response %0d of %0d: no frame from B in %0d cycles", what, i, r.npkt, t));
                return;
            end
            next_frame(what, x, ok, 8);
            if (!ok) return;
            if (carries_a(x)) unexpected(what, x);
            if (!check_resp(what, r, i, x)) return;
        end
    endtask

    // The first time in a probe's record, 0 when it is empty
    function longint unsigned first_t(ref longint unsigned q[$]);
        return (q.size() != 0) ? q[0] : 0;
    endfunction

    // The time of the first QP notice of qpn at or after time t0 (0 when none)
    function longint unsigned notice_after(int unsigned qpn, longint unsigned t0);
        foreach (omr_tb_probe_pkg::rr_notice_t[i])
        if (omr_tb_probe_pkg::rr_notice_qpn[i] == qpn && omr_tb_probe_pkg::rr_notice_t[i] >= t0)
            return omr_tb_probe_pkg::rr_notice_t[i];
        return 0;
    endfunction

    // Wait up to n cycles of B's core clock until the queue has an entry (sz is its size now)
    task wait_probe(ref longint unsigned q[$], input int unsigned n);
        for (int unsigned t = 0; t < n && q.size() == 0; t++) @(posedge vifs.core_b.clk);
    endtask

    // Firmware's whole-line write of q's context in the reset state (all 16 words), through the
    // staging window and QP_CMD, then the agent's staging view brought back (a debug read).
    task write_line_reset(omr_fw_qp q);
        bit [`OMR_CTX_W-1:0] line;
        bit [`OMR_CTX_W-1:0] rd;
        line = q.ctx_line(`OMR_QPS_RESET);
        for (int k = 0; k < 32; k++)
            e.fw_b.wr(omr_fw_agent::REG_QP_CTX_DATA + 32'(4 * k), line[32*k+:32]);
        e.fw_b.wr(omr_fw_agent::REG_QP_CTX_MASK, 32'h0000_FFFF);
        e.fw_b.wr(omr_fw_agent::REG_QP_CMD, 32'(q.qpn));
        e.fw_b.poll(omr_fw_agent::REG_QP_CMD, omr_fw_agent::CMD_BUSY, 32'h0, 1000, 2,
                    "QP_CMD.busy (whole line)");
        // the agent's last command (word 0 only) left its mask at 0x0001
        e.fw_b.wr(omr_fw_agent::REG_QP_CTX_MASK, 32'h0000_0001);
        e.fw_b.read_ctx(q.qpn, rd);
    endtask

    // The new life: the whole line in the reset state with the same initial PSNs, then word 0
    // ready-to-send
    task recreate(omr_fw_qp q);
        write_line_reset(q);
        e.fw_b.set_qp_state(q, `OMR_QPS_RTS);
        omr_log::info("TEST", $sformatf("QP %0d created again", q.qpn));
    endtask

    // Judge the corner from the probes' records (after the race has settled): the race's
    // READ_REQ was inside B when the reset notice was taken. slots: header taken before the
    // notice, context response after it, not handed to the table before it. fifo: handed to the
    // table before the notice and taken by the table ("Read recorded") only after it.
    function void check_corner(string kind, longint unsigned t_notice);
        longint unsigned t_in;
        longint unsigned t_rdreq;
        longint unsigned t_creq;
        longint unsigned t_crsp;
        longint unsigned t_rec;
        longint unsigned t_rsp;
        string           why;
        string           how;
        why     = "";
        t_in    = first_t(omr_tb_probe_pkg::rr_intake_t);
        t_creq  = first_t(omr_tb_probe_pkg::rr_ctx_req_t);
        t_crsp  = first_t(omr_tb_probe_pkg::rr_ctx_rsp_t);
        t_rsp   = first_t(omr_tb_probe_pkg::rr_rsp_t);
        t_rdreq = 0;
        foreach (omr_tb_probe_pkg::rr_rdreq_t[i])
        if (t_rdreq == 0 && !omr_tb_probe_pkg::rr_rdreq_dup[i])
            t_rdreq = omr_tb_probe_pkg::rr_rdreq_t[i];
        t_rec = 0;
        foreach (omr_tb_probe_pkg::rr_recorded_t[i])
        if (t_rec == 0 && t_rdreq != 0 && omr_tb_probe_pkg::rr_recorded_t[i] >= t_rdreq)
            t_rec = omr_tb_probe_pkg::rr_recorded_t[i];
        if (!omr_tb_probe_pkg::rr_on) why = "the probes are not compiled in";
        else if (t_notice == 0) why = "no QP notice of X was taken";
        else if (t_in == 0 || t_in >= t_notice)
            why = "the responder had not taken the READ_REQ's header before the notice";
        else if (kind == "slots" && t_crsp <= t_notice)
            why = "the READ_REQ's context response did not come after the notice";
        else if (kind == "slots" && t_rdreq != 0 && t_rdreq <= t_notice)
            why = "the Read was handed to the read-request table before the notice";
        else if (kind == "fifo" && (t_rdreq == 0 || t_rdreq >= t_notice))
            why = "the Read was not in the read-request table's input before the notice";
        else if (kind == "fifo" && t_rec <= t_notice)
            why = "the table took the Read before the notice, or never";
        else if (t_rsp != 0 && t_rsp < t_notice)
            why = "a response command of the Read was handed out before the notice";
        else foreach (got[i]) if (got[i].t < t_notice) why = "a frame left B before the notice";
        if (why != "") begin
            omr_log::error(
                "CORNER_RECREATE_RACE", $sformatf(
                "%s: the earlier life's Read was not inside B at the reset write: %s", kind, why));
            return;
        end
        if (kind == "slots")
            how = $sformatf(
                "its context read (%0d cycles) answered %0d cycles after the notice; %s",
                (t_crsp - t_creq) / longint'(CORE_PS),
                (t_crsp - t_notice) / longint'(CORE_PS),
                (t_rdreq == 0) ? "never handed to the table" : $sformatf(
                    "handed to the table %0d cycles after the notice",
                    (t_rdreq - t_notice) / longint'(CORE_PS)
                )
            );
        else
            how = $sformatf(
                "handed to the table %0d cycles before the notice, taken by it %0d cycles after",
                (t_notice - t_rdreq) / longint'(CORE_PS),
                (t_rec - t_notice) / longint'(CORE_PS)
            );
        omr_log::info("CORNER", $sformatf(
                      "%s: reset notice of QP %0d %0d cycles after the READ_REQ's intake; %s",
                      kind,
                      QPN_X,
                      (t_notice - t_in) / longint'(CORE_PS),
                      how
                      ));
    endfunction

    // slots: X's line evicted, slow fills, the reset write once the header is taken
    task race_slots(omr_fw_qp q, rd_t ra, bit early, output longint unsigned t_notice);
        int unsigned lat;
        lat = plusarg_int("fill_lat", 400);
        for (int unsigned k = 1; k <= 2 * CTX_WAYS; k++) begin
            omr_fw_qp qe;
            make_qp(QPN_X + k * CTX_SETS, 1'b0, `OMR_MTU_256, 24'h00_0100, qe);
        end
        e.wait_cycles(200);
        e.mem_b.set_latency(lat, 0, 10, 0);
        probe_clear();
        t_inject = longint'($time);
        e.mac_b.send(read_frame(ra));
        wait_probe(omr_tb_probe_pkg::rr_intake_t, 4000);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        t_notice = notice_after(QPN_X, t_inject);
        if (early) recreate(q);
        // the fill, and any response the Read would get, well inside this
        wait_probe(omr_tb_probe_pkg::rr_ctx_rsp_t, 4 * lat + 4000);
        e.wait_cycles(3 * lat + 2000);
        e.mem_b.set_latency(20, 0, 10, 0);
        check_corner("slots", t_notice);
    endtask

    // fifo: two long duplicate look-ups of QP Y ahead of the race's READ_REQ
    task race_fifo(omr_fw_qp q, rd_t ra, output longint unsigned t_notice);
        omr_fw_qp            qy;
        omr_eth_frame        dup;
        int unsigned         n;
        bit           [23:0] py;
        n  = plusarg_int("fifo_reads", RRT_N);
        py = 24'h20_0000 + 24'(rng.range(0, 4095));
        read_qp(QPN_Y, 1'b0, `OMR_MTU_256, py, qy);
        for (int unsigned i = 0; i < n; i += 4) begin
            rd_t rs[$];
            for (int unsigned j = i; j < i + 4 && j < n; j++)
            rs.push_back(new_read(qy, (j * 64) % 4096, 100));
            foreach (rs[j]) e.mac_b.send(read_frame(rs[j]));
            foreach (rs[j]) expect_read($sformatf("Read %0d of QP %0d", i + j, QPN_Y), rs[j]);
        end
        e.wait_cycles(200);
        // a PSN before Y's first Read: a duplicate that no entry holds
        dup = req(qy, `OMR_OP_READ_REQ, py - 24'd3, 0, src_base[QPN_Y], 100, 0, 1'b1);
        probe_clear();
        t_inject = longint'($time);
        e.mac_b.send(dup);
        e.mac_b.send(dup);
        e.mac_b.send(read_frame(ra));
        wait_probe(omr_tb_probe_pkg::rr_rdreq_t, 4000);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        t_notice = notice_after(QPN_X, t_inject);
        e.wait_cycles(3000);
        check_corner("fifo", t_notice);
    endtask

    virtual task body();
        omr_fw_qp               q;
        rd_t                    ra;
        rd_t                    rb;
        longint unsigned        t_notice;
        bit              [23:0] p;
        bit                     early;
        string                  kind;
        kind = "slots";
        void'($value$plusargs("case=%s", kind));
        if (kind != "slots" && kind != "fifo") begin
            omr_log::error("TEST", {"+case must be slots or fifo, not ", kind});
            return;
        end
        fast_setup();
        setup();
        collector();
        omr_tb_probe_pkg::rr_qpn = QPN_X;
        p                        = 24'(rng.next32());
        read_qp(QPN_X, 1'b0, `OMR_MTU_256, p, q);
        buf_a = src_base[QPN_X];
        buf_b = e.fw_b.alloc_buffer(LEN + 64, 0, 64);
        e.fw_b.fill_random(buf_b, LEN + 64);
        omr_log::info("TEST", $sformatf(
                      "%s: QP %0d, epsn 0x%06h; buffer A at 0x%0h, buffer B at 0x%0h",
                      kind,
                      QPN_X,
                      p,
                      buf_a,
                      buf_b
                      ));
        ra    = new_read(q, 0, LEN);
        early = plusarg_int("recreate_early", 0) != 0 && kind == "slots";
        if (kind == "slots") race_slots(q, ra, early, t_notice);
        else race_fifo(q, ra, t_notice);
        drain_unexpected("before the re-creation");
        if (!early) recreate(q);
        e.wait_cycles(300);
        drain_unexpected("during the re-creation");
        src_base[QPN_X] = buf_b;
        next_psn[QPN_X] = p;
        rmsn[QPN_X]     = '0;
        rb              = new_read(q, 0, LEN);
        send(read_frame(rb));
        judge_read("new life: Read at p for buffer B", rb);
        send(read_frame(rb));
        judge_read("new life: duplicate of the Read at p", rb);
        do_read("new life: Read at p + 2", q, 64, 300);
        e.wait_cycles(3000);
        drain_unexpected("at the end");
        if (n_old == 0 && omr_log::n_errors == 0)
            omr_log::info("RECREATE_RACE", $sformatf(
                          "%s: no frame of the earlier life's Read; %0d response frames checked",
                          kind,
                          n_resp_ok
                          ));
    endtask
endclass
