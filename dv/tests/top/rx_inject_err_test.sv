// rx_inject_err_test: base of the injection tests (rx_inject_test) that judge instance B's
// answers to a set of packets in any order: every frame B sends is kept, decoded, in got[]
// (start_collect()), and a test looks for the frames of one QP (find_resp(), wait_resp());
// it also reads B's asynchronous events (drain_events(), on-chip queue), the state and rsp_err
// of a QP's context (qp_status(), debug window) and the CQEs B wrote into CQ 1 (find_cqe(),
// wait_cqe(), scanning the ring through the memory backdoor: firmware polling is off).
class rx_inject_err_test #(
    int CONFIG = 0
) extends rx_inject_test #(CONFIG);
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    omr_wire_pkt got[$];  // every frame B sent, in order
    omr_eth_frame got_f[$];  // the same frames, as sent
    bit [31:0] events[$];  // every event popped from B's on-chip queue

    function new(string name, `OMR_TB_VIFS_T(CONFIG) vifs, longint unsigned watchdog_cycles);
        super.new(name, vifs, watchdog_cycles);
    endfunction

    // Keep every frame B sends (after setup()).
    task start_collect();
        fork
            forever begin
                omr_eth_frame f;
                omr_wire_pkt  w;
                b_tx.get(f);
                w = omr_wire_pkt::decode(f);
                omr_log::info("B_TX", w.convert2string());
                got.push_back(w);
                got_f.push_back(f);
            end
        join_none
    endtask

    // Index in got[] of the first ACK frame to q's peer from index from on whose syndrome,
    // masked by mask, equals synd; -1 when none.
    function int find_resp(omr_fw_qp q, bit [7:0] synd, bit [7:0] mask = 8'hFF, int from = 0);
        for (int i = from; i < got.size(); i++)
        if (got[i].ok && got[i].is_ack() && got[i].dqpn == 24'(q.qpn + 7) &&
            (got[i].synd & mask) == (synd & mask))
            return i;
        return -1;
    endfunction

    // Wait up to timeout cycles for such a frame; its index, or -1.
    task wait_resp(omr_fw_qp q, bit [7:0] synd, int unsigned timeout, output int idx,
                   input bit [7:0] mask = 8'hFF, input int from = 0);
        int unsigned t;
        t   = 0;
        idx = find_resp(q, synd, mask, from);
        while (idx < 0 && t < timeout) begin
            e.wait_cycles(16);
            t += 16;
            idx = find_resp(q, synd, mask, from);
        end
    endtask

    // Pop every entry of B's on-chip event queue into events[].
    task drain_events();
        bit [31:0] st;
        bit [31:0] d;
        e.fw_b.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        repeat (int'(st[5:0])) begin
            e.fw_b.rd(omr_fw_agent::REG_AEQ_DATA, d);
            events.push_back(d);
            omr_log::info("TEST", $sformatf("B event queue entry 0x%08h", d));
            e.fw_b.wr(REG_AEQ_CTRL, 32'h1);
        end
    endtask

    function bit has_event(bit [31:0] ev);
        foreach (events[i]) if (events[i] == ev) return 1'b1;
        return 1'b0;
    endfunction

    // State (word 0) and rsp_err of q's context, through the debug window.
    task qp_status(omr_fw_qp q, output bit [2:0] state, output bit rsp_err);
        bit [`OMR_CTX_W-1:0] line;
        e.fw_b.read_ctx(q.qpn, line);
        state   = line[`OMR_CTX_STATE_LSB+:3];
        rsp_err = line[`OMR_CTX_RSP_ERR_LSB];
    endtask

    // The first receive CQE of QP qpn in B's CQ 1 (with wr_id wr_id when match_id); null when
    // none is written.
    function omr_cqe find_cqe(int unsigned qpn, bit match_id = 1'b0, bit [63:0] wr_id = '0);
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe c;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            c = new();
            c.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (c.qpn == 24'(qpn) && c.is_recv() && (!match_id || c.wr_id == wr_id)) return c;
        end
        return null;
    endfunction

    task wait_cqe(int unsigned qpn, int unsigned timeout, output omr_cqe c,
                  input bit match_id = 1'b0, input bit [63:0] wr_id = '0);
        int unsigned t;
        t = 0;
        c = find_cqe(qpn, match_id, wr_id);
        while (c == null && t < timeout) begin
            e.wait_cycles(16);
            t += 16;
            c = find_cqe(qpn, match_id, wr_id);
        end
    endtask

    // A receive WQE of one SGE of len bytes at a fresh buffer on q (RQ doorbell rung); the
    // buffer address.
    task post_recv_len(omr_fw_qp q, int unsigned len, output longint unsigned a,
                       input bit [63:0] wr_id = 64'h0);
        omr_fw_wqe rw;
        a  = new_buf(len);
        rw = new();
        rw.add_sge(a, len, 32'h200);
        rw.wr_id = wr_id;
        e.fw_b.post_recv(q, rw);
        e.fw_b.ring_rq(q);
    endtask

    // Queue the frames of a message of len bytes at PSN psn (MTU mtu) for B's RX, without
    // waiting: first, middle and last (or only) opcodes of a Write or (send_op) a Send, the
    // remote address the Write's address plus the packet's offset (a Send's offset), ack request
    // on the last packet only; message byte k is pat(k, seed).
    function void queue_msg(omr_fw_qp q, bit send_op, bit [23:0] psn, int unsigned len,
                            int unsigned mtu, longint unsigned raddr, int seed = 0);
        int unsigned n;
        n = (len + mtu - 1) / mtu;
        if (n == 0) n = 1;
        for (int unsigned i = 0; i < n; i++) begin
            bit          [7:0] op;
            int unsigned       plen;
            plen = (i + 1 < n) ? mtu : len - i * mtu;
            if (n == 1) op = send_op ? `OMR_OP_SEND_ONLY : `OMR_OP_WRITE_ONLY;
            else if (i == 0) op = send_op ? `OMR_OP_SEND_FIRST : `OMR_OP_WRITE_FIRST;
            else if (i + 1 < n) op = send_op ? `OMR_OP_SEND_MIDDLE : `OMR_OP_WRITE_MIDDLE;
            else op = send_op ? `OMR_OP_SEND_LAST : `OMR_OP_WRITE_LAST;
            e.mac_b.send(req(
                         q,
                         op,
                         psn + 24'(i),
                         plen,
                         send_op ? 64'(i * mtu) : raddr + 64'(i * mtu),
                         len,
                         seed + int'(13 * i * mtu),
                         i + 1 == n
                         ));
        end
    endfunction

    // Wait until B's RX source has driven n frames in all.
    task wait_sent(longint unsigned n);
        while (e.mac_b.rx.n_frames < n) e.wait_cycles(4);
    endtask
endclass
