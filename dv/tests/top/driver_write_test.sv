// driver_write: the shipped firmware driver (sw/omr_driver.c) in the loop. Every firmware step of
// this test goes through the driver's functions, run through DPI-C by omr_drv_bridge.cc: omr_init
// on both instances, omr_cq_create, omr_qp_create for +pairs connected QP pairs, omr_post_recv
// and omr_ring_rq for the receive WQEs that Writes with immediate consume, omr_post_send and
// omr_ring_sq for +msgs random Writes and Writes with immediate in both directions, and
// omr_cq_poll for every CQE. The driver's register accesses are served as AXI4-Lite transactions
// of the instance's AXI4-Lite driver, its DRAM accesses through the memory backdoor.
// Checks, besides the end-to-end scoreboard on the reference model (frames, ACKs, destination and
// guard bytes, every CQE as the driver polled it): each driver call returns OMR_OK; the driver
// reads the configuration's QP count; the context line of each QP read back through the debug
// window equals the line the specification's layout gives for its attributes (the firmware
// agent's ctx_line(), written independently of the driver); the driver's SQ and RQ producer
// indices follow the specification's segment counts.
// Plusargs: +pairs=N (3), +msgs=N (12), +max_len=N (6,000), +seed=N.
import "DPI-C" function int omr_drv_wait(
    output int     kind,
    output int     inst,
    output longint addr,
    output longint data,
    output int     len
);
import "DPI-C" function void omr_drv_reply(input longint value);
import "DPI-C" function int omr_drv_init(
    input int     inst,
    input longint src_mac,
    input int     src_ip,
    input int     udp_port,
    input longint ctx_base,
    input int     poll_limit
);
import "DPI-C" function int omr_drv_num_qp(input int inst);
import "DPI-C" function int omr_drv_cq_create(
    input int     inst,
    input int     cqn,
    input longint base,
    input int     log_size,
    input int     vector,
    input int     irq_en
);
import "DPI-C" function int omr_drv_qp_create(
    input int     inst,
    input int     qpn,
    input int     svc_class,
    input int     retx_mode,
    input int     mtu_code,
    input int     burst,
    input int     retry_limit,
    input int     rnr_limit,
    input int     timeout,
    input int     min_rnr,
    input longint dmac,
    input int     sport,
    input int     dip,
    input int     rqpn,
    input longint sq_base,
    input int     sq_log,
    input longint rq_base,
    input int     rq_log,
    input int     send_cq,
    input int     recv_cq,
    input int     start_psn,
    input int     peer_psn
);
import "DPI-C" function void omr_drv_sge(
    input int     inst,
    input longint addr,
    input int     len,
    input int     lkey
);
import "DPI-C" function int omr_drv_post_send(
    input int     inst,
    input int     qpn,
    input int     opcode,
    input int     signaled,
    input int     solicited,
    input longint wr_id,
    input longint raddr,
    input int     rkey,
    input int     imm
);
import "DPI-C" function int omr_drv_post_recv(
    input int     inst,
    input int     qpn,
    input longint wr_id
);
import "DPI-C" function int omr_drv_ring_sq(
    input int inst,
    input int qpn
);
import "DPI-C" function int omr_drv_ring_rq(
    input int inst,
    input int qpn
);
import "DPI-C" function int omr_drv_sq_pi(
    input int inst,
    input int qpn
);
import "DPI-C" function int omr_drv_rq_pi(
    input int inst,
    input int qpn
);
import "DPI-C" function int omr_drv_cq_poll(
    input int inst,
    input int cqn
);
import "DPI-C" function void omr_drv_cqe(
    input  int     inst,
    output longint wr_id,
    output int     byte_len,
    output int     imm,
    output int     qpn,
    output int     opcode,
    output int     status,
    output int     flags,
    output int     wqe_idx
);

