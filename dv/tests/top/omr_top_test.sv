// omr_top_test: base of the top-level tests of tb_top (one derived test per file, selected by
// +test=<name>). It builds the environment, and after the test's body and the environment's
// drain it closes the pcap dumps of both instances' TX frames and runs
// dv/scripts/check_frames.py on each through $system (a non-zero exit fails the test; a dump
// that must hold frames and holds none fails it too); the options of each check go to
// <dump>.args, from which the test runner checks the dumps again. The repository root is taken
// from +repo_root=<path> or found by walking up from the run directory. Measurements are
// judged by omr_test::measure_target() (a missed target or too few samples fails the
// test).
// random_traffic() is the random Write / Write with immediate generator shared by the
// functional tests.
class omr_top_test #(
    int CONFIG = 0
) extends omr_test;
    localparam int DATA_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 128 : 512;
    localparam int WID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5;
    localparam int RID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 6;
    localparam real CORE_PS = 2500.0;
    localparam real MAC_PS = 3200.0;

    omr_top_env #(CONFIG) e;
    omr_top_vifs #(DATA_W, WID_W, RID_W) vifs;
    bit frame_sequence;
    bit pcap_may_be_empty[string];
    string cfg_name;
    // TX measurement of instance A (tx_monitor): from the first beat after tx_arm()
    bit tx_on;
    longint unsigned tx_ready_pending;  // mac_clk cycles with tready and predicted work left
    longint unsigned tx_idle_pending;  // the same without tvalid
    longint unsigned tx_frames;
    longint unsigned tx_bytes;
    longint unsigned tx_t_first;  // time of the first beat
    longint unsigned tx_t_last_start;  // time of the first beat of the latest frame
    longint unsigned tx_t_last_end;  // time of the last beat of the latest frame
    bit stop_traffic;  // random_traffic() stops posting when set
    int unsigned traffic_running;  // random_traffic() calls in progress

    function new(string name, `OMR_TB_VIFS_T(CONFIG) vifs, longint unsigned watchdog_cycles);
        super.new(name, vifs.core_a, watchdog_cycles);
        this.vifs              = vifs;
        cfg_name               = (CONFIG == `OMR_CFG_BOOT_25G) ? "boot-25g" : "enclosure-100g";
        e                      = new("env", vifs, $sformatf("%s_cfg%0d", name, CONFIG));
        env                    = e;
        frame_sequence         = 1'b1;
        stop_traffic           = 1'b0;
        pair_hook_on           = 1'b0;
        tx_on                  = 1'b0;
        traffic_running        = 0;
        pcap_may_be_empty["A"] = 1'b0;
        pcap_may_be_empty["B"] = 1'b0;
        omr_log::info("TEST", $sformatf("%s on %s", name, cfg_name));
    endfunction

    function int plusarg_int(string pname, int dflt);
        int v;
        if ($value$plusargs({pname, "=%d"}, v)) return v;
        return dflt;
    endfunction

    static function string mac_str(bit [47:0] m);
        return $sformatf("%02h:%02h:%02h:%02h:%02h:%02h", m[47:40], m[39:32], m[31:24], m[23:16],
                         m[15:8], m[7:0]);
    endfunction

    static function string ip_str(bit [31:0] a);
        return $sformatf("%0d.%0d.%0d.%0d", a[31:24], a[23:16], a[15:8], a[7:0]);
    endfunction

    function string repo_root();
        string r;
        int    fd;
        if ($value$plusargs("repo_root=%s", r)) return r;
        void'($system(
            {
                "d=$PWD; while [ \"$d\" != / ] && [ ! -f \"$d/dv/scripts/check_frames.py\" ];",
                " do d=$(dirname \"$d\"); done; echo \"$d\" > omr_repo_root.txt"
            }
        ));
        fd = $fopen("omr_repo_root.txt", "r");
        r  = "";
        if (fd != 0) begin
            void'($fgets(r, fd));
            $fclose(fd);
        end
        while (r.len() > 0 && (r[r.len()-1] == "\n" || r[r.len()-1] == "\r"))
        r = r.substr(0, r.len() - 2);
        return r;
    endfunction

    // Run check_frames.py on one instance's TX dump. Its options go to <dump>.args first, so
    // that the test runner can check the dump again on its own.
    function void check_pcap(string inst, string root);
        omr_fw_agent f;
        string       file;
        string       opts;
        string       cmd;
        int          rc;
        int          fd;
        f = e.fw(inst);
        file = {e.pcap_prefix, "_", inst, ".pcap"};
        opts = $sformatf(
            "--src-mac %s --src-ip %s --udp-port 0x%04h --num-qp %0d%s%s",
            mac_str(
                f.src_mac
            ),
            ip_str(
                f.src_ip
            ),
            f.udp_port,
            e.num_qp,
            (frame_sequence && e.sb.n_resent_total == 0) ? " --sequence" : "",
            pcap_may_be_empty[inst] ? " --allow-empty" : ""
        );
        fd = $fopen({file, ".args"}, "w");
        if (fd == 0) begin
            omr_log::error("FRAME_CHECK", $sformatf("cannot write %s.args", file));
            return;
        end
        $fdisplay(fd, "%s", opts);
        $fclose(fd);
        cmd = $sformatf("python3 %s/dv/scripts/check_frames.py %s %s > %s.log 2>&1", root, file,
                        opts, file);
        rc = $system(cmd);
        void'($system({"tail -n 4 ", file, ".log | sed 's/^/  check_frames: /'"}));
        if (rc != 0)
            omr_log::error("FRAME_CHECK", $sformatf(
                           "check_frames.py exit %0d on %s (%s.log): %s", rc, file, file, cmd));
        else omr_log::info("FRAME_CHECK", $sformatf("%s: check_frames.py passed", file));
    endfunction

    // Every top-level test dumps and checks the TX frames of both instances (a test without
    // traffic on an instance allows an empty dump there).
    virtual function void final_check();
        string root;
        if (e.pcap_a != null) e.pcap_a.close();
        if (e.pcap_b != null) e.pcap_b.close();
        root = repo_root();
        if (root == "" || root == "/") begin
            omr_log::error("FRAME_CHECK", "repository root not found: give +repo_root=<path>");
            return;
        end
        check_pcap("A", root);
        check_pcap("B", root);
    endfunction

    // Work still awaited, for tb_top's progress watchdog (it reports a stall only while this is
    // not 0): the scoreboard's messages not completed. A test that checks some QPs itself (the
    // scoreboard told to ignore their instance) adds the completions it still waits for.
    virtual function int unsigned n_pending();
        return e.sb.n_incomplete();
    endfunction

    function void tx_arm();
        tx_on            = 1'b1;
        tx_ready_pending = 0;
        tx_idle_pending  = 0;
        tx_frames        = 0;
        tx_bytes         = 0;
        tx_t_first       = 0;
        tx_t_last_start  = 0;
        tx_t_last_end    = 0;
    endfunction

    // Counts, on A's TX stream, mac_clk cycles with tready while the scoreboard still expects
    // request packets from A, and those of them without tvalid (idle), from the first beat after
    // tx_arm() until tx_on is cleared; frames, bytes and the times of their beats.
    task tx_monitor();
        fork
            begin
                bit          in_frame;
                int unsigned cur;
                in_frame = 1'b0;
                cur      = 0;
                forever begin
                    @(posedge vifs.tx_a.clk);
                    if (tx_on) begin
                        bit beat;
                        beat = vifs.tx_a.tvalid && vifs.tx_a.tready;
                        if (beat && !in_frame) begin
                            if (tx_t_first == 0) tx_t_first = longint'($time);
                            tx_t_last_start = longint'($time);
                        end
                        if (tx_t_first != 0 && vifs.tx_a.tready && e.sb.pending["A"] > 0) begin
                            tx_ready_pending++;
                            if (!vifs.tx_a.tvalid) tx_idle_pending++;
                        end
                        if (beat) begin
                            for (int k = 0; k < DATA_W / 8; k++) if (vifs.tx_a.tkeep[k]) cur++;
                            if (vifs.tx_a.tlast) begin
                                tx_frames++;
                                tx_bytes += cur;
                                cur           = 0;
                                tx_t_last_end = longint'($time);
                            end
                        end
                    end
                    if (vifs.tx_a.tvalid && vifs.tx_a.tready) in_frame = !vifs.tx_a.tlast;
                end
            end
        join_none
    endtask

    // Wire rate of the measured frames (with preamble, inter-frame gap and FCS) in Gb/s
    function real tx_wire_gbps();
        real ns;
        ns = real'(tx_t_last_end - tx_t_first) / 1000.0;
        if (ns <= 0.0) return 0.0;
        return real'(tx_bytes + 24 * tx_frames) * 8.0 / ns;
    endfunction

    // Setup at full AXI4-Lite speed (many QPs)
    function void fast_setup();
        e.axil_a.max_delay  = 0;
        e.axil_b.max_delay  = 0;
        e.axil_a.bready_pct = 100;
        e.axil_b.bready_pct = 100;
        e.axil_a.rready_pct = 100;
        e.axil_b.rready_pct = 100;
    endfunction

    // One connected pair per entry of qpns_a / qpns_b with random attributes: MTU code in
    // 1 .. max for the configuration, Go-Back-N or selective repeat, the given CQs, PSNs near
    // the 2^24 wrap on about half the QPs.
    task make_pairs(int unsigned n, int unsigned qpn_a0, int unsigned qpn_b0, int unsigned cq_a,
                    int unsigned cq_b, output omr_fw_qp qps[$], input bit rand_attr = 1'b1,
                    input int unsigned mtu_code = 3, input int unsigned qpn_step = 1,
                    input int unsigned burst = 16, input int unsigned cq_spread = 1,
                    input int sr_mode = -1);
        int unsigned max_code;
        max_code = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5;
        qps.delete();
        for (int unsigned i = 0; i < n; i++) begin
            omr_fw_qp    q;
            int unsigned code;
            code = rand_attr ? rng.range(1, max_code) : mtu_code;
            q = e.new_pair(
                qpn_a0 + qpn_step * i,
                qpn_b0 + qpn_step * i,
                code,
                rand_attr ? rng.percent(
                    50) : 1'b0
            );
            if (sr_mode >= 0) begin
                q.retx_mode      = sr_mode[0];
                q.peer.retx_mode = sr_mode[0];
            end
            if (pair_hook_on) pair_hook(q);
            q.scq        = cq_a + (i % cq_spread);
            q.rcq        = cq_a + ((i + 1) % cq_spread);
            q.peer.scq   = cq_b + (i % cq_spread);
            q.peer.rcq   = cq_b + ((i + 1) % cq_spread);
            q.burst      = 8'(burst);
            q.peer.burst = 8'(burst);
            if (rand_attr) begin
                if (rng.percent(50)) q.init_psn = 24'hFF_FFFF - 24'(rng.range(0, 40));
                if (rng.percent(50)) q.peer.init_psn = 24'hFF_FFFF - 24'(rng.range(0, 40));
                q.cls           = 2'(rng.range(0, 3));
                q.peer.cls      = 2'(rng.range(0, 3));
                q.burst         = 8'(rng.range(0, 32));
                q.peer.burst    = 8'(rng.range(0, 32));
                q.dscp          = 6'(rng.range(0, 63));
                q.peer.dscp     = 6'(rng.range(0, 63));
                q.sport         = rng.percent(50) ? 16'(rng.range(1024, 65535)) : 16'd0;
                q.peer.sport    = rng.percent(50) ? 16'(rng.range(1024, 65535)) : 16'd0;
                q.vlan_en       = rng.percent(25);
                q.vlan_tci      = 16'(rng.next32());
                q.peer.vlan_en  = rng.percent(25);
                q.peer.vlan_tci = 16'(rng.next32());
                q.sq_log        = rng.range(6, 10);
                q.peer.sq_log   = rng.range(6, 10);
                q.rq_log        = rng.range(4, 8);
                q.peer.rq_log   = rng.range(4, 8);
            end
            e.create_pair(q);
            qps.push_back(q);
        end
    endtask

    // Called by make_pairs() for each pair before it is created (when pair_hook_on): a test sets
    // the retransmission attributes (timeout, retry limits) there.
    bit pair_hook_on;
    virtual function void pair_hook(omr_fw_qp q);
    endfunction

    // Length of a random message: mostly short and medium, some long, a few up to max_len.
    function int unsigned rand_len(int unsigned mtu, int unsigned max_len);
        int unsigned p;
        p = rng.range(0, 99);
        if (p < 5) return 0;
        if (p < 35) return rng.range(1, 256);
        if (p < 75) return rng.range(1, 4 * mtu);
        if (p < 95) return rng.range(1, (max_len < 65536) ? max_len : 65536);
        return rng.range(1, max_len);
    endfunction

    // n_msgs random Writes and Writes with immediate over the given requester QPs (either
    // direction), 1..max_sge SGEs, doorbells rung after each post or after a batch, at most
    // max_inflight messages outstanding.
    // send_pct: share of the messages sent as Send (or Send with immediate when the immediate
    // was drawn), each with its receive WQE of 1 to max_sge SGEs posted on the peer first.
    // read_pct: share of the messages sent as RDMA Read (1 to max_sge local SGEs, the source
    // in the peer's memory).
    task random_traffic(omr_fw_qp qps[$], int unsigned n_msgs, int unsigned max_len,
                        int unsigned max_sge, int unsigned max_inflight, int unsigned imm_pct = 40,
                        bit imm_ok_sr = 1'b1, int unsigned send_pct = 0, int unsigned read_pct = 0);
        omr_fw_qp unrung[$];
        traffic_running++;
        for (int unsigned i = 0; i < n_msgs && !stop_traffic; i++) begin
            omr_fw_qp    q;
            omr_fw_wqe   w;
            omr_ref_msg  m;
            bit          imm;
            int unsigned len;
            q           = qps[rng.range(0, qps.size()-1)];
            len         = rand_len(q.mtu_bytes(), max_len);
            imm         = rng.percent(imm_pct) && (imm_ok_sr || !q.retx_mode);
            w           = e.make_write(q, len, rng.range(1, max_sge), imm);
            w.signaled  = rng.percent(80);
            w.solicited = rng.percent(20);
            while (e.sb.n_incomplete() >= max_inflight && !stop_traffic) e.wait_cycles(32);
            if (stop_traffic) break;
            if (read_pct != 0 && rng.percent(read_pct)) begin
                omr_fw_wqe r;
                r          = e.make_read(q, len, rng.range(1, max_sge));
                r.signaled = w.signaled;
                e.post_read(q, r, m, 1'b0);
            end else if (send_pct != 0) begin
                if (rng.percent(send_pct)) w.opcode = imm ? `OMR_WQE_OP_SEND_IMM : `OMR_WQE_OP_SEND;
                e.post_write(q, w, m, 1'b0, 1'b0, rng.range(1, max_sge));
            end else begin
                e.post_write(q, w, m, 1'b0);
            end
            if (rng.percent(70)) begin
                e.ring(q);
                foreach (unrung[j]) if (unrung[j] != q) e.ring(unrung[j]);
                unrung.delete();
            end else begin
                unrung.push_back(q);
            end
        end
        foreach (unrung[j]) e.ring(unrung[j]);
        traffic_running--;
    endtask
endclass
