// rdq_recreate: a QP created again while the Read response placement still holds a response of
// its earlier life's Read, by injection into instance B (rx_inject_err_test; the test is B's
// peer and answers B's Reads). Rules: Data structures document, QP context (the new life starts
// from the line firmware wrote); Transport document, "RDMA Read, requester" (a response's
// payload goes to the local buffer of the Read WQE it answers); Architecture document, "QP
// notice" (a notice of the reset or init state ends the QP's work in every unit: no DMA request
// not yet issued). So nothing of the earlier life's Read is written after the re-creation, and
// the new life's Read at the same SQ index places its data in its own buffer only.
// Scenario: QP 40 of B (Go-Back-N, MTU 256, PSNs 0x000100, no retransmit timer) posts a
// signaled 510-byte Read (wr_id 0xA000) into buffer OA at SQ index 0 of ring A. The peer
// answers its READ_REQ with READ_RESP_FIRST (256 bytes) and holds READ_RESP_LAST; the probe
// (omr_tb_probe_pkg::pr_*) holds the placement unit's WQE read requests, so the accepted first
// response waits in its placement slot for its Read record. The corner is checked with the
// probe (CORNER_RDQ_RECREATE): the ACK handling's place decision of the first response (offset
// 0) and no placement write of the QP before firmware starts the re-creation: word 0 in the
// reset state, the whole line in the reset state (ring B, same PSNs), word 0 ready-to-send.
// The hold then ends; 500 cycles later the peer sends the earlier life's held READ_RESP_LAST
// (PSN 0x000101, the network's late packet), which no Read of the new life expects. The new
// life posts a signaled 510-byte Read (wr_id 0xC000, another remote address) into buffer NB at
// SQ index 0 of ring B; its READ_REQ must be sent at PSN 0x000100 with its address and length,
// and the peer answers it with READ_RESP_FIRST and READ_RESP_LAST of other bytes. Then: NB holds
// the new Read's 510 bytes (guard bytes untouched); no write of B touching OA was accepted after
// the reset write began and OA's last 254 bytes were never written; B's send CQ holds exactly one
// CQE of the QP, 0xC000, opcode READ, status 0, byte_len 510.
class rdq_recreate_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 40;
    localparam bit [23:0] PSN = 24'h00_0100;
    localparam int unsigned LEN = 510;
    localparam int unsigned MTU = 256;
    localparam int SEED_OLD = 1;
    localparam int SEED_NEW = 77;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rdq_recreate", vifs, 2000000);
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
        q.mtu_code  = `OMR_MTU_256;
        q.timeout   = 5'd0;
        e.fw_b.create_qp(q, 1'b1, 1'b1, `OMR_QPS_RESET);
        qps[QPN] = q;
    endtask

    task post_read(omr_fw_qp q, bit [63:0] id, longint unsigned local_a, longint unsigned raddr);
        omr_fw_wqe w;
        w        = new();
        w.opcode = `OMR_WQE_OP_READ;
        w.add_sge(local_a, LEN);
        w.length   = LEN;
        w.raddr    = raddr;
        w.rkey     = 32'h0000_0201;
        w.signaled = 1'b1;
        w.wr_id    = id;
        e.fw_b.post_send(q, w);
        e.fw_b.ring_sq(q);
    endtask

    // Response packet k (0 first, 1 last) of a 510-byte Read at PSN: message byte i is
    // pat(i, seed) (req() fills byte j of a packet with pat(j, its seed)).
    function omr_eth_frame rsp(omr_fw_qp q, int unsigned k, int seed);
        return req(
            q,
            (k == 0) ? `OMR_OP_READ_RESP_FIRST : `OMR_OP_READ_RESP_LAST,
            PSN + 24'(k),
            (k == 0) ? MTU : LEN - MTU,
            64'(k * MTU),
            LEN,
            seed + int'(13 * k * MTU),
            1'b0
        );
    endfunction

    // Wait up to timeout cycles for B's READ_REQ to the QP's peer at index from or later.
    task wait_read_req(int from, int unsigned timeout, output int idx);
        idx = -1;
        for (int unsigned t = 0; t < timeout && idx < 0; t += 8) begin
            e.wait_cycles(8);
            for (int k = from; k < got.size() && idx < 0; k++)
            if (got[k].ok && got[k].opcode == `OMR_OP_READ_REQ && got[k].dqpn == 24'(QPN + 7))
                idx = k;
        end
    endtask

    virtual task body();
        mailbox #(omr_axi_burst) wr_done;
        omr_axi_burst            b;
        omr_fw_qp                q0;
        omr_fw_qp                q;
        omr_cqe                  c;
        longint unsigned         oa;
        longint unsigned         nb;
        longint unsigned         t_reset_cyc;
        longint unsigned         t_reset_ps;
        int                      k;
        int                      from;
        int unsigned             t;
        int unsigned             n_cqe;
        int unsigned             n_late;
        string                   what;
        what = $sformatf("QP %0d created again", QPN);
        setup();
        start_collect();
        if (!omr_tb_probe_pkg::pr_on) begin
            omr_log::error("CORNER_RDQ_RECREATE", "Read response placement probe not bound");
            return;
        end
        omr_tb_probe_pkg::pr_qpn = QPN;
        wr_done                  = new();
        e.mem_b.subscribe_writes(wr_done);
        oa = new_buf(LEN);
        nb = new_buf(LEN);
        allow(oa, LEN);
        allow(nb, LEN);
        create(q0);
        post_read(q0, 64'hA000, oa, 64'h0000_0900_0000);
        wait_read_req(0, 4000, k);
        if (k < 0) begin
            omr_log::error("RDQ_RECREATE", "the earlier life's READ_REQ was not sent");
            return;
        end
        omr_log::info("RDQ_RECREATE", {"earlier life's READ_REQ: ", got[k].convert2string()});
        // its first response accepted and held before placement
        omr_tb_probe_pkg::pr_hold_rd = 1'b1;
        send(rsp(q0, 0, SEED_OLD));
        for (t = 0; t < 3000 && omr_tb_probe_pkg::pr_dec_t.size() == 0; t += 8) e.wait_cycles(8);
        e.wait_cycles(100);
        if (omr_tb_probe_pkg::pr_dec_t.size() != 1 || !omr_tb_probe_pkg::pr_dec_place[0] ||
            omr_tb_probe_pkg::pr_dec_off[0] != 0 || omr_tb_probe_pkg::pr_wr_t.size() != 0) begin
            omr_log::error("CORNER_RDQ_RECREATE", $sformatf(
                           {
                               "case not reached: %0d decisions of QP %0d (the first: place %0d ",
                               "offset %0d), %0d placement writes before the re-creation"
                           },
                           omr_tb_probe_pkg::pr_dec_t.size(),
                           QPN,
                           (omr_tb_probe_pkg::pr_dec_t.size() != 0) ?
                               omr_tb_probe_pkg::pr_dec_place[0] : 0,
                           (omr_tb_probe_pkg::pr_dec_t.size() != 0) ?
                               omr_tb_probe_pkg::pr_dec_off[0] : 0,
                           omr_tb_probe_pkg::pr_wr_t.size()
                           ));
            omr_tb_probe_pkg::pr_hold_rd = 1'b0;
            return;
        end
        omr_log::info("RDQ_RECREATE", "first response placed by decision, held for its WQE read");
        t_reset_cyc = e.mem_b.cycle;
        t_reset_ps  = longint'($time);
        e.fw_b.set_qp_state(q0, `OMR_QPS_RESET);
        create(q);
        omr_log::info("RDQ_RECREATE", {what, ": ", q.convert2string()});
        omr_tb_probe_pkg::pr_hold_rd = 1'b0;
        e.wait_cycles(500);
        // the earlier life's late last response
        send(rsp(q0, 1, SEED_OLD));
        e.wait_cycles(300);
        from = got.size();
        post_read(q, 64'hC000, nb, 64'h0000_0910_0000);
        wait_read_req(from, 4000, k);
        if (k < 0) begin
            omr_log::error("RDQ_RECREATE", {what, ": the new life's READ_REQ was not sent"});
            return;
        end
        if (got[k].psn != PSN || got[k].raddr != 64'h0000_0910_0000 || got[k].msg_len != LEN)
            omr_log::error("RDQ_RECREATE", {
                           what,
                           ": the new life's READ_REQ ",
                           got[k].convert2string(),
                           $sformatf("; expected PSN 0x%06h raddr 0x9100000 length %0d", PSN, LEN)
                           });
        send(rsp(q, 0, SEED_NEW));
        send(rsp(q, 1, SEED_NEW));
        c = null;
        for (t = 0; t < 4000 && c == null; t += 16) begin
            e.wait_cycles(16);
            for (int unsigned s = 0; s < cq.size(); s++) begin
                omr_cqe x;
                if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
                x = new();
                x.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
                if (x.qpn == 24'(QPN) && !x.is_recv()) c = x;
            end
        end
        e.wait_cycles(500);
        // the new Read's bytes in its own buffer
        placed({what, ": the new life's Read into buffer NB"}, nb, LEN, SEED_NEW);
        // nothing of the earlier life's Read written after the re-creation began
        n_late = 0;
        while (wr_done.num() > 0) begin
            void'(wr_done.try_get(b));
            if (b.addr <= oa + LEN + 63 && b.last_addr() >= oa - 64 && b.addr_cycle >= t_reset_cyc)
            begin
                if (n_late == 0)
                    omr_log::error("RDQ_RECREATE", $sformatf(
                                   {
                                       "%s: B wrote 0x%0h..0x%0h (%s) at cycle %0d, ",
                                       "after the reset write began at %0d"
                                   },
                                   what,
                                   b.addr,
                                   b.last_addr(),
                                   "the earlier life's Read buffer OA",
                                   b.addr_cycle,
                                   t_reset_cyc
                                   ));
                n_late++;
            end
        end
        for (int unsigned i = MTU; i < LEN + 64; i++)
            if (e.acc_b.is_written(oa + i)) begin
                omr_log::error("RDQ_RECREATE", $sformatf(
                               "%s: byte %0d of the earlier life's Read buffer OA written %s",
                               what,
                               i,
                               "(its last response came after the re-creation)"
                               ));
                break;
            end
        n_cqe = 0;
        for (int unsigned s = 0; s < cq.size(); s++) begin
            omr_cqe x;
            if (e.acc_b.read_byte(cq.slot_addr(16'(s)) + 31) != 8'h01) break;
            x = new();
            x.unpack(e.acc_b.read_le(cq.slot_addr(16'(s)), 32));
            if (x.qpn != 24'(QPN) || x.is_recv()) continue;
            omr_log::info("RDQ_RECREATE", {"send CQE of the QP: ", x.convert2string()});
            if (n_cqe != 0 || x.wr_id != 64'hC000 || x.status != `OMR_CQS_SUCCESS ||
                x.opcode != `OMR_WQE_OP_READ || x.byte_len != LEN)
                omr_log::error("RDQ_RECREATE", {
                               what,
                               ": send CQE ",
                               x.convert2string(),
                               (n_cqe == 0) ?
                                   "; expected wr_id 0xc000, opcode READ, status 0, byte_len 510" :
                                   "; expected one CQE"
                               });
            n_cqe++;
        end
        if (n_cqe == 0)
            omr_log::error("RDQ_RECREATE", {what, ": no CQE of the new life's Read (0xc000)"});
        foreach (omr_tb_probe_pkg::pr_done_t[i])
            if (omr_tb_probe_pkg::pr_done_err[i])
                omr_log::error("RDQ_RECREATE", $sformatf(
                               {
                                   "%s: the placement unit reported a failed ",
                                   "placement of the QP at %0t"
                               },
                               what,
                               omr_tb_probe_pkg::pr_done_t[i]
                               ));
    endtask
endclass