class driver_write_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int DRV_OK = 0;
    localparam int DRV_EMPTY = 1;
    localparam int CQ_LOG = 7;
    int unsigned cqn_of[string];
    bit stop_polling;
    bit polling_done;
    semaphore drv_lock;  // one driver call at a time (the bridge runs one)
    int unsigned n_polled;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("driver_write", vifs, 3000000);
        drv_lock = new(1);
    endfunction

    static function int inst_id(string inst);
        return (inst == "A") ? 0 : 1;
    endfunction

    // Serve the driver call just started (its register and memory accesses) until it returns;
    // an error unless it returned expect_rc (or, when also_empty, OMR_EMPTY). The caller holds
    // drv_lock from before the call's start to the end of serve().
    task serve(string what, int started, output int rc, input int expect_rc = DRV_OK,
               input bit also_empty = 1'b0);
        rc = -1;
        if (started != 0) begin
            omr_log::error("DRV_CALL", $sformatf(
                           "%s: the bridge refused the call (%0d)", what, started));
            return;
        end
        forever begin
            int          kind;
            int          inst;
            longint      addr;
            longint      data;
            int          len;
            omr_fw_agent f;
            rc = omr_drv_wait(kind, inst, addr, data, len);
            if (kind == 0) break;
            f = (inst == 0) ? e.fw_a : e.fw_b;
            case (kind)
                1: begin
                    bit [31:0] d;
                    f.rd(addr[31:0], d);
                    omr_drv_reply(longint'(d));
                end
                2: begin
                    f.wr(addr[31:0], data[31:0]);
                    omr_drv_reply(0);
                end
                3: begin
                    bit [511:0] v;
                    v = f.mem.read_le(addr, len);
                    omr_drv_reply(v[63:0]);
                end
                4: begin
                    f.mem.write_le(addr, {448'd0, data}, len);
                    omr_drv_reply(0);
                end
                default: begin
                    omr_log::error("DRV_CALL", $sformatf("%s: unknown request kind %0d", what, kind
                                   ));
                    omr_drv_reply(0);
                end
            endcase
        end
        if (rc != expect_rc && !(also_empty && rc == DRV_EMPTY))
            omr_log::error("DRV_RC", $sformatf("%s returned %0d, expected %0d", what, rc, expect_rc
                           ));
    endtask

    // omr_init on one instance, then what the environment's bring-up does besides the
    // firmware agent's init: the context region for the scoreboard and the counters.
    task drv_init(string inst);
        omr_fw_agent f;
        int          rc;
        f = e.fw(inst);
        serve({"omr_init ", inst}, omr_drv_init(
              inst_id(
                  inst
              ),
              longint'(f.src_mac),
              int'(f.src_ip),
              int'(f.udp_port),
              longint'(f.ctx_base),
              4000
              ), rc);
        if (omr_drv_num_qp(inst_id(inst)) != int'(e.num_qp))
            omr_log::error("DRV_CONFIG", $sformatf(
                           "%s: driver reads %0d QPs, expected %0d",
                           inst,
                           omr_drv_num_qp(
                               inst_id(inst)
                           ),
                           e.num_qp
                           ));
        e.sb.add_region(inst, f.ctx_base, 128 * longint'(e.num_qp), "ctx");
        foreach (e.cnt_evt[n]) f.cnt_select(n, e.cnt_evt[n]);
        f.cnt_snapshot();
    endtask

    task drv_cq(string inst, int unsigned cqn);
        omr_fw_agent     f;
        longint unsigned base;
        int              rc;
        f    = e.fw(inst);
        base = f.ring_alloc.alloc(32 * (longint'(1) << CQ_LOG), 4096, 0, 0);
        for (longint unsigned a = 0; a < 32 * (longint'(1) << CQ_LOG); a += 32)
            f.mem.write_le(base + a, '0, 32);
        serve($sformatf("omr_cq_create %s CQ %0d", inst, cqn), omr_drv_cq_create(
              inst_id(inst), int'(cqn), longint'(base), CQ_LOG, 0, 0), rc);
        e.sb.add_region(inst, base, 32 * (longint'(1) << CQ_LOG), "cq");
        cqn_of[inst] = cqn;
    endtask

    task drv_qp(omr_fw_qp q);
        omr_fw_agent                  f;
        int                           rc;
        bit          [`OMR_CTX_W-1:0] got;
        bit          [`OMR_CTX_W-1:0] exp;
        f         = e.fw(q.inst);
        q.sq_base = f.ring_alloc.alloc(64 * q.sq_size(), 4096, 0);
        q.rq_base = f.ring_alloc.alloc(64 * q.rq_size(), 4096, 0);
        serve($sformatf("omr_qp_create %s QP %0d", q.inst, q.qpn), omr_drv_qp_create(
              inst_id(
                  q.inst
              ),
              int'(q.qpn),
              int'(q.cls),
              int'(q.retx_mode),
              int'(q.mtu_code),
              int'(q.burst),
              int'(q.retry_limit),
              int'(q.rnr_limit),
              int'(q.timeout),
              int'(q.min_rnr),
              longint'(q.dmac),
              int'(q.sport),
              int'(q.dip),
              int'(q.rqpn),
              longint'(q.sq_base),
              int'(q.sq_log),
              longint'(q.rq_base),
              int'(q.rq_log),
              int'(q.scq),
              int'(q.rcq),
              int'(q.init_psn),
              int'(q.init_epsn)
              ), rc);
        q.sq_pi      = '0;
        q.sq_free    = '0;
        q.sq_sig_end = '0;
        q.rq_pi      = '0;
        q.rq_free    = '0;
        q.state      = `OMR_QPS_RTS;
        f.forget_staging();
        f.read_ctx(q.qpn, got);
        exp = q.ctx_line(`OMR_QPS_RTS);
        for (int w = 0; w < 16; w++)
            if (got[64*w+:64] != exp[64*w+:64])
                omr_log::error("DRV_CTX", $sformatf(
                               "%s QP %0d context word %0d: 0x%016h, the layout gives 0x%016h",
                               q.inst,
                               q.qpn,
                               w,
                               got[64*w+:64],
                               exp[64*w+:64]
                               ));
    endtask

    // A connected pair created on both instances through the driver
    task drv_pair(int unsigned qpn_a, int unsigned qpn_b, int unsigned mtu_code,
                  output omr_fw_qp qa);
        qa                = e.new_pair(qpn_a, qpn_b, mtu_code, 1'b0);
        qa.scq            = cqn_of["A"];
        qa.rcq            = cqn_of["A"];
        qa.peer.scq       = cqn_of["B"];
        qa.peer.rcq       = cqn_of["B"];
        qa.init_epsn      = qa.peer.init_psn;
        qa.peer.init_epsn = qa.init_psn;
        drv_qp(qa);
        drv_qp(qa.peer);
        e.model.add_qp(qa);
        e.model.add_qp(qa.peer);
        e.sb.add_qp(qa);
        e.sb.add_qp(qa.peer);
    endtask

    // Post one Write (imm: with immediate) on requester q through the driver, with the model's
    // prediction to the scoreboard, then ring the doorbells.
    task drv_write(omr_fw_qp q, int unsigned len, int unsigned nsge, bit imm);
        omr_fw_wqe       w;
        omr_fw_agent     fp;
        omr_ref_msg      m;
        longint unsigned dst;
        int              rc;
        fp      = e.fw(q.peer.inst);
        w       = e.make_write(q, len, nsge, imm);
        dst     = fp.alloc_buffer(w.length, rng.range(0, 63), 64);
        w.raddr = dst;
        if (imm) begin
            omr_fw_wqe rw;
            rw = new();
            rw.add_sge(fp.alloc_buffer(64, 0, 0), 64, 32'h200);
            rw.wr_id   = rng.next64();
            rw.idx     = q.peer.rq_pi;
            rw.is_recv = 1'b1;
            drv_lock.get();
            foreach (rw.sge_addr[i])
            omr_drv_sge(inst_id(q.peer.inst), longint'(rw.sge_addr[i]), int'(rw.sge_len[i]),
                        int'(rw.sge_key[i]));
            serve("omr_post_recv", omr_drv_post_recv(
                  inst_id(q.peer.inst), int'(q.peer.qpn), longint'(rw.wr_id)), rc);
            drv_lock.put();
            q.peer.rq_nseg[int'(rw.idx)] = rw.nseg();
            q.peer.rq_pi += 16'(rw.nseg());
            q.peer.n_recv_posted++;
            if (omr_drv_rq_pi(inst_id(q.peer.inst), int'(q.peer.qpn)) != int'(q.peer.rq_pi))
                omr_log::error("DRV_RQ_PI", $sformatf(
                               "%s QP %0d: driver RQ PI %0d, expected %0d",
                               q.peer.inst,
                               q.peer.qpn,
                               omr_drv_rq_pi(
                                   inst_id(q.peer.inst), int'(q.peer.qpn)
                               ),
                               q.peer.rq_pi
                               ));
            e.model.add_recv(q.peer, rw);
            drv_lock.get();
            serve("omr_ring_rq", omr_drv_ring_rq(inst_id(q.peer.inst), int'(q.peer.qpn)), rc);
            drv_lock.put();
        end
        w.idx     = q.sq_pi;
        w.is_recv = 1'b0;
        drv_lock.get();
        foreach (w.sge_addr[i])
            omr_drv_sge(inst_id(q.inst), longint'(w.sge_addr[i]), int'(w.sge_len[i]),
                        int'(w.sge_key[i]));
        serve("omr_post_send", omr_drv_post_send(
              inst_id(
                  q.inst
              ),
              int'(q.qpn),
              int'(w.opcode),
              int'(w.signaled),
              int'(w.solicited),
              longint'(w.wr_id),
              longint'(w.raddr),
              int'(w.rkey),
              int'(w.imm)
              ), rc);
        drv_lock.put();
        q.sq_nseg[int'(w.idx)] = w.nseg();
        q.sq_pi += 16'(w.nseg());
        q.n_posted++;
        if (omr_drv_sq_pi(inst_id(q.inst), int'(q.qpn)) != int'(q.sq_pi))
            omr_log::error("DRV_SQ_PI", $sformatf(
                           "%s QP %0d: driver SQ PI %0d, expected %0d",
                           q.inst,
                           q.qpn,
                           omr_drv_sq_pi(
                               inst_id(q.inst), int'(q.qpn)
                           ),
                           q.sq_pi
                           ));
        m = e.model.predict_write(q, w, e.acc(q.inst), dst, 64);
        e.cov.sample_msg(m, q.mtu_code, q.retx_mode);
        e.sb.add_msg(m);
        drv_lock.get();
        serve("omr_ring_sq", omr_drv_ring_sq(inst_id(q.inst), int'(q.qpn)), rc);
        drv_lock.put();
    endtask

    // Poll both CQs through the driver until stopped; each CQE goes to the scoreboard as the
    // firmware agent's polling would hand it over.
    task poll_loop();
        string insts[2] = '{"A", "B"};
        while (!stop_polling) begin
            foreach (insts[k]) begin
                int rc;
                do begin
                    drv_lock.get();
                    serve($sformatf("omr_cq_poll %s", insts[k]), omr_drv_cq_poll(
                          inst_id(insts[k]), int'(cqn_of[insts[k]])), rc, DRV_OK, 1'b1);
                    if (rc == DRV_OK) hand_over(insts[k]);
                    drv_lock.put();
                end while (rc == DRV_OK);
            end
            e.wait_cycles(64);
        end
        polling_done = 1'b1;
    endtask

    function void hand_over(string inst);
        longint wr_id;
        int     byte_len;
        int     imm;
        int     qpn;
        int     opcode;
        int     status;
        int     flags;
        int     wqe_idx;
        omr_cqe c;
        omr_drv_cqe(inst_id(inst), wr_id, byte_len, imm, qpn, opcode, status, flags, wqe_idx);
        c          = new();
        c.wr_id    = wr_id;
        c.byte_len = byte_len;
        c.imm      = imm;
        c.qpn      = 24'(qpn);
        c.opcode   = 8'(opcode);
        c.status   = 8'(status);
        c.flags    = 8'(flags);
        c.wqe_idx  = 16'(wqe_idx);
        c.inst     = inst;
        c.cqn      = cqn_of[inst];
        c.cycle    = longint'($time);
        void'(e.fw(inst).cqe_mbx.try_put(c));
        n_polled++;
    endfunction

    virtual task body();
        omr_fw_qp    pairs   [$];
        int unsigned n_pairs;
        int unsigned n_msgs;
        int unsigned max_len;
        n_pairs  = plusarg_int("pairs", 3);
        n_msgs   = plusarg_int("msgs", 12);
        max_len  = plusarg_int("max_len", 6000);
        n_polled = 0;
        // Out of reset, dumps open, addresses known to model and scoreboard; no firmware agent
        // init: the driver's omr_init does it
        e.bring_up(1'b0, "none");
        drv_init("A");
        drv_init("B");
        drv_cq("A", 1);
        drv_cq("B", 2);
        for (int unsigned i = 0; i < n_pairs; i++) begin
            omr_fw_qp q;
            drv_pair(2 + 3 * i, 7 + 5 * i, 1 + (i % ((CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5)), q);
            pairs.push_back(q);
        end
        stop_polling = 1'b0;
        polling_done = 1'b0;
        fork
            poll_loop();
        join_none
        for (int unsigned k = 0; k < n_msgs; k++) begin
            omr_fw_qp q;
            q = pairs[rng.range(0, n_pairs-1)];
            if (rng.range(0, 1) == 1) q = q.peer;
            drv_write(q, rng.range(0, max_len), rng.range(1, 16), rng.range(0, 3) == 0);
        end
        e.wait_done();
        stop_polling = 1'b1;
        wait (polling_done);
        omr_log::info("DRV", $sformatf("%0d CQEs polled through the driver", n_polled));
        if (n_polled == 0) omr_log::error("DRV_CQE", "no CQE polled through the driver");
    endtask
endclass
