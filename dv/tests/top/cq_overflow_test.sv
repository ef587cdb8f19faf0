// cq_overflow: a send CQ of 4 entries that firmware does not consume, on A, while 7 signaled
// Writes of one QP complete into it and other QPs run on their own CQs. From the Completion unit
// document ("Overflow") and the Registers document (CQ_STATE, CQ_ERR, AEQ_DATA): the first 4
// CQEs are written to slots 0 to 3 exactly as the reference model predicts, the other 3 are
// dropped and no slot is written over; CQ_STATE.overflow is set, CQ_ERR.overflow is set with the
// CQN, the event queue holds one entry (code 1, the CQN) for the first overflow only, and the
// completion unit's full-CQ event counts the 3 drops. Every payload is still placed byte-exact
// (the scoreboard checks the destination buffers). Then the CQ is created again (overflow
// cleared) and 2 more Writes complete into slots 0 and 1 of the new ring.
class cq_overflow_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;  // Registers document, AEQ_CTRL

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("cq_overflow", vifs, 20000000);
    endfunction

    // Post n signaled Writes on q; their send CQEs are judged here, not by the scoreboard.
    task post_n(omr_fw_qp q, int unsigned n, ref omr_cqe exp[$]);
        for (int unsigned i = 0; i < n; i++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(q, rng.range(1, 3000), 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(q, w, m);
            exp.push_back(m.send_cqe);
            m.send_cqe = null;
        end
    endtask

    // The CQEs in the slots of cq equal exp[from ..] (slot k holds exp[from + k]).
    function void check_slots(omr_fw_cq cq, omr_cqe exp[$], int unsigned from, int unsigned n,
                              string what);
        for (int unsigned k = 0; k < n; k++) begin
            omr_cqe c;
            string  diff;
            c = new();
            c.unpack(e.acc_a.read_le(cq.slot_addr(16'(k)), 32));
            c.inst = "A";
            c.cqn  = cq.cqn;
            if (e.acc_a.read_byte(cq.slot_addr(16'(k)) + 31) != 8'h01)
                omr_log::error("CQ_OVERFLOW", $sformatf(
                               "%s: slot %0d holds no CQE of the first pass", what, k));
            else if (!exp[from+k].compare(c, diff))
                omr_log::error("CQ_OVERFLOW", $sformatf(
                               "%s: slot %0d: %s\n  expected %s\n  observed %s",
                               what,
                               k,
                               diff,
                               exp[from+k].convert2string(),
                               c.convert2string()
                               ));
        end
    endfunction

    virtual task body();
        omr_fw_cq           cq;
        omr_fw_cq           vcq;
        omr_fw_qp           others[$];
        omr_fw_qp           v;
        omr_cqe             exp   [$];
        bit          [31:0] d;
        bit          [31:0] pi;
        bit          [31:0] st;
        int unsigned        t;
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        e.create_cq("A", 3, 2, vcq);
        vcq.enabled          = 1'b0;  // firmware does not consume it
        e.sb.watch_cq["A.3"] = 1'b1;
        make_pairs(plusarg_int("qps", 3), 16, 40, 0, 1, others, 1'b1);
        v          = e.new_pair(8, 32, `OMR_MTU_1024, 1'b0);
        v.scq      = 3;
        v.rcq      = 3;
        v.peer.scq = 1;
        v.peer.rcq = 1;
        e.create_pair(v);
        e.read_counters("A");
        post_n(v, 7, exp);
        random_traffic(others, plusarg_int("msgs", 20), 8192, 4, 16, 30);
        e.wait_done();
        check_slots(vcq, exp, 0, 4, "full CQ");
        e.fw_a.read_cq(3, pi, st);
        if (pi[15:0] != 16'd4 || !st[0] || !st[1])
            omr_log::error(
                "CQ_OVERFLOW", $sformatf(
                "CQ_PI 0x%08h CQ_STATE 0x%08h: expected producer index 4, enabled, overflow", pi, st
                ));
        e.fw_a.rd(omr_fw_agent::REG_CQ_ERR, d);
        if (!d[0] || d[31:16] != 16'd3)
            omr_log::error("CQ_OVERFLOW", $sformatf("CQ_ERR 0x%08h: expected overflow with CQN 3", d
                           ));
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, st);
        e.fw_a.rd(omr_fw_agent::REG_AEQ_DATA, d);
        if (st[5:0] != 6'd1 || d != {8'd1, 24'd3})
            omr_log::error("CQ_OVERFLOW", $sformatf(
                           "event queue: %0d entries, head 0x%08h; expected one entry, code 1 CQN 3",
                           st[5:0],
                           d
                           ));
        e.fw_a.wr(REG_AEQ_CTRL, 32'h1);
        e.fw_a.wr(omr_fw_agent::REG_CQ_ERR, 32'h7);
        begin
            longint unsigned full0;
            full0 = e.counter("A", "cmpl_cq_full");
            e.read_counters("A");
            if (e.counter("A", "cmpl_cq_full") - full0 != 3)
                omr_log::error("CQ_OVERFLOW", $sformatf(
                               "full-CQ event counted %0d drops, expected 3",
                               e.counter(
                                   "A", "cmpl_cq_full"
                               ) - full0
                               ));
        end
        if (e.sb.watched.size() != 0)
            omr_log::error("CQ_OVERFLOW", $sformatf(
                           "%0d CQEs of the unconsumed CQ were polled", e.sb.watched.size()));
        // created again: the overflow is cleared and new CQEs go to the new ring's first slots
        e.create_cq("A", 3, 2, vcq);
        vcq.enabled = 1'b0;
        e.fw_a.read_cq(3, pi, st);
        if (st[1]) omr_log::error("CQ_OVERFLOW", "CQ_STATE.overflow still set after create");
        post_n(v, 2, exp);
        e.wait_done();
        t = 0;
        while (e.acc_a.read_byte(
            vcq.slot_addr(1) + 31
        ) != 8'h01 && t < 20000) begin
            e.wait_cycles(16);
            t += 16;
        end
        check_slots(vcq, exp, 7, 2, "CQ created again");
    endtask
endclass
