// omr_fw_agent: the firmware of one omr_top instance, on the AXI4-Lite driver (registers and
// doorbells, Registers document) and the memory backdoor (rings and buffers in DRAM):
// - init(): polls STATUS.init_done, checks ID and CONFIG, writes SRC_MAC, SRC_IP, UDP_PORT,
//   CTX_BASE and the unit configuration knobs, then sets CTRL.enable;
// - create_cq(): allocates and clears a ring, writes CQ_BASE, CQ_LOG_SIZE, CQ_VECTOR, CQ_CMD
//   (create) and polls CQ_CMD.busy;
// - create_qp(): allocates the QP's rings and writes its context line through QP_CTX_DATA,
//   QP_CTX_MASK and QP_CMD (whole line in the init state, then word 0 in ready-to-send), then
//   polls QP_CMD.busy. A shadow of the staging window skips registers that already hold the
//   value to write (the staging window keeps its contents between commands);
// - alloc_buffer(): a data buffer in DRAM with guard bytes on each side (regions are not
//   registered in a key table: keys are not checked yet);
// - post_send() / post_recv(): write a WQE's segments into the SQ / RQ ring (wrapping at the ring
//   end) and advance the producer index; ring_sq() / ring_rq() write the doorbell;
// - run(): polls every CQ's consumer slot for the owner bit of the current pass, hands each CQE
//   to cqe_mbx, frees the ring space the CQE completes and writes CQ_CI_DB.
// Every access that answers an error response, or a poll that never sees its value, is an error.
class omr_fw_agent extends omr_agent;
    // Register offsets (Registers document, "Map")
    localparam bit [31:0] REG_ID = 32'h0000_0000;
    localparam bit [31:0] REG_CONFIG = 32'h0000_0008;
    localparam bit [31:0] REG_CTRL = 32'h0000_0010;
    localparam bit [31:0] REG_STATUS = 32'h0000_0014;
    localparam bit [31:0] REG_SRC_MAC_LO = 32'h0000_0020;
    localparam bit [31:0] REG_SRC_MAC_HI = 32'h0000_0024;
    localparam bit [31:0] REG_SRC_IP = 32'h0000_0028;
    localparam bit [31:0] REG_UDP_PORT = 32'h0000_002C;
    localparam bit [31:0] REG_CTX_BASE_LO = 32'h0000_0030;
    localparam bit [31:0] REG_CTX_BASE_HI = 32'h0000_0034;
    localparam bit [31:0] REG_SCHED_QUANTUM = 32'h0000_0040;
    localparam bit [31:0] REG_SCHED_CTRL = 32'h0000_0050;
    localparam bit [31:0] REG_DESC_REFILL = 32'h0000_0054;
    localparam bit [31:0] REG_RATE_TICK = 32'h0000_0058;
    localparam bit [31:0] REG_ACK_REQ_INTERVAL = 32'h0000_005C;
    localparam bit [31:0] REG_ACK_COALESCE = 32'h0000_0060;
    localparam bit [31:0] REG_QP_CMD = 32'h0000_0100;
    localparam bit [31:0] REG_QP_CTX_MASK = 32'h0000_0104;
    localparam bit [31:0] REG_QP_CTX_DATA = 32'h0000_0180;
    localparam bit [31:0] REG_CQ_BASE_LO = 32'h0000_0200;
    localparam bit [31:0] REG_CQ_BASE_HI = 32'h0000_0204;
    localparam bit [31:0] REG_CQ_LOG_SIZE = 32'h0000_0208;
    localparam bit [31:0] REG_CQ_VECTOR = 32'h0000_020C;
    localparam bit [31:0] REG_CQ_CMD = 32'h0000_0210;
    localparam bit [31:0] REG_CQ_CI_DB = 32'h0000_0214;
    localparam bit [31:0] REG_CQ_PI = 32'h0000_0218;
    localparam bit [31:0] REG_CQ_STATE = 32'h0000_021C;
    localparam bit [31:0] REG_CQ_ERR = 32'h0000_0220;
    localparam bit [31:0] REG_IRQ_STATUS = 32'h0000_0300;
    localparam bit [31:0] REG_IRQ_ENABLE = 32'h0000_0304;
    localparam bit [31:0] REG_IRQ_MOD = 32'h0000_0320;
    localparam bit [31:0] REG_AEQ_DATA = 32'h0000_0400;
    localparam bit [31:0] REG_AEQ_STATUS = 32'h0000_0404;
    localparam bit [31:0] REG_RX_DROP_LAST = 32'h0000_0410;
    localparam bit [31:0] REG_RX_DROP_TOTAL = 32'h0000_0414;
    localparam bit [31:0] REG_CNT_SEL = 32'h0000_0800;
    localparam bit [31:0] REG_CNT_CTRL = 32'h0000_0900;
    localparam bit [31:0] REG_CNT_SHADOW = 32'h0000_0A00;
    localparam bit [31:0] DB_BASE = 32'h0400_0000;
    localparam bit [31:0] DB_STRIDE = 32'h0000_1000;
    localparam bit [31:0] DB_SQ = 32'h0;
    localparam bit [31:0] DB_RQ = 32'h8;
    localparam bit [31:0] CMD_BUSY = 32'h8000_0000;

    string inst;
    omr_axil_driver axil;
    omr_mem_access mem;
    int unsigned config_sel;  // 0 enclosure-100g, 1 boot-25g
    int unsigned num_qp;
    int unsigned num_cq;
    int unsigned max_mtu;
    // Addresses and knobs written by init(); a knob of -1 leaves the register at its reset value
    bit [47:0] src_mac;
    bit [31:0] src_ip;
    bit [15:0] udp_port;
    longint unsigned ctx_base;
    int ack_coalesce_count;
    int ack_coalesce_timer;
    int ack_req_interval;
    int desc_refill;
    int rate_tick;
    int sched_quantum[4];
    // DRAM layout
    omr_fw_alloc ring_alloc;
    omr_fw_alloc data_alloc;
    // State
    omr_fw_cq cqs[int unsigned];
    omr_fw_qp qps[int unsigned];
    mailbox #(omr_cqe) cqe_mbx;
    int unsigned poll_interval;
    bit polling;
    int unsigned n_cqes;
    int unsigned n_doorbells;
    int unsigned ring_wait_limit;  // poll intervals a post may wait for ring space
    protected bit [31:0] stg[32];
    protected bit stg_known[32];
    protected bit [15:0] stg_mask;
    protected semaphore cmd_lock;

    function new(string inst, omr_axil_driver axil, omr_mem_access mem, int unsigned config_sel);
        super.new({"fw_", inst});
        this.inst          = inst;
        this.axil          = axil;
        this.mem           = mem;
        this.config_sel    = config_sel;
        num_qp             = (config_sel == `OMR_CFG_BOOT_25G) ? 64 : 16384;
        num_cq             = (config_sel == `OMR_CFG_BOOT_25G) ? 16 : 1024;
        max_mtu            = (config_sel == `OMR_CFG_BOOT_25G) ? 1024 : 4096;
        src_mac            = '0;
        src_ip             = '0;
        udp_port           = `OMR_UDP_DPORT_RESET;
        ctx_base           = 64'h0000_1000_0000;
        ack_coalesce_count = -1;
        ack_coalesce_timer = -1;
        ack_req_interval   = -1;
        desc_refill        = -1;
        rate_tick          = -1;
        foreach (sched_quantum[i]) sched_quantum[i] = -1;
        ring_alloc      = new({name, ".rings"}, 64'h0000_2000_0000, 64'h0000_1000_0000);
        data_alloc      = new({name, ".data"}, 64'h0001_0000_0000, 64'h0001_0000_0000);
        cqe_mbx         = new();
        poll_interval   = 16;
        polling         = 1'b1;
        n_cqes          = 0;
        n_doorbells     = 0;
        ring_wait_limit = 100000;
        cmd_lock        = new(1);
        forget_staging();
    endfunction

    // After a reset of the core domain the staging window and the mask are at reset values.
    function void forget_staging();
        foreach (stg[i]) begin
            stg[i]       = '0;
            stg_known[i] = 1'b1;
        end
        stg_mask = 16'hFFFF;
    endfunction

    // Forget every CQ and QP (the core domain was reset; the rings stay allocated).
    function void forget_all();
        cqs.delete();
        qps.delete();
        forget_staging();
    endfunction

    task wait_cycles(int unsigned n);
        repeat (n) @(posedge axil.vif.clk);
    endtask

    task wr(bit [31:0] addr, bit [31:0] data);
        axil.write32(addr, data);
    endtask

    task rd(bit [31:0] addr, output bit [31:0] data);
        axil.read32(addr, data);
    endtask

    // Read until the bits under mask equal value; an error when never seen.
    task poll(bit [31:0] addr, bit [31:0] mask, bit [31:0] value, int unsigned max_polls,
              int unsigned gap, string what);
        bit        seen;
        bit [31:0] d;
        axil.poll32(addr, mask, value, max_polls, gap, seen, d);
        if (!seen) begin
            omr_log::error(
                "FW_POLL", $sformatf(
                "%s: %s: register 0x%08h = 0x%08h after %0d polls", name, what, addr, d, max_polls
                ));
        end
    endtask

    // ----- Initialization -----
    task init();
        bit [31:0] d;
        bit [31:0] exp_cfg;
        poll(REG_STATUS, 32'h1, 32'h1, 4000, 32, "STATUS.init_done");
        rd(REG_ID, d);
        if (d != 32'h4F4D5243)
            omr_log::error("FW_ID", $sformatf("%s: ID reads 0x%08h, expected 0x4F4D5243", name, d));
        rd(REG_CONFIG, d);
        exp_cfg = (config_sel == `OMR_CFG_BOOT_25G) ? {15'd0, 1'b1, 3'd0, 5'd4, 3'd0, 5'd6} :
                                                      {15'd0, 1'b0, 3'd0, 5'd10, 3'd0, 5'd14};
        if ((d & 32'h0001_1F1F) != exp_cfg)
            omr_log::error("FW_CONFIG", $sformatf(
                           "%s: CONFIG reads 0x%08h, expected 0x%08h", name, d, exp_cfg));
        wr(REG_SRC_MAC_LO, src_mac[31:0]);
        wr(REG_SRC_MAC_HI, {16'd0, src_mac[47:32]});
        wr(REG_SRC_IP, src_ip);
        wr(REG_UDP_PORT, {16'd0, udp_port});
        wr(REG_CTX_BASE_LO, ctx_base[31:0]);
        wr(REG_CTX_BASE_HI, {16'd0, ctx_base[47:32]});
        if (ack_coalesce_count >= 0 || ack_coalesce_timer >= 0) begin
            bit [31:0] v;
            v = {16'h0200, 16'h0010};
            if (ack_coalesce_count >= 0) v[7:0] = 8'(ack_coalesce_count);
            if (ack_coalesce_timer >= 0) v[31:16] = 16'(ack_coalesce_timer);
            wr(REG_ACK_COALESCE, v);
        end
        if (ack_req_interval >= 0) wr(REG_ACK_REQ_INTERVAL, 32'(ack_req_interval));
        if (desc_refill >= 0) wr(REG_DESC_REFILL, 32'(desc_refill));
        if (rate_tick >= 0) wr(REG_RATE_TICK, 32'(rate_tick));
        foreach (sched_quantum[i]) begin
            if (sched_quantum[i] >= 0) wr(REG_SCHED_QUANTUM + 4 * i, 32'(sched_quantum[i]));
        end
        forget_staging();
        wr(REG_CTRL, 32'h1);
        omr_log::info("FW", $sformatf("%s: initialized", name));
    endtask

    // ----- CQs -----
    task create_cq(int unsigned cqn, int unsigned log_size, output omr_fw_cq cq,
                   input int unsigned vector = 0, input bit irq_en = 1'b0);
        cq = new(inst, cqn);
        cq.log_size = log_size;
        cq.vector = vector;
        cq.irq_en = irq_en;
        cq.base = ring_alloc.alloc(32 * (longint'(1) << log_size), 4096,
                                   32 * longint'(rng.range(0, 7)), 0);
        for (longint unsigned a = 0; a < 32 * (longint'(1) << log_size); a += 32)
            mem.write_le(cq.base + a, '0, 32);
        cmd_lock.get();
        wr(REG_CQ_BASE_LO, cq.base[31:0]);
        wr(REG_CQ_BASE_HI, {16'd0, cq.base[47:32]});
        wr(REG_CQ_LOG_SIZE, 32'(log_size));
        wr(REG_CQ_VECTOR, {23'd0, irq_en, 5'd0, 3'(vector)});
        wr(REG_CQ_CMD, {14'd0, 2'd0, 16'(cqn)});
        poll(REG_CQ_CMD, CMD_BUSY, 32'h0, 1000, 2, "CQ_CMD.busy");
        cmd_lock.put();
        cq.enabled = 1'b1;
        cqs[cqn]   = cq;
    endtask

    // CQ_CMD read: producer/consumer index and state of a CQ
    task read_cq(int unsigned cqn, output bit [31:0] pi_ci, output bit [31:0] state);
        cmd_lock.get();
        wr(REG_CQ_CMD, {14'd0, 2'd1, 16'(cqn)});
        poll(REG_CQ_CMD, CMD_BUSY, 32'h0, 1000, 2, "CQ_CMD.busy (read)");
        rd(REG_CQ_PI, pi_ci);
        rd(REG_CQ_STATE, state);
        cmd_lock.put();
    endtask

    // ----- QPs -----
    // Write the words of line selected by mask through the staging window, then QP_CMD write.
    protected task stage_and_write(int unsigned qpn, bit [`OMR_CTX_W-1:0] line, bit [15:0] mask);
        for (int w = 0; w < 16; w++) begin
            if (!mask[w]) continue;
            for (int h = 0; h < 2; h++) begin
                int k;
                k = 2 * w + h;
                if (!stg_known[k] || stg[k] != line[32*k+:32]) begin
                    wr(REG_QP_CTX_DATA + 32'(4 * k), line[32*k+:32]);
                    stg[k]       = line[32*k+:32];
                    stg_known[k] = 1'b1;
                end
            end
        end
        if (stg_mask != mask) begin
            wr(REG_QP_CTX_MASK, {16'd0, mask});
            stg_mask = mask;
        end
        wr(REG_QP_CMD, {15'd0, 1'b0, 16'(qpn)});
    endtask

    // Allocate the QP's rings (unless alloc_rings is 0: sq_base and rq_base already set) and
    // create it: whole line in the init state (or line_state), then word 0 in ready-to-send.
    task create_qp(omr_fw_qp qp, bit alloc_rings = 1'b1, bit to_rts = 1'b1,
                   bit [2:0] line_state = `OMR_QPS_INIT);
        if (alloc_rings) begin
            qp.sq_base = ring_alloc.alloc(64 * qp.sq_size(), 4096, 64 * longint'(rng.range(0, 63)));
            qp.rq_base = ring_alloc.alloc(64 * qp.rq_size(), 4096, 64 * longint'(rng.range(0, 63)));
        end
        qp.sq_pi      = '0;
        qp.sq_free    = '0;
        qp.sq_sig_end = '0;
        qp.rq_pi      = '0;
        qp.rq_free    = '0;
        qp.sq_nseg.delete();
        qp.rq_nseg.delete();
        cmd_lock.get();
        stage_and_write(qp.qpn, qp.ctx_line(line_state), 16'hFFFF);
        if (to_rts) stage_and_write(qp.qpn, qp.ctx_line(`OMR_QPS_RTS), 16'h0001);
        poll(REG_QP_CMD, CMD_BUSY, 32'h0, 1000, 2, "QP_CMD.busy");
        cmd_lock.put();
        qp.state    = to_rts ? `OMR_QPS_RTS : line_state;
        qps[qp.qpn] = qp;
    endtask

    // Write word 0 with a new state (for example ready-to-send after create_qp(.., to_rts 0)).
    task set_qp_state(omr_fw_qp qp, bit [2:0] st);
        cmd_lock.get();
        stage_and_write(qp.qpn, qp.ctx_line(st), 16'h0001);
        poll(REG_QP_CMD, CMD_BUSY, 32'h0, 1000, 2, "QP_CMD.busy");
        cmd_lock.put();
        qp.state = st;
    endtask

    // QP_CMD read: the current context line (the debug window)
    task read_ctx(int unsigned qpn, output bit [`OMR_CTX_W-1:0] line);
        bit [31:0] d;
        cmd_lock.get();
        wr(REG_QP_CMD, {15'd0, 1'b1, 16'(qpn)});
        poll(REG_QP_CMD, CMD_BUSY, 32'h0, 1000, 2, "QP_CMD.busy (read)");
        for (int k = 0; k < 32; k++) begin
            rd(REG_QP_CTX_DATA + 32'(4 * k), d);
            line[32*k+:32] = d;
            stg[k]         = d;
            stg_known[k]   = 1'b1;
        end
        cmd_lock.put();
    endtask

    // ----- Buffers -----
    // A data buffer of len bytes at an address offset (0..63) past a 64-byte boundary, with at
    // least guard never-used bytes before and after it.
    function longint unsigned alloc_buffer(longint unsigned len, int unsigned offset,
                                           int unsigned guard = 64);
        return data_alloc.alloc(len, 64, 64'(offset), 64'(guard));
    endfunction

    // Fill a buffer with bytes from the agent's generator; returns nothing (read back through
    // the backdoor when needed).
    function void fill_random(longint unsigned addr, longint unsigned len);
        for (longint unsigned i = 0; i < len; i++) mem.write_byte(addr + i, rng.next8());
    endfunction

    // ----- Work requests -----
    protected task wait_ring(omr_fw_qp qp, bit is_recv, int unsigned n);
        int unsigned waited;
        waited = 0;
        while ((is_recv ? qp.rq_used() + n > qp.rq_size() : qp.sq_used() + n > qp.sq_size())) begin
            wait_cycles(poll_interval);
            if (++waited == ring_wait_limit) begin
                omr_log::error("FW_RING_FULL", $sformatf(
                               "%s: QP %0d %s ring full for %0d polls",
                               name,
                               qp.qpn,
                               is_recv ? "RQ" : "SQ",
                               waited
                               ));
                break;
            end
        end
    endtask

    // Write a send WQE into the SQ ring (no doorbell). A WQE that would leave more than half of
    // the ring behind the last signaled WQE is made signaled, so completions keep freeing space.
    task post_send(omr_fw_qp qp, omr_fw_wqe w);
        bit          [511:0] segs[$];
        int unsigned         n;
        n = w.nseg();
        if (!w.signaled && int'(16'(qp.sq_pi + 16'(n) - qp.sq_sig_end)) > qp.sq_size() / 2)
            w.signaled = 1'b1;
        wait_ring(qp, 1'b0, n);
        w.idx     = qp.sq_pi;
        w.is_recv = 1'b0;
        w.build_segments(segs);
        foreach (segs[s]) mem.write_le(qp.sq_seg_addr(qp.sq_pi + 16'(s)), segs[s], 64);
        qp.sq_nseg[int'(w.idx)] = n;
        qp.sq_pi += 16'(n);
        if (w.signaled) qp.sq_sig_end = qp.sq_pi;
        qp.n_posted++;
    endtask

    // Write a receive WQE into the RQ ring (no doorbell).
    task post_recv(omr_fw_qp qp, omr_fw_wqe w);
        bit          [511:0] segs[$];
        int unsigned         n;
        n = w.nseg();
        wait_ring(qp, 1'b1, n);
        w.idx     = qp.rq_pi;
        w.is_recv = 1'b1;
        w.build_segments(segs);
        foreach (segs[s]) mem.write_le(qp.rq_seg_addr(qp.rq_pi + 16'(s)), segs[s], 64);
        qp.rq_nseg[int'(w.idx)] = n;
        qp.rq_pi += 16'(n);
        qp.n_recv_posted++;
    endtask

    function bit [31:0] db_addr(int unsigned qpn, bit [31:0] off);
        return DB_BASE + DB_STRIDE * qpn + off;
    endfunction

    task ring_sq(omr_fw_qp qp);
        wr(db_addr(qp.qpn, DB_SQ), {16'd0, qp.sq_pi});
        n_doorbells++;
    endtask

    task ring_rq(omr_fw_qp qp);
        wr(db_addr(qp.qpn, DB_RQ), {16'd0, qp.rq_pi});
    endtask

    // ----- Counters -----
    task cnt_select(int unsigned n, int unsigned evt);
        wr(REG_CNT_SEL + 32'(4 * n), 32'(evt));
    endtask

    task cnt_snapshot();
        wr(REG_CNT_CTRL, 32'h1);
    endtask

    task cnt_read(int unsigned n, output longint unsigned v);
        bit [31:0] lo;
        bit [31:0] hi;
        rd(REG_CNT_SHADOW + 32'(8 * n), lo);
        rd(REG_CNT_SHADOW + 32'(8 * n + 4), hi);
        v = {16'd0, hi[15:0], lo};
    endtask

    // ----- CQ polling -----
    task poll_cq(omr_fw_cq cq);
        int unsigned n;
        n = 0;
        forever begin
            longint unsigned         addr;
            byte unsigned            b;
            bit              [511:0] v;
            omr_cqe                  c;
            addr = cq.slot_addr(cq.ci);
            b    = mem.read_byte(addr + 31);
            if (b[0] != cq.phase) break;
            v = mem.read_le(addr, 32);
            c = new();
            c.unpack(v[255:0]);
            c.inst  = inst;
            c.cqn   = cq.cqn;
            c.slot  = int'(cq.ci) & (cq.size() - 1);
            c.cycle = longint'($time);
            if (!c.reserved_zero())
                omr_log::error(
                    "CQE_RESERVED", $sformatf(
                    "%s: reserved CQE bits set: %s raw=%h", name, c.convert2string(), c.raw));
            if (qps.exists(int'(c.qpn))) begin
                omr_fw_qp q;
                q = qps[int'(c.qpn)];
                if (c.is_recv()) begin
                    if (q.rq_nseg.exists(int'(c.wqe_idx)))
                        q.rq_free = c.wqe_idx + 16'(q.rq_nseg[int'(c.wqe_idx)]);
                end else if (q.sq_nseg.exists(int'(c.wqe_idx))) begin
                    q.sq_free = c.wqe_idx + 16'(q.sq_nseg[int'(c.wqe_idx)]);
                end
            end
            void'(cqe_mbx.try_put(c));
            cq.n_polled++;
            n_cqes++;
            cq.ci++;
            if ((int'(cq.ci) & (cq.size() - 1)) == 0) cq.phase = !cq.phase;
            n++;
        end
        if (n != 0) begin
            wr(REG_CQ_CI_DB, {16'(cq.cqn), cq.ci});
            cq.ci_reported = cq.ci;
        end
    endtask

    virtual task run();
        forever begin
            int unsigned keys[$];
            wait_cycles(poll_interval);
            if (!polling || axil.vif.rst) continue;
            foreach (cqs[k]) keys.push_back(k);
            foreach (keys[i]) begin
                if (cqs.exists(keys[i]) && cqs[keys[i]].enabled) poll_cq(cqs[keys[i]]);
            end
        end
    endtask

    virtual function void report();
        omr_log::info("FW", $sformatf(
                      "%s: %0d QPs, %0d CQs, %0d doorbells, %0d CQEs polled",
                      name,
                      qps.size(),
                      cqs.size(),
                      n_doorbells,
                      n_cqes
                      ));
        super.report();
    endfunction
endclass
