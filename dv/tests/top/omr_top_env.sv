// omr_top_env: the environment of tb_top: two omr_top instances A and B, each with its own
// AXI4 memory model, AXI4-Lite driver and firmware agent, MAC models joined by the link model,
// the reference model, the end-to-end scoreboard, coverage and a pcap dump of each instance's
// TX frames. Helpers create CQs and connected QP pairs, build Write WQEs with source buffers,
// post them (with the receive WQE a Write with immediate consumes) and wait for the results.
// Addresses: A is 02:4f:4d:52:00:0a / 10.77.0.10, B 02:4f:4d:52:00:0b / 10.77.0.11 unless a
// test sets others before bring_up().
class omr_top_env #(
    int CONFIG = 0
) extends omr_env;
    localparam int DATA_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 128 : 512;
    localparam int WID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5;
    localparam int RID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 6;

    omr_top_vifs #(DATA_W, WID_W, RID_W) vifs;
    omr_axi_mem #(DATA_W, `OMR_ADDR_W, WID_W, RID_W) mem_a;
    omr_axi_mem #(DATA_W, `OMR_ADDR_W, WID_W, RID_W) mem_b;
    omr_mem_access_axi #(DATA_W, WID_W, RID_W) acc_a;
    omr_mem_access_axi #(DATA_W, WID_W, RID_W) acc_b;
    omr_mac_agent #(DATA_W) mac_a;
    omr_mac_agent #(DATA_W) mac_b;
    omr_top_link #(DATA_W) link;
    omr_axil_driver axil_a;
    omr_axil_driver axil_b;
    omr_fw_agent fw_a;
    omr_fw_agent fw_b;
    omr_ref_model model;
    omr_top_cov cov;
    omr_e2e_sb sb;
    omr_pcap_writer pcap_a;
    omr_pcap_writer pcap_b;
    string pcap_prefix;
    int unsigned num_qp;
    int unsigned max_mtu;
    int unsigned max_sge;
    longint unsigned done_timeout;
    int unsigned settle_cycles;
    bit read_counters_at_end;
    // Counters programmed at bring-up (CNT_SEL n = cnt_evt[n]) and read at the end
    string cnt_name[$];
    int unsigned cnt_evt[$];
    longint unsigned cnt_val[string][$];

    function new(string name, omr_top_vifs#(DATA_W, WID_W, RID_W) vifs, string pcap_prefix);
        super.new(name);
        this.vifs            = vifs;
        this.pcap_prefix     = pcap_prefix;
        num_qp               = (CONFIG == `OMR_CFG_BOOT_25G) ? 64 : 16384;
        max_mtu              = (CONFIG == `OMR_CFG_BOOT_25G) ? 1024 : 4096;
        max_sge              = 16;
        done_timeout         = 2000000;
        settle_cycles        = 1200;
        read_counters_at_end = 1'b1;
        mem_a                = new("mem_a", vifs.axi_a);
        mem_b                = new("mem_b", vifs.axi_b);
        mem_a.uninit_pattern = 1'b1;
        mem_b.uninit_pattern = 1'b1;
        acc_a                = new("mem_a", mem_a);
        acc_b                = new("mem_b", mem_b);
        mac_a                = new("mac_a", vifs.tx_a, vifs.rx_a);
        mac_b                = new("mac_b", vifs.tx_b, vifs.rx_b);
        link                 = new("link", mac_a, mac_b);
        axil_a               = new("axil_a", vifs.axil_a);
        axil_b               = new("axil_b", vifs.axil_b);
        fw_a                 = new("A", axil_a, acc_a, CONFIG);
        fw_b                 = new("B", axil_b, acc_b, CONFIG);
        fw_a.src_mac         = 48'h02_4f_4d_52_00_0a;
        fw_a.src_ip          = 32'h0a_4d_00_0a;
        fw_b.src_mac         = 48'h02_4f_4d_52_00_0b;
        fw_b.src_ip          = 32'h0a_4d_00_0b;
        fw_b.ctx_base        = 64'h0000_1800_0000;
        model                = new(max_mtu, num_qp);
        cov                  = new();
        sb                   = new("sb", cov);
        sb.add_inst("A", acc_a, mac_a.tx_frames(), fw_a.cqe_mbx, fw_a.src_mac, fw_a.src_ip,
                    fw_a.udp_port);
        sb.add_inst("B", acc_b, mac_b.tx_frames(), fw_b.cqe_mbx, fw_b.src_mac, fw_b.src_ip,
                    fw_b.udp_port);
        // the responder model follows the frames the link delivers to each instance
        sb.resp_model   = model.resp;
        link.resp_model = model.resp;
        sb.add_delivery("B", link.delivered(OMR_LINK_A2B));
        sb.add_delivery("A", link.delivered(OMR_LINK_B2A));
        mac_a.tx.clk_period_ps = 3200;
        mac_b.tx.clk_period_ps = 3200;
        add_child(mem_a);
        add_child(mem_b);
        add_child(mac_a);
        add_child(mac_b);
        add_child(link);
        add_child(axil_a);
        add_child(axil_b);
        add_child(fw_a);
        add_child(fw_b);
        add_child(sb);
        add_counter("ctx_hit", `OMR_EVT_CTX_LSB + 0);
        add_counter("ctx_miss", `OMR_EVT_CTX_LSB + 1);
        add_counter("ctx_merge", `OMR_EVT_CTX_LSB + 2);
        add_counter("ctx_evict", `OMR_EVT_CTX_LSB + 3);
        add_counter("ctx_writeback", `OMR_EVT_CTX_LSB + 4);
        add_counter("desc_hit", `OMR_EVT_DESC_LSB + 1);
        add_counter("desc_miss", `OMR_EVT_DESC_LSB + 2);
        add_counter("rx_frames", `OMR_EVT_RXP_LSB + 0);
        add_counter("resp_in_order", `OMR_EVT_RESP_LSB + 0);
        add_counter("resp_duplicate", `OMR_EVT_RESP_LSB + 1);
        add_counter("resp_out_of_seq", `OMR_EVT_RESP_LSB + 2);
        add_counter("resp_ack_sent", `OMR_EVT_RESP_LSB + 3);
        add_counter("resp_nak_sent", `OMR_EVT_RESP_LSB + 4);
        add_counter("resp_rnr_sent", `OMR_EVT_RESP_LSB + 5);
        add_counter("resp_qp_state_drop", `OMR_EVT_RESP_LSB + 6);
        add_counter("ack_acks", `OMR_EVT_ACK_LSB + 0);
        add_counter("ack_naks", `OMR_EVT_ACK_LSB + 1);
        add_counter("ack_rnr", `OMR_EVT_ACK_LSB + 2);
        add_counter("cmpl_send_cqe", `OMR_EVT_CMPL_LSB + 0);
        add_counter("cmpl_recv_cqe", `OMR_EVT_CMPL_LSB + 1);
        add_counter("cmpl_cq_full", `OMR_EVT_CMPL_LSB + 2);
        add_counter("cmpl_cq_invalid", `OMR_EVT_CMPL_LSB + 3);
        for (int r = 1; r <= 13; r++)
            add_counter($sformatf("rx_drop_%0d", r), `OMR_EVT_RXP_LSB + r);
        // Transport, "Checks on receive" and "Refused requests": DISABLED and REFUSED drops,
        // the responder's refusals by NAK kind, and its scatter write errors
        add_counter("rx_drop_14", 96);
        add_counter("rx_drop_15", 97);
        add_counter("resp_refuse_inv", 100);
        add_counter("resp_refuse_acc", 101);
        add_counter("resp_wr_err", `OMR_EVT_RESP_LSB + 7);

        // The features of the RTL under test, from the definitions its units add to omr_defs.vh:
        // the receive-WQE path (its slot pool, OMR_RWQE_SLOT_W) and retransmission (the ACK
        // handling's timer checks, OMR_TMR_NOW_W, and the timer wheel's events,
        // OMR_EVT_RETX_LSB): every run then expects what the specification says of them
`ifdef OMR_RWQE_SLOT_W
        enable_recv();
`endif
`ifdef OMR_TMR_NOW_W
`ifdef OMR_EVT_RETX_LSB
        enable_retx();
`endif
`endif
    endfunction

    function void add_counter(string name, int unsigned evt);
        cnt_name.push_back(name);
        cnt_evt.push_back(evt);
    endfunction

    function omr_fw_agent fw(string inst);
        return (inst == "A") ? fw_a : fw_b;
    endfunction

    function omr_mem_access acc(string inst);
        if (inst == "A") return acc_a;
        return acc_b;
    endfunction

    task wait_cycles(int unsigned n);
        repeat (n) @(posedge vifs.core_a.clk);
    endtask

    // Wait for both instances' resets to be released, initialize both firmware agents, program
    // the counters and start the pcap dumps (first call only).
    task bring_up(bit both = 1'b1, string only = "A");
        if (pcap_a == null) begin
            axil_a.init();
            axil_b.init();
            mac_a.init();
            mac_b.init();
            open_dumps();
        end
        do
            @(posedge vifs.core_a.clk);
        while (vifs.core_a.rst || vifs.core_b.rst || vifs.mac_a.rst || vifs.mac_b.rst);
        model.set_inst("A", fw_a.src_mac, fw_a.src_ip, fw_a.udp_port,
                       (fw_a.ack_req_interval > 0) ? fw_a.ack_req_interval : 0);
        model.set_inst("B", fw_b.src_mac, fw_b.src_ip, fw_b.udp_port,
                       (fw_b.ack_req_interval > 0) ? fw_b.ack_req_interval : 0);
        sb.set_addr("A", fw_a.src_mac, fw_a.src_ip, fw_a.udp_port);
        sb.set_addr("B", fw_b.src_mac, fw_b.src_ip, fw_b.udp_port);
        fork
            if (both || only == "A") init_inst("A");
            if (both || only == "B") init_inst("B");
        join
    endtask

    // Start the pcap dumps of both instances' TX frames (once).
    function void open_dumps();
        if (pcap_a != null) return;
        pcap_a        = new({pcap_prefix, "_A.pcap"});
        pcap_b        = new({pcap_prefix, "_B.pcap"});
        mac_a.tx.pcap = pcap_a;
        mac_b.tx.pcap = pcap_b;
    endfunction

    task init_inst(string inst);
        omr_fw_agent f;
        f = fw(inst);
        f.init();
        sb.add_region(inst, f.ctx_base, 128 * longint'(num_qp), "ctx");
        foreach (cnt_evt[n]) f.cnt_select(n, cnt_evt[n]);
        f.cnt_snapshot();
    endtask

    // Snapshot and read the programmed counters of one instance into cnt_val[inst].
    task read_counters(string inst);
        omr_fw_agent f;
        f = fw(inst);
        f.cnt_snapshot();
        cnt_val[inst].delete();
        foreach (cnt_evt[n]) begin
            longint unsigned v;
            f.cnt_read(n, v);
            cnt_val[inst].push_back(v);
        end
    endtask

    function longint unsigned counter(string inst, string cname);
        foreach (cnt_name[n])
        if (cnt_name[n] == cname && cnt_val[inst].size() > n) return cnt_val[inst][n];
        return 0;
    endfunction

    task create_cq(string inst, int unsigned cqn, int unsigned log_size, output omr_fw_cq cq);
        fw(inst).create_cq(cqn, log_size, cq);
        sb.add_region(inst, cq.base, 32 * longint'(cq.size()), "cq");
    endtask

    // A connected pair (not yet created): QP qpn_a on A and qpn_b on B, same MTU and mode,
    // random initial PSNs, CQ 0 for everything; the caller may change any field before
    // create_pair().
    function omr_fw_qp new_pair(int unsigned qpn_a, int unsigned qpn_b, int unsigned mtu_code = 3,
                                bit sr = 1'b0);
        omr_fw_qp qa;
        omr_fw_qp qb;
        qa           = new("A", qpn_a);
        qb           = new("B", qpn_b);
        qa.peer      = qb;
        qb.peer      = qa;
        qa.mtu_code  = 3'(mtu_code);
        qb.mtu_code  = 3'(mtu_code);
        qa.retx_mode = sr;
        qb.retx_mode = sr;
        qa.dmac      = fw_b.src_mac;
        qa.dip       = fw_b.src_ip;
        qa.rqpn      = 24'(qpn_b);
        qb.dmac      = fw_a.src_mac;
        qb.dip       = fw_a.src_ip;
        qb.rqpn      = 24'(qpn_a);
        qa.init_psn  = 24'(rng.next32());
        qb.init_psn  = 24'(rng.next32());
        return qa;
    endfunction

    // Create both QPs of a pair (peer PSNs agreed) and register them with model and scoreboard.
    task create_pair(omr_fw_qp qa);
        omr_fw_qp qb;
        qb           = qa.peer;
        qa.init_epsn = qb.init_psn;
        qb.init_epsn = qa.init_psn;
        fork
            fw(qa.inst).create_qp(qa);
            fw(qb.inst).create_qp(qb);
        join
        model.add_qp(qa);
        model.add_qp(qb);
        sb.add_qp(qa);
        sb.add_qp(qb);
    endtask

    // A Write (or Write with immediate) WQE of len bytes in nsge SGEs on requester QP q: each
    // SGE is its own source buffer at a random offset, filled with random bytes; the lengths
    // are random cuts of len (zero-length SGEs allowed when zero_sge_ok). nsge 0 is kept only
    // for a zero-length message (a WQE without SGEs).
    function omr_fw_wqe make_write(omr_fw_qp q, int unsigned len, int unsigned nsge, bit imm,
                                   bit zero_sge_ok = 1'b1);
        omr_fw_wqe   w;
        int unsigned cuts[$];
        omr_fw_agent f;
        f = fw(q.inst);
        w = new();
        if (nsge == 0 && len != 0) nsge = 1;
        cuts.push_back(0);
        for (int unsigned i = 1; i < nsge; i++) begin
            int unsigned c;
            c = rng.range(0, len);
            if (!zero_sge_ok && len >= nsge) c = rng.range(1, len - 1);
            cuts.push_back(c);
        end
        cuts.push_back(len);
        cuts.sort();
        if (!zero_sge_ok && len >= nsge) begin
            // make every SGE at least one byte
            for (int unsigned i = 1; i < cuts.size(); i++)
            if (cuts[i] <= cuts[i-1]) cuts[i] = cuts[i-1] + 1;
            if (cuts[cuts.size()-1] != len) begin
                cuts.delete();
                for (int unsigned i = 0; i < nsge; i++) cuts.push_back(i * (len / nsge));
                cuts.push_back(len);
            end
        end
        for (int unsigned i = 0; i < nsge; i++) begin
            int unsigned     l;
            longint unsigned a;
            l = cuts[i+1] - cuts[i];
            a = f.alloc_buffer(l, rng.range(0, 63), 16);
            f.fill_random(a, l);
            w.add_sge(a, l, 32'h100 + i);
        end
        w.opcode = imm ? `OMR_WQE_OP_WRITE_IMM : `OMR_WQE_OP_WRITE;
        w.length = len;
        w.rkey   = rng.next32();
        w.imm    = imm ? rng.next32() : '0;
        w.wr_id  = rng.next64();
        return w;
    endfunction

    // A Read WQE of len bytes into nsge local SGEs of requester QP q (random cuts of len,
    // zero-length SGEs allowed when zero_sge_ok; each SGE its own buffer at a random offset with
    // 64 guard bytes, left unwritten), from a source buffer in the peer's memory at a random
    // offset, filled with random bytes (never written again).
    function omr_fw_wqe make_read(omr_fw_qp q, int unsigned len, int unsigned nsge,
                                  bit zero_sge_ok = 1'b1);
        omr_fw_wqe   w;
        int unsigned cuts[$];
        omr_fw_agent f;
        omr_fw_agent fp;
        f  = fw(q.inst);
        fp = fw(q.peer.inst);
        w  = new();
        if (nsge == 0) nsge = 1;
        cuts.push_back(0);
        for (int unsigned i = 1; i < nsge; i++) begin
            int unsigned c;
            c = rng.range(0, len);
            if (!zero_sge_ok && len >= nsge) c = rng.range(1, len - 1);
            cuts.push_back(c);
        end
        cuts.push_back(len);
        cuts.sort();
        for (int unsigned i = 0; i < nsge; i++) begin
            int unsigned l;
            l = cuts[i+1] - cuts[i];
            w.add_sge(f.alloc_buffer(l, rng.range(0, 63), 64), l, 32'h300 + i);
        end
        w.opcode = `OMR_WQE_OP_READ;
        w.length = len;
        w.raddr  = fp.alloc_buffer(len, rng.range(0, 63), 16);
        fp.fill_random(w.raddr, len);
        w.rkey      = rng.next32();
        w.imm       = '0;
        w.solicited = 1'b0;
        w.wr_id     = rng.next64();
        return w;
    endfunction

    // Post a Read WQE on requester QP q: the send WQE, the model's prediction (source bytes
    // read from the peer's memory now) to the scoreboard, then the SQ doorbell when ring.
    task post_read(omr_fw_qp q, omr_fw_wqe w, output omr_ref_msg m, input bit ring = 1'b1);
        fw(q.inst).post_send(q, w);
        m = model.predict_read(q, w, acc(q.peer.inst));
        if (err_cause.exists(omr_ref_model::key(q.inst, q.qpn))) expect_error(q, w, m);
        cov.sample_msg(m, q.mtu_code, q.retx_mode);
        sb.add_msg(m);
        if (ring) fw(q.inst).ring_sq(q);
    endtask

    // Post a Write WQE on requester QP q: a destination buffer in the peer's memory (random
    // offset, 64 guard bytes), for a Write with immediate a receive WQE of recv_nsge SGEs on
    // the peer (and its RQ doorbell) unless no_recv, the send WQE, the model's prediction to
    // the scoreboard, then the SQ doorbell when ring. A Send or Send with immediate WQE (same
    // task) has no destination buffer: its receive WQE (unless no_recv) has recv_nsge SGEs
    // whose lengths are random cuts of the message length plus up to recv_slack bytes.
    task post_write(omr_fw_qp q, omr_fw_wqe w, output omr_ref_msg m, input bit ring = 1'b1,
                    input bit no_recv = 1'b0, input int unsigned recv_nsge = 1,
                    input int unsigned recv_slack = 64);
        omr_fw_agent     fr;
        omr_fw_agent     fp;
        longint unsigned dst;
        bit              send_op;
        fr      = fw(q.inst);
        fp      = fw(q.peer.inst);
        send_op = (w.opcode == `OMR_WQE_OP_SEND || w.opcode == `OMR_WQE_OP_SEND_IMM);
        dst     = send_op ? 0 : fp.alloc_buffer(w.length, rng.range(0, 63), 64);
        w.raddr = send_op ? w.raddr : dst;
        if (!no_recv && send_op) begin
            omr_fw_wqe rw;
            post_recv_buf(q.peer, w.length + rng.range(0, recv_slack), recv_nsge, rw);
        end
        if (w.opcode == `OMR_WQE_OP_WRITE_IMM && !no_recv) begin
            omr_fw_wqe rw;
            rw = new();
            for (int unsigned i = 0; i < recv_nsge; i++)
            rw.add_sge(fp.alloc_buffer(64, 0, 0), 64, 32'h200 + i);
            rw.wr_id = rng.next64();
            fp.post_recv(q.peer, rw);
            model.add_recv(q.peer, rw);
            drain_bound();
            fp.ring_rq(q.peer);
        end
        fr.post_send(q, w);
        m = model.predict_write(q, w, acc(q.inst), dst, 64);
        if (err_cause.exists(omr_ref_model::key(q.inst, q.qpn))) expect_error(q, w, m);
        cov.sample_msg(m, q.mtu_code, q.retx_mode);
        sb.add_msg(m);
        drain_bound();
        if (ring) fr.ring_sq(q);
    endtask

    // Post a receive WQE of nsge SGEs on QP q and ring its RQ doorbell: the SGE lengths are
    // random cuts of total bytes (zero-length SGEs allowed), each SGE its own buffer at a random
    // offset with 64 guard bytes.
    task post_recv_buf(omr_fw_qp q, int unsigned total, int unsigned nsge, output omr_fw_wqe rw);
        omr_fw_agent fp;
        int unsigned cuts[$];
        fp = fw(q.inst);
        rw = new();
        if (nsge == 0) nsge = 1;
        cuts.push_back(0);
        for (int unsigned i = 1; i < nsge; i++) cuts.push_back(rng.range(0, total));
        cuts.push_back(total);
        cuts.sort();
        for (int unsigned i = 0; i < nsge; i++) begin
            int unsigned l;
            l = cuts[i+1] - cuts[i];
            rw.add_sge(fp.alloc_buffer(l, rng.range(0, 63), 64), l, 32'h200 + i);
        end
        rw.wr_id = rng.next64();
        fp.post_recv(q, rw);
        model.add_recv(q, rw);
        drain_bound();
        fp.ring_rq(q);
    endtask

    // The messages the model bound to a receive WQE go to the scoreboard.
    function void drain_bound();
        omr_ref_msg ms[$];
        model.bound(ms);
        foreach (ms[i]) sb.bind_recv(ms[i]);
    endfunction

    // Requester QPs expected to go to the error state (err_cause: the status of the first error
    // CQE): every WQE posted on them completes with an error CQE, signaled or not, the first with
    // the cause and the rest with WR_FLUSH (Data structures, "CQE"; the error flush); their
    // packets may stop anywhere, their destination stays unwritten or correct, and a receive
    // WQE they would consume is not required.
    bit [7:0] err_cause[string];
    bit err_first_done[string];

    function void expect_error(omr_fw_qp q, omr_fw_wqe w, omr_ref_msg m);
        omr_cqe c;
        string  k;
        k = omr_ref_model::key(q.inst, q.qpn);
        c = new();
        c.inst = q.inst;
        c.cqn = q.scq;
        c.wr_id = w.wr_id;
        c.byte_len = w.length;
        c.any_len = 1'b1;
        c.imm = '0;
        c.qpn = 24'(q.qpn);
        c.opcode   = (w.opcode == `OMR_WQE_OP_SEND || w.opcode == `OMR_WQE_OP_SEND_IMM) ?
            `OMR_CQE_OP_SEND : ((w.opcode == `OMR_WQE_OP_READ) ? `OMR_CQE_OP_READ :
                               `OMR_CQE_OP_WRITE);
        c.status = err_first_done.exists(k) ? `OMR_CQS_WR_FLUSH_ERR : err_cause[k];
        c.flags = '0;
        c.wqe_idx = w.idx;
        err_first_done[k] = 1'b1;
        m.send_cqe = c;
        m.send_cqn = q.scq;
        m.pkts_optional = 1'b1;
        m.dest_lenient = 1'b1;
        m.needs_recv = 1'b0;
        m.recv_cqe = null;
    endfunction

    // Knobs of the features built this round, for the runs that need them: retransmission
    // (the scoreboard accepts resends, the model lets messages wait for late receive WQEs and
    // the responder model follows RNR episodes) and the receive-WQE path (Send served, the
    // receive CQE of a Write with immediate carries the receive WQE's wr_id).
    function void enable_retx();
        sb.retx_ok           = 1'b1;
        model.rnr_retry      = 1'b1;
        model.resp.rnr_retry = 1'b1;
    endfunction

    function void enable_recv();
        model.recv_wr_id      = 1'b1;
        model.resp.serve_send = 1'b1;
    endfunction

    // RDMA Read on both sides: the responder model accepts Read requests (their response count
    // in PSNs) and answers duplicates from the table; the scoreboard checks the responses.
    function void enable_read();
        model.resp.serve_read = 1'b1;
    endfunction

    task ring(omr_fw_qp q);
        fw(q.inst).ring_sq(q);
    endtask

    function bit quiet();
        return mem_a.idle() && mem_b.idle() && link.idle() && mac_a.rx.pending() == 0 &&
            mac_b.rx.pending() == 0;
    endfunction

    // Wait until the memories, the link and the MAC RX queues have been quiet for n cycles.
    task settle(int unsigned n = 0);
        int unsigned q;
        if (n == 0) n = settle_cycles;
        q = 0;
        while (q < n) begin
            @(posedge vifs.core_a.clk);
            q = quiet() ? q + 1 : 0;
        end
    endtask

    // Wait until every expected result has been observed (error after timeout cycles), then
    // settle.
    task wait_done(longint unsigned timeout = 0);
        longint unsigned t;
        if (timeout == 0) timeout = done_timeout;
        t = 0;
        while (!sb.all_done() && t < timeout) begin
            wait_cycles(64);
            t += 64;
        end
        if (!sb.all_done())
            omr_log::error("E2E_TIMEOUT", $sformatf(
                           "%0d messages incomplete after %0d cycles", sb.n_incomplete(), t));
        settle();
    endtask

    virtual task wait_idle();
        wait_done();
        if (read_counters_at_end) begin
            fork
                read_counters("A");
                read_counters("B");
            join
            foreach (cnt_name[n]) begin
                omr_log::info("COUNTER", $sformatf(
                              "%s: A %0d, B %0d",
                              cnt_name[n],
                              counter(
                                  "A", cnt_name[n]
                              ),
                              counter(
                                  "B", cnt_name[n]
                              )
                              ));
            end
            check_against_model("A");
            check_against_model("B");
            cov.sample_ctx(counter("A", "ctx_hit") + counter("B", "ctx_hit"), counter(
                           "A", "ctx_miss") + counter("B", "ctx_miss"), counter("A", "ctx_evict"
                           ) + counter("B", "ctx_evict"));
        end
    endtask

    // The responder's counters and the RX drop counters of one instance against the reference
    // model's prediction from the link's history (scoreboard checks)
    function void check_against_model(string inst);
        longint unsigned drops[int];
        sb.check_resp_counters(inst, counter(inst, "resp_in_order"), counter(inst, "resp_duplicate"
                               ), counter(inst, "resp_out_of_seq"), counter(inst, "resp_nak_sent"),
                               counter(inst, "resp_rnr_sent"));
        for (int r = 1; r <= 13; r++) drops[r] = counter(inst, $sformatf("rx_drop_%0d", r));
        sb.check_rx_drops(inst, drops);
    endfunction

    virtual function void report();
        super.report();
        cov.report();
    endfunction
endclass
