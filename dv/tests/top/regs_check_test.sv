// regs_check: the register map of instance A against the table generated from the SystemRDL
// source (dv/tests/cases/reg_table.svh, by dv/scripts/gen_reg_table.py):
// - ID, VERSION and CONFIG read before STATUS.init_done (CONFIG per the configuration table);
//   then every register's reset value on the bits that have one, STATUS.init_done with every
//   unit_init_done bit, zero RX drop record and event queue, write-only bits reading 0;
// - read-write bits: a random pattern and its complement read back; read-only bits unchanged by
//   writes; write-1-to-clear bits stay 0 when written with nothing pending; pulse bits read 0;
// - command registers with side-effect-free operands: QP_CMD and CQ_CMD with a QP / CQ number
//   beyond the configuration (ignored; a CQ read of one returns zeros), CQ_CI_DB, AEQ_CTRL pop
//   of an empty queue, CNT_CTRL, SCHED_CTRL.step, the doorbells of QP 0 and of the last QP;
// - byte strobes on SCRATCH (partial update, no strobe: no effect);
// - SLVERR and read data 0 on every unmapped word of the register page, the unmapped rest of the
//   trace page, the reserved debug page, the unmapped doorbell page offsets and pages at or
//   above the QP count, and no effect of those writes (every register still at its reset value
//   at the end).
class regs_check_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    omr_axil_driver d;
    int unsigned n_checked;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("regs_check", vifs, 2000000);
    endfunction

    task expect_read(bit [31:0] addr, bit [31:0] mask, bit [31:0] value, bit [1:0] resp,
                     string what);
        bit [31:0] v;
        bit [ 1:0] r;
        d.read(addr, v, r);
        n_checked++;
        if (r != resp || (v & mask) != (value & mask))
            omr_log::error("REG", $sformatf(
                           "%s (0x%08h): read 0x%08h resp %0d, expected 0x%08h under mask 0x%08h resp %0d",
                           what,
                           addr,
                           v,
                           r,
                           value,
                           mask,
                           resp
                           ));
    endtask

    task expect_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] resp,
                      string what);
        bit [1:0] r;
        d.write(addr, data, strb, r);
        n_checked++;
        if (r != resp)
            omr_log::error(
                "REG", $sformatf(
                "%s (0x%08h): write 0x%08h answered %0d, expected %0d", what, addr, data, r, resp));
    endtask

    // Bits whose value the hardware may change by itself (status, counters, command results)
    function bit volatile_reg(string n);
        return n == "STATUS" || n == "CQ_PI" || n == "CQ_STATE" || n.substr(0, 9) == "CNT_SHADOW" ||
            n == "RX_DROP_LAST" || n == "RX_DROP_TOTAL" || n == "AEQ_DATA" || n == "AEQ_STATUS";
    endfunction

    virtual task body();
        omr_reg_entry_t        t       [$];
        bit                    mapped  [int unsigned];
        int unsigned           num_qp;
        bit             [31:0] exp_cfg;
        bit                    seen;
        bit             [31:0] v;
        bit             [31:0] unmapped[$];
        d                      = e.axil_a;
        num_qp                 = e.num_qp;
        // no traffic: both dumps may be empty, and any frame sent is checked
        pcap_may_be_empty["A"] = 1'b1;
        pcap_may_be_empty["B"] = 1'b1;
        e.read_counters_at_end = 1'b0;
        omr_reg_table(t);
        foreach (t[i]) mapped[t[i].addr] = 1'b1;
        d.init();
        e.axil_b.init();
        e.mac_a.init();
        e.mac_b.init();
        e.open_dumps();
        do @(posedge vifs.core_a.clk); while (vifs.core_a.rst || vifs.mac_a.rst);
        // identification before init_done
        exp_cfg = (CONFIG == `OMR_CFG_BOOT_25G) ? 32'h0001_0406 : 32'h0000_0A0E;
        expect_read(32'h0, 32'hFFFF_FFFF, 32'h4F4D5243, 2'b00, "ID before init_done");
        expect_read(32'h4, 32'hFFFF_FFFF, 32'h0001_0000, 2'b00, "VERSION before init_done");
        expect_read(32'h8, 32'h0001_1F1F, exp_cfg, 2'b00, "CONFIG before init_done");
        d.poll32(32'h14, 32'h1, 32'h1, 4000, 32, seen, v);
        if (!seen) omr_log::error("REG", "STATUS.init_done never set");
        expect_read(32'h14, 32'h0000_FF07, 32'h0000_FF01, 2'b00, "STATUS after init");
        expect_read(32'h410, 32'hFFFF_FFFF, 32'h0, 2'b00, "RX_DROP_LAST after reset");
        expect_read(32'h414, 32'hFFFF_FFFF, 32'h0, 2'b00, "RX_DROP_TOTAL after reset");
        expect_read(32'h400, 32'hFFFF_FFFF, 32'h0, 2'b00, "AEQ_DATA after reset");
        expect_read(32'h404, 32'hFFFF_FFFF, 32'h0, 2'b00, "AEQ_STATUS after reset");
        expect_read(32'h100, 32'h8000_0000, 32'h0, 2'b00, "QP_CMD.busy after reset");
        expect_read(32'h210, 32'h8000_0000, 32'h0, 2'b00, "CQ_CMD.busy after reset");
        // reset values and write-only bits
        foreach (t[i]) begin
            expect_read(t[i].addr, t[i].reset_mask & ~(t[i].wo_mask | t[i].pulse_mask), t[i].reset,
                        2'b00, {t[i].name, " reset value"});
            if ((t[i].wo_mask | t[i].pulse_mask) != 0)
                expect_read(t[i].addr, t[i].wo_mask | t[i].pulse_mask, 32'h0, 2'b00, {
                            t[i].name, " write-only bits"});
        end
        // storage registers: pattern, complement, restore; read-only bits unchanged
        foreach (t[i]) begin
            bit [31:0] prev_val;
            bit [31:0] p;
            bit [ 1:0] r;
            if (t[i].command) continue;
            d.read(t[i].addr, prev_val, r);
            p = rng.next32();
            for (int k = 0; k < 2; k++) begin
                expect_write(t[i].addr, p, 4'hF, 2'b00, {t[i].name, " write"});
                expect_read(t[i].addr, t[i].rw_mask, p, 2'b00, {t[i].name, " read-write bits"});
                if (!volatile_reg(t[i].name))
                    expect_read(t[i].addr, t[i].ro_mask | t[i].w1c_mask, prev_val, 2'b00, {
                                t[i].name, " read-only bits after a write"});
                p = ~p;
            end
            expect_write(t[i].addr, t[i].reset, 4'hF, 2'b00, {t[i].name, " restore"});
        end
        // byte strobes
        expect_write(32'h18, 32'h1122_3344, 4'hF, 2'b00, "SCRATCH");
        expect_write(32'h18, 32'hAABB_CCDD, 4'h2, 2'b00, "SCRATCH byte 1");
        expect_read(32'h18, 32'hFFFF_FFFF, 32'h1122_CC44, 2'b00, "SCRATCH after a byte write");
        expect_write(32'h18, 32'hAABB_CCDD, 4'h9, 2'b00, "SCRATCH bytes 3 and 0");
        expect_read(32'h18, 32'hFFFF_FFFF, 32'hAA22_CCDD, 2'b00, "SCRATCH after bytes 3 and 0");
        expect_write(32'h18, 32'h5555_5555, 4'h0, 2'b00, "SCRATCH without strobes");
        expect_read(32'h18, 32'hFFFF_FFFF, 32'hAA22_CCDD, 2'b00, "SCRATCH after no strobes");
        expect_write(32'h18, 32'h0, 4'hF, 2'b00, "SCRATCH restore");
        // command registers with operands that change nothing
        expect_write(32'h100, 32'h0000_FFFF, 4'hF, 2'b00, "QP_CMD write, QPN out of range");
        expect_read(32'h100, 32'h0001_FFFF, 32'h0000_FFFF, 2'b00, "QP_CMD fields");
        d.poll32(32'h100, 32'h8000_0000, 32'h0, 100, 2, seen, v);
        if (!seen) omr_log::error("REG", "QP_CMD.busy stays set for a QPN out of range");
        expect_write(32'h100, 32'h0001_FFFF, 4'hF, 2'b00, "QP_CMD read, QPN out of range");
        d.poll32(32'h100, 32'h8000_0000, 32'h0, 100, 2, seen, v);
        if (!seen) omr_log::error("REG", "QP_CMD.busy stays set for a read of a QPN out of range");
        expect_read(32'h180, 32'hFFFF_FFFF, 32'h0, 2'b00, "QP_CTX_DATA[0] after an ignored read");
        expect_write(32'h210, 32'h0001_FFFF, 4'hF, 2'b00, "CQ_CMD read, CQN out of range");
        d.poll32(32'h210, 32'h8000_0000, 32'h0, 100, 2, seen, v);
        if (!seen) omr_log::error("REG", "CQ_CMD.busy stays set for a CQN out of range");
        expect_read(32'h210, 32'h0003_FFFF, 32'h0001_FFFF, 2'b00, "CQ_CMD fields");
        expect_read(32'h218, 32'hFFFF_FFFF, 32'h0, 2'b00, "CQ_PI of a CQN out of range");
        expect_read(32'h21C, 32'hFFFF_FFFF, 32'h0, 2'b00, "CQ_STATE of a CQN out of range");
        expect_write(32'h214, 32'hFFFF_0005, 4'hF, 2'b00, "CQ_CI_DB, CQN out of range");
        expect_read(32'h214, 32'hFFFF_FFFF, 32'h0, 2'b00, "CQ_CI_DB reads 0");
        expect_write(32'h408, 32'h1, 4'hF, 2'b00, "AEQ_CTRL pop of an empty queue");
        expect_read(32'h404, 32'hFFFF_FFFF, 32'h0, 2'b00, "AEQ_STATUS after the pop");
        expect_write(32'h408, 32'h2, 4'hF, 2'b00, "AEQ_CTRL clear_lost");
        expect_write(32'h900, 32'h1, 4'hF, 2'b00, "CNT_CTRL snapshot");
        expect_read(32'h900, 32'hFFFF_FFFF, 32'h0, 2'b00, "CNT_CTRL reads 0");
        expect_write(32'h50, 32'h3, 4'hF, 2'b00, "SCHED_CTRL freeze and step");
        expect_read(32'h50, 32'h3, 32'h1, 2'b00, "SCHED_CTRL: freeze set, step reads 0");
        expect_write(32'h50, 32'h0, 4'hF, 2'b00, "SCHED_CTRL restore");
        expect_write(32'h300, 32'hFF, 4'hF, 2'b00, "IRQ_STATUS write 1 to clear");
        expect_read(32'h300, 32'hFF, 32'h0, 2'b00, "IRQ_STATUS with nothing pending");
        expect_write(32'h220, 32'hFFFF_FFFF, 4'hF, 2'b00, "CQ_ERR write 1 to clear");
        expect_read(32'h220, 32'hFFFF_FFFF, 32'h0, 2'b00, "CQ_ERR with nothing recorded");
        expect_write(32'h0400_0000, 32'h0, 4'hF, 2'b00, "SQ_DB of QP 0");
        expect_write(32'h0400_0008, 32'h0, 4'hF, 2'b00, "RQ_DB of QP 0");
        expect_read(32'h0400_0000 + 32'h1000 * (num_qp - 1), 32'hFFFF_FFFF, 32'h0, 2'b00,
                    "SQ_DB of the last QP");
        expect_read(32'h0400_0008 + 32'h1000 * (num_qp - 1), 32'hFFFF_FFFF, 32'h0, 2'b00,
                    "RQ_DB of the last QP");
        // unmapped: every other word of the register page, reserved pages, doorbell holes
        for (int unsigned a = 0; a < 32'h1000; a += 4) begin
            if (mapped.exists(a)) continue;
            expect_read(a, 32'hFFFF_FFFF, 32'h0, 2'b10, "unmapped register word");
            expect_write(a, 32'hFFFF_FFFF, 4'hF, 2'b10, "unmapped register word");
        end
        unmapped = '{
            32'h1050,
            32'h1FFC,
            32'h2000,
            32'h2FFC,
            32'h3000,
            32'h0010_0000,
            32'h0100_0000,
            32'h0400_0004,
            32'h0400_000C,
            32'h0400_0010,
            32'h0400_0FFC,
            32'h0400_0000 + 32'h1000 * num_qp,
            32'h0400_0008 + 32'h1000 * num_qp,
            32'h07FF_FFFC,
            32'h0800_0000,
            32'hFFFF_FFFC
        };
        foreach (unmapped[i]) begin
            expect_read(unmapped[i], 32'hFFFF_FFFF, 32'h0, 2'b10, "unmapped address");
            expect_write(unmapped[i], 32'h0, 4'hF, 2'b10, "unmapped address");
        end
        // the unmapped writes changed nothing
        foreach (t[i]) begin
            if (volatile_reg(t[i].name) || t[i].command) continue;
            expect_read(t[i].addr, t[i].reset_mask & ~(t[i].wo_mask | t[i].pulse_mask), t[i].reset,
                        2'b00, {t[i].name, " at the end"});
        end
        omr_log::info("REG", $sformatf(
                      "%0d registers in the table, %0d accesses checked", t.size(), n_checked));
    endtask
endclass
