// irq_aeq: the interrupt outputs of instance A against the moderation settings, and the
// asynchronous event queue ring in DRAM with its interrupt. From the Completion unit document
// ("Interrupts", "Asynchronous error event queue") and the Registers document (IRQ_STATUS,
// IRQ_ENABLE, IRQ_MOD_TICK, IRQ_MOD, AEQ_BASE, AEQ_CFG, AEQ_CI, AEQ_PI, AEQ_CTRL), with one
// signaled Write at a time, each CQE's time taken from its write response in the memory model:
// - count: vector 1 with count 3 and no timer stays low after the first two CQEs of its CQ
//   and rises within a few cycles of the third's write response; IRQ_STATUS shows it, a
//   write 1 to clear drops the output, and with IRQ_ENABLE clear a fire sets only the status;
// - timer: vector 2 with count 10, timer 4 and IRQ_MOD_TICK 250 rises between 751 and 1,000
//   cycles (plus the compare and the output register) after its CQE's write response, and
//   with tick 1,000 and timer 2 between 1,001 and 2,000 cycles;
// - event ring: a ring of 2 entries with vector 3 (count 1); signaled Writes of a QP whose send
//   CQ (6) was never created give events {2, 6}: the first two are written to slots 0 and 1
//   (event word, owner bit 1, the rest zero) and each raises vector 3 after its write
//   response, the third finds the ring full, is not written and sets AEQ_PI.overflow; after
//   AEQ_CI 2 and AEQ_CTRL.clear_lost the fourth goes to slot 0 with owner bit 0 and AEQ_PI
//   reads 3; the on-chip queue (AEQ_STATUS) stays empty throughout;
// - CQ overflow into the ring: a one-entry send CQ (7) that firmware does not consume gets two
//   CQEs; the second is dropped and its event {1, 7} goes to slot 1 with owner bit 0, raises
//   vector 3, and AEQ_PI reads 4; CQ_ERR shows the overflow with CQN 7.
// The test fails when the interrupt probe of the testbench top is not compiled in.
class irq_aeq_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    // Registers document, "Map"
    localparam bit [31:0] REG_IRQ_MOD_TICK = 32'h0000_0308;
    localparam bit [31:0] REG_AEQ_CTRL = 32'h0000_0408;
    localparam bit [31:0] REG_AEQ_BASE_LO = 32'h0000_0420;
    localparam bit [31:0] REG_AEQ_BASE_HI = 32'h0000_0424;
    localparam bit [31:0] REG_AEQ_CFG = 32'h0000_0428;
    localparam bit [31:0] REG_AEQ_CI = 32'h0000_042C;
    localparam bit [31:0] REG_AEQ_PI = 32'h0000_0430;
    // Cycles allowed from a write response to the interrupt output: the count compare and the
    // output register, plus the sampling of this test
    localparam int unsigned IRQ_SLACK = 16;

    longint unsigned irq_rise[8][$];  // memory-model cycle of each rising edge of irq_a[v]
    longint unsigned cq_done[int unsigned][$];  // write-response cycle of each CQE, per CQN
    omr_axi_burst aeq_wr[$];  // entry writes into the event queue ring
    omr_fw_cq cqs[int unsigned];
    longint unsigned aeq_base;
    longint unsigned aeq_len;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("irq_aeq", vifs, 20000000);
    endfunction

    // Rising edges of instance A's interrupt outputs, stamped with the memory model's cycle.
    task irq_monitor();
        bit [7:0] prev;
        prev = '0;
        forever begin
            @(posedge vifs.core_a.clk);
            for (int v = 0; v < 8; v++)
            if (omr_tb_probe_pkg::irq_a[v] && !prev[v]) irq_rise[v].push_back(e.mem_a.cycle);
            prev = omr_tb_probe_pkg::irq_a;
        end
    endtask

    // First byte a write burst wrote: its beat address may lie below the data (a 32-byte
    // write on a 64-byte bus starts at the beat boundary), so the first strobe counts.
    static function longint unsigned first_byte(omr_axi_burst b);
        longint unsigned aligned;
        aligned = b.addr & ~((64'd1 << b.size) - 64'd1);
        for (int unsigned j = 0; j < (1 << b.size); j++)
        if (b.beat_strb[0][j]) return aligned + 64'(j);
        return b.addr;
    endfunction

    // Write responses of A's memory: CQE writes by CQ, entry writes of the event ring.
    task write_monitor();
        mailbox #(omr_axi_burst) mbx;
        mbx = new();
        e.mem_a.subscribe_writes(mbx);
        forever begin
            omr_axi_burst    b;
            longint unsigned a;
            mbx.get(b);
            a = first_byte(b);
            if (aeq_len != 0 && a >= aeq_base && a < aeq_base + aeq_len) aeq_wr.push_back(b);
            foreach (cqs[n])
            if (a >= cqs[n].base && a < cqs[n].base + 32 * longint'(cqs[n].size()))
                cq_done[n].push_back(b.done_cycle);
        end
    endtask

    task wait_until_cqes(int unsigned cqn, int unsigned n);
        int unsigned t;
        t = 0;
        while (cq_done[cqn].size() < n && t < 40000) begin
            e.wait_cycles(16);
            t += 16;
        end
        if (cq_done[cqn].size() < n)
            omr_log::error(
                "IRQ_AEQ", $sformatf(
                "CQ %0d: %0d CQE writes answered, expected %0d", cqn, cq_done[cqn].size(), n));
    endtask

    // One signaled Write on q, its send CQE left to the scoreboard unless drop_cqe.
    task post_one(omr_fw_qp q, bit drop_cqe = 1'b0);
        omr_fw_wqe  w;
        omr_ref_msg m;
        w          = e.make_write(q, rng.range(1, 2000), 1, 1'b0);
        w.signaled = 1'b1;
        e.post_write(q, w, m);
        if (drop_cqe) m.send_cqe = null;
    endtask

    task create_cq_irq(int unsigned cqn, int unsigned vector);
        omr_fw_cq cq;
        e.fw_a.create_cq(cqn, 6, cq, vector, 1'b1);
        e.sb.add_region("A", cq.base, 32 * longint'(cq.size()), "cq");
        cqs[cqn]     = cq;
        cq_done[cqn] = {};
    endtask

    function omr_fw_qp pair_on(int unsigned qpn_a, int unsigned qpn_b, int unsigned scq);
        omr_fw_qp q;
        q          = e.new_pair(qpn_a, qpn_b, `OMR_MTU_1024, 1'b0);
        q.scq      = scq;
        q.rcq      = 0;
        q.peer.scq = 1;
        q.peer.rcq = 1;
        return q;
    endfunction

    task expect_status(bit [7:0] mask, bit [7:0] val, string what);
        bit [31:0] d;
        e.fw_a.rd(omr_fw_agent::REG_IRQ_STATUS, d);
        if ((d[7:0] & mask) != val)
            omr_log::error(
                "IRQ_AEQ", $sformatf(
                "%s: IRQ_STATUS 0x%02h, expected 0x%02h in 0x%02h", what, d[7:0], val, mask));
    endtask

    // Vector v rises once within [lo, hi] cycles of t0 and not before.
    task expect_rise(int unsigned v, longint unsigned t0, longint unsigned lo, longint unsigned hi,
                     int unsigned n_before, string what);
        int unsigned t;
        t = 0;
        while (irq_rise[v].size() == n_before && t < int'(hi) + 4000) begin
            e.wait_cycles(8);
            t += 8;
        end
        if (irq_rise[v].size() != n_before + 1) begin
            omr_log::error("IRQ_AEQ", $sformatf(
                           "%s: vector %0d rose %0d times, expected once",
                           what,
                           v,
                           irq_rise[v].size() - n_before
                           ));
        end else if (irq_rise[v][n_before] < t0 + lo || irq_rise[v][n_before] > t0 + hi) begin
            omr_log::error("IRQ_AEQ", $sformatf(
                           "%s: vector %0d rose %0d cycles after the CQE, expected %0d to %0d",
                           what,
                           v,
                           longint'(irq_rise[v][n_before]) - longint'(t0),
                           lo,
                           hi
                           ));
        end else begin
            omr_log::info("TEST", $sformatf(
                          "%s: vector %0d rose %0d cycles after (%0d to %0d)",
                          what,
                          v,
                          irq_rise[v][n_before] - t0,
                          lo,
                          hi
                          ));
        end
    endtask

    task clear_vector(int unsigned v);
        e.fw_a.wr(omr_fw_agent::REG_IRQ_STATUS, 32'(1 << v));
        e.wait_cycles(8);
        if (omr_tb_probe_pkg::irq_a[v])
            omr_log::error("IRQ_AEQ", $sformatf("irq[%0d] still high after IRQ_STATUS clear", v));
        expect_status(8'(1 << v), 8'h00, "after the clear");
    endtask

    task phase_count(omr_fw_qp q);
        int unsigned n0;
        e.fw_a.wr(omr_fw_agent::REG_IRQ_MOD + 4 * 1, {16'd0, 8'd0, 8'd3});
        n0 = irq_rise[1].size();
        for (int unsigned i = 1; i <= 3; i++) begin
            post_one(q);
            wait_until_cqes(4, i);
            if (i < 3) begin
                e.wait_cycles(1500);
                if (irq_rise[1].size() != n0)
                    omr_log::error("IRQ_AEQ", $sformatf("count 3: vector 1 rose after %0d CQEs", i
                                   ));
                expect_status(8'h02, 8'h00, "count 3 before the third CQE");
            end
        end
        expect_rise(1, cq_done[4][2], 0, IRQ_SLACK, n0, "count 3, third CQE");
        expect_status(8'h02, 8'h02, "count 3 fired");
        if (!omr_tb_probe_pkg::irq_a[1])
            omr_log::error("IRQ_AEQ", "irq[1] low while IRQ_STATUS bit 1 and IRQ_ENABLE bit 1 set");
        clear_vector(1);
        // masked: IRQ_ENABLE bit 1 clear, the status is set but the output stays low
        e.fw_a.wr(omr_fw_agent::REG_IRQ_MOD + 4 * 1, {16'd0, 8'd0, 8'd1});
        e.fw_a.wr(omr_fw_agent::REG_IRQ_ENABLE, 32'h0000_00FD);
        n0 = irq_rise[1].size();
        post_one(q);
        wait_until_cqes(4, 4);
        e.wait_cycles(200);
        expect_status(8'h02, 8'h02, "count 1 with the vector disabled");
        if (irq_rise[1].size() != n0)
            omr_log::error("IRQ_AEQ", "irq[1] rose with IRQ_ENABLE bit 1 clear");
        e.fw_a.wr(omr_fw_agent::REG_IRQ_ENABLE, 32'h0000_00FF);
        e.wait_cycles(8);
        if (!omr_tb_probe_pkg::irq_a[1])
            omr_log::error("IRQ_AEQ", "irq[1] low after IRQ_ENABLE bit 1 set with status pending");
        clear_vector(1);
    endtask

    task phase_timer(omr_fw_qp q, int unsigned tick, int unsigned timer, int unsigned n_cqe);
        int unsigned n0;
        e.fw_a.wr(REG_IRQ_MOD_TICK, tick);
        e.fw_a.wr(omr_fw_agent::REG_IRQ_MOD + 4 * 2, {16'(timer), 8'd0, 8'd10});
        n0 = irq_rise[2].size();
        post_one(q);
        wait_until_cqes(5, n_cqe);
        expect_rise(2, cq_done[5][n_cqe-1], (timer - 1) * tick + 1, timer * tick + IRQ_SLACK, n0,
                    $sformatf("timer %0d, tick %0d", timer, tick));
        expect_status(8'h04, 8'h04, "timer fired");
        clear_vector(2);
    endtask

    // Wait until the ring has n entry writes answered, or AEQ_PI shows the overflow.
    task wait_aeq(int unsigned n, bit overflow);
        int unsigned        t;
        bit          [31:0] d;
        t = 0;
        d = '0;
        while (t < 40000) begin
            if (!overflow && aeq_wr.size() >= n) break;
            if (overflow) begin
                e.fw_a.rd(REG_AEQ_PI, d);
                if (d[16]) break;
            end
            e.wait_cycles(64);
            t += 64;
        end
    endtask

    function void check_entry(omr_axi_burst b, int unsigned slot, bit owner, bit [31:0] ev);
        bit [255:0] v;
        bit [255:0] x;
        if (first_byte(b) != aeq_base + 32 * longint'(slot))
            omr_log::error("IRQ_AEQ", $sformatf(
                           "event entry written at 0x%0h, expected slot %0d", first_byte(b), slot));
        v                          = e.acc_a.read_le(aeq_base + 32 * longint'(slot), 32);
        x                          = '0;
        x[`OMR_AEQE_EVENT_LSB+:32] = ev;
        x[`OMR_AEQE_OWNER_LSB]     = owner;
        if (v != x)
            omr_log::error("IRQ_AEQ", $sformatf(
                           "event ring slot %0d: 0x%064h, expected 0x%064h", slot, v, x));
        if (b.resp != `OMR_AXI_RESP_OKAY)
            omr_log::error("IRQ_AEQ", "event entry write not answered OKAY");
    endfunction

    task phase_aeq(omr_fw_qp q);
        bit          [31:0] d;
        bit          [31:0] ev;
        int unsigned        n0;
        ev       = {8'd2, 24'd6};
        aeq_base = e.fw_a.ring_alloc.alloc(64, 64);
        for (int i = 0; i < 64; i++) e.acc_a.write_byte(aeq_base + 64'(i), 8'h00);
        e.sb.add_region("A", aeq_base, 64, "other");
        aeq_len = 64;
        e.fw_a.wr(REG_AEQ_BASE_LO, aeq_base[31:0]);
        e.fw_a.wr(REG_AEQ_BASE_HI, {16'd0, aeq_base[47:32]});
        e.fw_a.wr(REG_AEQ_CI, 32'd0);
        e.fw_a.wr(omr_fw_agent::REG_IRQ_MOD + 4 * 3, {16'd0, 8'd0, 8'd1});
        e.fw_a.wr(REG_AEQ_CFG, {20'd0, 4'd1, 1'b0, 3'd3, 3'd0, 1'b1});
        for (int unsigned i = 0; i < 2; i++) begin
            n0 = irq_rise[3].size();
            post_one(q, 1'b1);
            wait_aeq(i + 1, 1'b0);
            if (aeq_wr.size() != i + 1) begin
                omr_log::error("IRQ_AEQ", $sformatf(
                               "%0d event entries written, expected %0d", aeq_wr.size(), i + 1));
                return;
            end
            check_entry(aeq_wr[i], i, 1'b1, ev);
            expect_rise(3, aeq_wr[i].done_cycle, 0, IRQ_SLACK, n0, $sformatf("event entry %0d", i));
            clear_vector(3);
        end
        // the third event finds the ring full
        n0 = irq_rise[3].size();
        post_one(q, 1'b1);
        wait_aeq(0, 1'b1);
        e.wait_cycles(500);
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[17:0] != {1'b0, 1'b1, 16'd2})
            omr_log::error("IRQ_AEQ", $sformatf(
                           "AEQ_PI 0x%08h after an event on a full ring; expected overflow, pi 2", d
                           ));
        if (aeq_wr.size() != 2)
            omr_log::error("IRQ_AEQ", $sformatf(
                           "%0d event entries written into a ring of 2", aeq_wr.size()));
        if (irq_rise[3].size() != n0)
            omr_log::error("IRQ_AEQ", "vector 3 rose for an event not written");
        check_entry(aeq_wr[0], 0, 1'b1, ev);
        // consumed: the fourth goes to slot 0 on the second pass
        e.fw_a.wr(REG_AEQ_CI, 32'd2);
        e.fw_a.wr(REG_AEQ_CTRL, 32'h2);
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[17:16] != 2'b00)
            omr_log::error("IRQ_AEQ", $sformatf("AEQ_PI 0x%08h after AEQ_CTRL.clear_lost", d));
        n0 = irq_rise[3].size();
        post_one(q, 1'b1);
        wait_aeq(3, 1'b0);
        if (aeq_wr.size() != 3) begin
            omr_log::error("IRQ_AEQ", $sformatf(
                           "%0d event entries written, expected 3", aeq_wr.size()));
            return;
        end
        check_entry(aeq_wr[2], 0, 1'b0, ev);
        expect_rise(3, aeq_wr[2].done_cycle, 0, IRQ_SLACK, n0, "event entry, second pass");
        clear_vector(3);
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[17:0] != 18'd3)
            omr_log::error("IRQ_AEQ", $sformatf("AEQ_PI 0x%08h, expected pi 3", d));
        e.fw_a.rd(omr_fw_agent::REG_AEQ_STATUS, d);
        if (d[5:0] != 6'd0)
            omr_log::error(
                "IRQ_AEQ", $sformatf(
                "AEQ_STATUS 0x%08h: the on-chip queue took events while the ring was on", d));
        e.fw_a.wr(omr_fw_agent::REG_CQ_ERR, 32'h7);
    endtask

    task phase_cq_overflow(omr_fw_qp q);
        omr_fw_cq           cq;
        bit          [31:0] d;
        int unsigned        n0;
        e.fw_a.create_cq(7, 0, cq);
        cq.enabled = 1'b0;  // firmware does not consume it
        e.sb.add_region("A", cq.base, 32, "cq");
        e.sb.watch_cq["A.7"] = 1'b1;
        n0                   = irq_rise[3].size();
        post_one(q, 1'b1);
        post_one(q, 1'b1);
        wait_aeq(4, 1'b0);
        if (aeq_wr.size() != 4) begin
            omr_log::error(
                "IRQ_AEQ", $sformatf(
                "%0d event entries written, expected 4 after the CQ overflow", aeq_wr.size()));
            return;
        end
        check_entry(aeq_wr[3], 1, 1'b0, {8'd1, 24'd7});
        expect_rise(3, aeq_wr[3].done_cycle, 0, IRQ_SLACK, n0, "CQ overflow event entry");
        clear_vector(3);
        e.fw_a.rd(REG_AEQ_PI, d);
        if (d[17:0] != 18'd4)
            omr_log::error("IRQ_AEQ", $sformatf("AEQ_PI 0x%08h, expected pi 4", d));
        e.fw_a.rd(omr_fw_agent::REG_CQ_ERR, d);
        if (!d[0] || d[31:16] != 16'd7)
            omr_log::error("IRQ_AEQ", $sformatf("CQ_ERR 0x%08h: expected overflow with CQN 7", d));
        e.fw_a.wr(omr_fw_agent::REG_CQ_ERR, 32'h7);
    endtask

    virtual task body();
        omr_fw_cq cq;
        omr_fw_qp qc;
        omr_fw_qp qt;
        omr_fw_qp qe;
        omr_fw_qp qo;
        aeq_len = 0;
        if (!omr_tb_probe_pkg::irq_on) begin
            omr_log::error("IRQ_AEQ",
                           "the interrupt probe of the testbench top is not compiled in");
            return;
        end
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        create_cq_irq(4, 1);
        create_cq_irq(5, 2);
        qc = pair_on(8, 32, 4);
        qt = pair_on(9, 33, 5);
        qe = pair_on(10, 34, 6);  // CQ 6 is never created
        e.create_pair(qc);
        e.create_pair(qt);
        qo = pair_on(11, 35, 7);  // CQ 7: one entry, created in phase_cq_overflow
        e.create_pair(qe);
        e.create_pair(qo);
        e.fw_a.wr(omr_fw_agent::REG_IRQ_ENABLE, 32'h0000_00FF);
        fork
            irq_monitor();
            write_monitor();
        join_none
        phase_count(qc);
        phase_timer(qt, 250, 4, 1);
        phase_timer(qt, 1000, 2, 2);
        phase_aeq(qe);
        phase_cq_overflow(qo);
        e.wait_done();
        if (irq_rise[0].size() != 0)
            omr_log::error("IRQ_AEQ", $sformatf(
                           "vector 0 (no CQ with interrupts) rose %0d times", irq_rise[0].size()));
    endtask
endclass
