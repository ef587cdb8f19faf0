// trace: the trace buffer of instance A over a Write run, against the testbench's own record of
// the same traffic (Trace buffer document). QPs 3 and 4 on A each send six 3,000-byte Writes
// (MTU 1,024: WRITE_FIRST, MIDDLE, LAST) to QPs 5 and 6 on B, interleaved. The trace records TX
// request headers (source 0) and RX response headers (source 4) filtered to QP 3 and the Write
// opcode class (so QP 4's requests and every ACK are filtered out), and triggers on QP 3's first
// WRITE_LAST after a pre-trigger depth of PRE records, with a post-trigger depth of POST.
// Expected, from the request frames the MAC sink saw from A to QP 5, in order (F): the trigger
// is the first F[i] with i >= PRE and opcode WRITE_LAST; the ring holds F[0] to F[trigger +
// POST] with their opcode, PSN and payload length, QPN 3 and source 0, time stamps increasing;
// state DONE, TRACE_TRIG_IDX the trigger, TRACE_COUNT the record count, TRACE_LOST 0.
class trace_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] TRC = 32'h1000;
    localparam int PRE = 4;
    localparam int POST = 4;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("trace", vifs, 3000000);
    endfunction

    virtual task body();
        omr_fw_cq cq;
        omr_fw_qp q3, q4;
        omr_fw_wqe               w;
        omr_ref_msg              m;
        mailbox #(omr_eth_frame) tx;
        omr_eth_frame            f;
        omr_wire_pkt             exp[$];
        bit [31:0] v, st, cnt, lost, tidx, wptr, depth;
        int        trig;
        bit [31:0] last_ts;
        e.bring_up();
        tx = e.mac_a.tx_frames();
        e.create_cq("A", 1, 6, cq);
        e.create_cq("B", 2, 6, cq);
        q3          = e.new_pair(3, 5, `OMR_MTU_1024);
        q4          = e.new_pair(4, 6, `OMR_MTU_1024);
        q3.scq      = 1;
        q3.rcq      = 1;
        q3.peer.scq = 2;
        q3.peer.rcq = 2;
        q4.scq      = 1;
        q4.rcq      = 1;
        q4.peer.scq = 2;
        q4.peer.rcq = 2;
        e.create_pair(q3);
        e.create_pair(q4);
        // Trace set-up on A: filter QP 3, Write class; trigger QP 3 WRITE_LAST on source 0
        e.axil_a.read32(TRC + 32'h38, depth);
        e.axil_a.write32(TRC + 32'h18, PRE);
        e.axil_a.write32(TRC + 32'h1C, POST);
        e.axil_a.write32(TRC + 32'h20, 3);
        e.axil_a.write32(TRC + 32'h24, 32'hFF_FFFF);
        e.axil_a.write32(TRC + 32'h28, {16'd0, 8'hF8, 8'h00});
        e.axil_a.write32(TRC + 32'h2C, {8'd0, 8'hFF, `OMR_OP_WRITE_LAST, 8'h01});
        e.axil_a.write32(TRC + 32'h30, 3);
        e.axil_a.write32(TRC + 32'h34, 32'hFF_FFFF);
        e.axil_a.write32(TRC + 32'h00, {17'd0, 7'b001_0001, 8'h01});  // start, sources 0 and 4
        for (int k = 0; k < 6; k++) begin
            w = e.make_write(q3, 3000, 1, 1'b0, 1'b0);
            e.post_write(q3, w, m);
            w = e.make_write(q4, 3000, 1, 1'b0, 1'b0);
            e.post_write(q4, w, m);
        end
        e.wait_done(2000000);
        // The testbench's record: A's request frames to QP 5, in order
        while (tx.try_get(
            f
        )) begin
            omr_wire_pkt p;
            p = omr_wire_pkt::decode(f);
            if (p.ok && p.is_request() && p.dqpn == 5) exp.push_back(p);
        end
        trig = -1;
        for (int i = PRE; i < exp.size(); i++)
            if (exp[i].opcode == `OMR_OP_WRITE_LAST) begin
                trig = i;
                break;
            end
        if (depth != ((CONFIG == 0) ? 4096 : 256))
            omr_log::error("TRC", $sformatf("TRACE_DEPTH %0d", depth));
        if (exp.size() != 18)
            omr_log::error("TRC", $sformatf("%0d request frames to QP 5, expected 18", exp.size()));
        if (trig < 0 || trig + POST >= exp.size()) begin
            omr_log::error("TRC", "the traffic has no trigger point followed by POST frames");
            return;
        end
        e.axil_a.read32(TRC + 32'h04, st);
        e.axil_a.read32(TRC + 32'h08, wptr);
        e.axil_a.read32(TRC + 32'h0C, tidx);
        e.axil_a.read32(TRC + 32'h10, cnt);
        e.axil_a.read32(TRC + 32'h14, lost);
        if (st != 32'h7) omr_log::error("TRC", $sformatf("TRACE_STATUS 0x%0h, expected 0x7", st));
        if (tidx != trig)
            omr_log::error("TRC", $sformatf("TRACE_TRIG_IDX %0d, expected %0d", tidx, trig));
        if (cnt != trig + POST + 1 || wptr != cnt)
            omr_log::error(
                "TRC", $sformatf(
                "TRACE_COUNT %0d, TRACE_WR_PTR %0d, expected %0d", cnt, wptr, trig + POST + 1));
        if (lost != 0) omr_log::error("TRC", $sformatf("TRACE_LOST %0d, expected 0", lost));
        for (int i = 0; i <= trig + POST; i++) begin
            bit [127:0] r;
            e.axil_a.write32(TRC + 32'h3C, i);
            for (int k = 0; k < 4; k++) begin
                e.axil_a.read32(TRC + 32'h40 + 4 * k, v);
                r[32*k+:32] = v;
            end
            if (r[55:32] != 3 || r[59:56] != 0 || r[63:60] != 0 || r[95:88] != exp[i].opcode ||
                r[87:64] != exp[i].psn || r[127:96] != exp[i].payload_len)
                omr_log::error("TRC", $sformatf(
                               {
                                   "record %0d: qpn %0d src %0d opcode 0x%02h psn %0d len %0d; ",
                                   "frame: opcode 0x%02h psn %0d len %0d"
                               },
                               i,
                               r[55:32],
                               r[59:56],
                               r[95:88],
                               r[87:64],
                               r[127:96],
                               exp[i].opcode,
                               exp[i].psn,
                               exp[i].payload_len
                               ));
            if (i > 0 && r[31:0] <= last_ts)
                omr_log::error("TRC", $sformatf(
                               "record %0d: time stamp %0d not after %0d", i, r[31:0], last_ts));
            last_ts = r[31:0];
        end
        omr_log::info("TRC", $sformatf("trace: %0d records checked, trigger at %0d", cnt, tidx));
    endtask
endclass
