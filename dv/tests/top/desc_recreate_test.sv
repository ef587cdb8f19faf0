// desc_recreate: a QP created again while the descriptor cache still holds a window of its
// earlier life's send queue, by injection into instance B (rx_inject_err_test; the test is B's
// peer). Rules: Data structures document, QP context (firmware creates a QP by writing the whole
// line in the reset state, then word 0 ready-to-send; the new life starts from the line
// firmware wrote, with its own send-queue ring); Architecture document, "QP notice" (nothing of
// a QP's earlier life serves the QP after it was created again); Descriptor cache document, "QP
// notice". So the new life's WQEs are those of its own ring, whatever the cache fetched before.
// Scenario: QP 20 of B (Go-Back-N, MTU 1024, initial PSN 0x000100, no retransmit timer) posts
// one signaled Write (wr_id 0xA000, 96 bytes to 0x7000000) at SQ index 0 of ring A and rings
// its doorbell with B's memory read latency raised to +slow_lat (3,000) cycles, so the WQE
// request waits in the cache for its refill. Once the refill of ring A is at the DMA port the
// latency goes back to 20 cycles and firmware creates the QP again: word 0 in the reset state,
// the whole line in the reset state with a new ring B (same initial PSNs), word 0 ready-to-send.
// The corner is checked with the probes (omr_tb_probe_pkg::dr_*; a run that misses it fails
// with CORNER_DESC_RECREATE): when the reset write's QP notice is taken, a WQE request of the QP
// is open in the cache and the refill of ring A has not returned its data. After that refill's
// last beat, the new life posts a signaled Send (wr_id 0xC000, 64 bytes) and a signaled Write
// (wr_id 0xC001, 200 bytes to 0x7100000) at SQ indices 0 and 1 of ring B and rings once.
// Every request frame B sends to the QP's peer from the reset write on must be, in order, the
// new life's SEND_ONLY at PSN 0x000100 and WRITE_ONLY at 0x000101 with their lengths, remote
// address and source bytes; a frame with the earlier WQE's fields is named. The peer then ACKs
// PSN 0x000101 (MSN 2): B's send CQ holds exactly two CQEs of the QP, 0xC000 and 0xC001 in
// order, both successful.
class desc_recreate_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 20;
    localparam bit [23:0] PSN = 24'h00_0100;
    localparam longint unsigned RADDR_A = 64'h0000_0700_0000;
    localparam longint unsigned RADDR_C1 = 64'h0000_0710_0000;

    // one WQE as the peer must see it on the wire
    typedef struct {
        bit [63:0]       wr_id;
        bit [7:0]        opcode;  // wire opcode
        longint unsigned raddr;   // Write only
        int unsigned     len;
        longint unsigned src;     // its source bytes in B's memory
    } exp_t;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("desc_recreate", vifs, 2000000);
    endfunction

    // A QP on B created as firmware creates it: the whole line in the reset state (fresh rings),
    // then word 0 ready-to-send; timeout code 0 (no retransmit timer).
    task create(output omr_fw_qp q);
        q           = new("B", QPN);
        q.dmac      = PEER_MAC;
        q.dip       = PEER_IP;
        q.rqpn      = 24'(QPN + 7);
        q.init_psn  = PSN;
        q.init_epsn = PSN;
        q.rcq       = 1;
        q.scq       = 1;
        q.retx_mode = `OMR_RETX_GBN;
        q.mtu_code  = `OMR_MTU_1024;
        q.timeout   = 5'd0;
        e.fw_b.create_qp(q, 1'b1, 1'b1, `OMR_QPS_RESET);
        qps[QPN] = q;
    endtask

    // A source buffer of len bytes in B's memory, byte i = seed + 7 i
    function longint unsigned src_buf(int unsigned len, int unsigned seed);
        longint unsigned a;
        a = e.fw_b.alloc_buffer(len, 0);
        for (int unsigned i = 0; i < len; i++) e.acc_b.write_byte(a + i, byte'(seed + 7 * i));
        return a;
    endfunction

    function omr_fw_wqe wqe(exp_t x, bit [7:0] wqe_op);
        omr_fw_wqe w;
        w = new();
        w.add_sge(x.src, x.len);
        w.opcode   = wqe_op;
        w.length   = x.len;
        w.raddr    = x.raddr;
        w.signaled = 1'b1;
        w.wr_id    = x.wr_id;
        return w;
    endfunction

    // 1 when frame k of got[] is the request x at PSN psn, field by field and byte by byte
    function bit is_req(int k, exp_t x, bit [23:0] psn);
        omr_wire_pkt w;
        w = got[k];
        if (!w.ok || w.opcode != x.opcode || w.psn != psn || w.payload_len != x.len ||
            w.msg_len != x.len)
            return 1'b0;
        if (x.opcode == `OMR_OP_WRITE_ONLY && w.raddr != 64'(x.raddr)) return 1'b0;
        for (int unsigned b = 0; b < x.len; b++)
        if (got_f[k].data[w.payload_off+b] != e.acc_b.read_byte(x.src + b)) return 1'b0;
        return 1'b1;
    endfunction

    // 1 when frame k of got[] carries x's fields (opcode, length, remote address), any PSN
    function bit looks_like(int k, exp_t x);
        omr_wire_pkt w;
        w = got[k];
        return w.ok && w.opcode == x.opcode && w.msg_len == x.len &&
            (x.opcode != `OMR_OP_WRITE_ONLY || w.raddr == 64'(x.raddr));
    endfunction

    function omr_eth_frame ack(bit [23:0] psn, bit [23:0] msn);
        omr_frame_builder b;
        b        = new();
        b.dmac   = DUT_MAC;
        b.smac   = PEER_MAC;
        b.sip    = PEER_IP;
        b.dip    = DUT_IP;
        b.sport  = 16'hC000 | 16'(QPN + 7);
        b.opcode = `OMR_OP_ACK;
        b.psn    = psn;
        b.flags  = 8'h00;
        b.dqpn   = 24'(QPN);
        b.synd   = 8'h00;
        b.msn    = msn;
        return b.build();
    endfunction

    // Index of the refill request of ring [lo, hi] in the probe's list; -1 when none
    function int ring_refill(longint unsigned lo, longint unsigned hi);
        foreach (omr_tb_probe_pkg::dr_rd_addr[i])
        if (omr_tb_probe_pkg::dr_rd_addr[i] >= lo && omr_tb_probe_pkg::dr_rd_addr[i] <= hi)
            return i;
        return -1;
    endfunction

    virtual task body();
        omr_fw_qp        q0;
        omr_fw_qp        q;
        exp_t            xa;
        exp_t            xc         [2];
        longint unsigned t_reset_ps;
        longint unsigned t_ntc;
        int              k_rf;
        int              from;
        int              nreq;
        int unsigned     matched;
        int unsigned     t;
        int unsigned     slow;
        int unsigned     n_cqe;
        bit              open_req;
        string           what;
        what = $sformatf("QP %0d created again", QPN);
        slow = plusarg_int("slow_lat", 3000);
        setup();
        start_collect();
        if (!omr_tb_probe_pkg::dr_on || !omr_tb_probe_pkg::rr_on) begin
            omr_log::error("CORNER_DESC_RECREATE", "descriptor cache or QP notice probe not bound");
            return;
        end
        omr_tb_probe_pkg::dr_qpn = QPN;
        create(q0);
        xa    = '{64'hA000, `OMR_OP_WRITE_ONLY, RADDR_A, 96, src_buf(96, 8'h11)};
        xc[0] = '{64'hC000, `OMR_OP_SEND_ONLY, 0, 64, src_buf(64, 8'h5C)};
        xc[1] = '{64'hC001, `OMR_OP_WRITE_ONLY, RADDR_C1, 200, src_buf(200, 8'h93)};
        omr_log::info("DESC_RECREATE", {"earlier life: ", q0.convert2string()});
        e.mem_b.set_latency(slow, 0, 10, 0);
        e.fw_b.post_send(q0, wqe(xa, `OMR_WQE_OP_WRITE));
        e.fw_b.ring_sq(q0);
        // the refill of ring A reaches the DMA port; its AXI read is accepted a few cycles later
        k_rf = -1;
        for (t = 0; t < 3 * slow && k_rf < 0; t += 4) begin
            e.wait_cycles(4);
            k_rf = ring_refill(q0.sq_base, q0.sq_base + 64 * q0.sq_size() - 1);
        end
        e.wait_cycles(64);
        e.mem_b.set_latency(20, 0, 10, 0);
        if (k_rf < 0) begin
            omr_log::error(
                "CORNER_DESC_RECREATE", $sformatf(
                "no refill of the earlier life's ring at 0x%0h in %0d cycles", q0.sq_base, t));
            return;
        end
        // create the QP again: reset, the whole line in reset with ring B, ready-to-send
        from       = got.size();
        t_reset_ps = longint'($time);
        e.fw_b.set_qp_state(q0, `OMR_QPS_RESET);
        create(q);
        omr_log::info("DESC_RECREATE", {what, ": ", q.convert2string()});
        // the corner: a request of the QP open and ring A's refill in flight at the reset notice
        t_ntc = 0;
        foreach (omr_tb_probe_pkg::rr_notice_t[i])
            if (t_ntc == 0 && omr_tb_probe_pkg::rr_notice_t[i] >= t_reset_ps &&
            omr_tb_probe_pkg::rr_notice_qpn[i] == QPN)
                t_ntc = omr_tb_probe_pkg::rr_notice_t[i];
        open_req = 1'b0;
        foreach (omr_tb_probe_pkg::dr_req_t[i]) begin
            bit answered;
            if (omr_tb_probe_pkg::dr_req_t[i] >= t_ntc) continue;
            answered = 1'b0;
            foreach (omr_tb_probe_pkg::dr_rsp_t[j])
            if (omr_tb_probe_pkg::dr_rsp_tag[j] == omr_tb_probe_pkg::dr_req_tag[i] &&
                omr_tb_probe_pkg::dr_rsp_t[j] > omr_tb_probe_pkg::dr_req_t[i] &&
                omr_tb_probe_pkg::dr_rsp_t[j] < t_ntc)
                answered = 1'b1;
            if (!answered) open_req = 1'b1;
        end
        if (t_ntc == 0 || !open_req || omr_tb_probe_pkg::dr_rd_t[k_rf] >= t_ntc ||
            (omr_tb_probe_pkg::dr_dat_t.size() > k_rf && omr_tb_probe_pkg::dr_dat_t[k_rf] < t_ntc))
        begin
            omr_log::error("CORNER_DESC_RECREATE", $sformatf(
                           {
                               "case not reached: reset notice of QP %0d at %0t, a WQE request ",
                               "open then: %0d, ring A's refill issued at %0t, its data back at %0t"
                           },
                           QPN,
                           t_ntc,
                           open_req,
                           omr_tb_probe_pkg::dr_rd_t[k_rf],
                           (omr_tb_probe_pkg::dr_dat_t.size() > k_rf) ?
                               omr_tb_probe_pkg::dr_dat_t[k_rf] : 0
                           ));
            return;
        end
        omr_log::info(
            "DESC_RECREATE", $sformatf(
            "reset notice at %0t with a WQE request open and ring A's refill in flight", t_ntc));
        // the new life's WQEs once the earlier ring's refill is back
        for (t = 0; t < 3 * slow && omr_tb_probe_pkg::dr_dat_t.size() <= k_rf; t += 4)
            e.wait_cycles(4);
        e.wait_cycles(50);
        e.fw_b.post_send(q, wqe(xc[0], `OMR_WQE_OP_SEND));
        e.fw_b.post_send(q, wqe(xc[1], `OMR_WQE_OP_WRITE));
        e.fw_b.ring_sq(q);
        // every request frame to the QP's peer from the reset write on
        matched = 0;
        nreq    = from;
        for (t = 0; t < 6000 && matched < 2; t += 8) begin
            e.wait_cycles(8);
            for (; nreq < got.size(); nreq++) begin
                if (!got[nreq].ok || got[nreq].is_ack() || got[nreq].dqpn != 24'(QPN + 7)) continue;
                if (matched < 2 && is_req(nreq, xc[matched], PSN + 24'(matched))) begin
                    omr_log::info("DESC_RECREATE", $sformatf(
                                  "new life's WQE 0x%0h sent: %s",
                                  xc[matched].wr_id,
                                  got[nreq].convert2string()
                                  ));
                    matched++;
                end else if (looks_like(nreq, xa))
                    omr_log::error("DESC_RECREATE", {
                                   what,
                                   ": B sent the earlier life's WQE 0xa000 ",
                                   "(SQ index 0 of ring A): ",
                                   got[nreq].convert2string(),
                                   (matched < 2) ? $sformatf(
                                       "; expected the new life's WQE 0x%0h", xc[matched].wr_id
                                   ) : ""
                                   });
                else
                    omr_log::error("DESC_RECREATE", {
                                   what,
                                   ": unexpected request frame from B: ",
                                   got[nreq].convert2string(),
                                   (matched < 2) ? $sformatf(
                                       "; expected the new life's WQE 0x%0h at PSN 0x%06h",
                                       xc[matched].wr_id,
                                       PSN + 24'(matched)
                                   ) : ""
                                   });
            end
        end
        if (matched < 2) begin
            omr_log::error(
                "DESC_RECREATE", $sformatf(
                "%s: %0d of the new life's 2 WQEs sent as posted in %0d cycles", what, matched, t));
            return;
        end
        send(ack(PSN + 24'd1, 24'd2));
        e.wait_cycles(2000);
        n_cqe = 0;
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn != 24'(QPN) || c.is_recv()) continue;
            omr_log::info("DESC_RECREATE", {"send CQE of the QP: ", c.convert2string()});
            if (n_cqe >= 2 || c.wr_id != xc[n_cqe].wr_id || c.status != `OMR_CQS_SUCCESS)
                omr_log::error("DESC_RECREATE", {
                               what,
                               ": send CQE ",
                               c.convert2string(),
                               (n_cqe < 2) ? $sformatf(
                                   "; expected wr_id 0x%0h with status 0", xc[n_cqe].wr_id
                               ) : "; expected no more CQEs"
                               });
            n_cqe++;
        end
        if (n_cqe < 2)
            omr_log::error(
                "DESC_RECREATE", $sformatf(
                "%s: %0d send CQEs of the QP after the peer's ACK, expected 2", what, n_cqe));
        // nothing more after the ACK
        for (; nreq < got.size(); nreq++)
            if (got[nreq].ok && !got[nreq].is_ack() && got[nreq].dqpn == 24'(QPN + 7))
                omr_log::error(
                    "DESC_RECREATE", {
                    what, ": request frame after the new life's WQEs: ", got[nreq].convert2string()
                    });
    endtask
endclass
