// write_reset_cut: reset of one clock domain of one instance (+domain=core_a, core_b, mac_a or
// mac_b) at a moment chosen so that it cuts work in flight: for a core domain, while the
// instance's AXI4-Lite port has an access in progress (firmware keeps posting and ringing
// doorbells into the reset, which is held until firmware has stopped and at least 40 cycles)
// and its AXI4 port has bursts outstanding; for a MAC domain (40 cycles), while a
// frame of several beats is being received on that instance's RX stream (requests run in both
// directions, so either instance receives long frames). The test fails unless the reset did cut
// such work (the AXI4-Lite driver counts a cut access, the memory model a reset with bursts
// outstanding, the RX source a frame in progress). As in write_reset, the messages of phase 1
// may then end incomplete: each of their destination bytes must be unwritten or correct and no
// other memory written; after a core reset that instance's firmware initializes again. For a MAC
// reset the frame cut is dropped as MAC_ERR (Transport, "Checks on receive"): the instance's
// MAC_ERR counter must have counted it. Phase 2 runs new QP pairs that must complete exactly.
class write_reset_cut_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_reset_cut", vifs, 20000000);
    endfunction

    // Assert or release the reset request of a core domain at its clock edge.
    task set_reset(string dom, bit on);
        if (dom == "core_a") begin
            @(posedge vifs.core_a.clk);
            vifs.core_a.rst_req <= on;
        end else begin
            @(posedge vifs.core_b.clk);
            vifs.core_b.rst_req <= on;
        end
    endtask

    virtual task body();
        omr_fw_cq        cq;
        omr_fw_qp        p1       [$];
        omr_fw_qp        p2       [$];
        string           dom;
        string           keys     [$];
        bit              core;
        string           inst;
        omr_fw_agent     fw;
        omr_axil_driver  axil;
        int unsigned     cut0;
        int unsigned     resets0;
        bit              hit;
        int unsigned     t;
        int unsigned     inbeat;
        longint unsigned mac_err0;
        if (!$value$plusargs("domain=%s", dom)) dom = "core_a";
        core               = (dom.substr(0, 3) == "core");
        inst               = (dom.substr(dom.len() - 1, dom.len() - 1) == "a") ? "A" : "B";
        fw                 = e.fw(inst);
        axil               = (inst == "A") ? e.axil_a : e.axil_b;
        frame_sequence     = 1'b0;
        e.sb.allow_nak_seq = 1'b1;
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        make_pairs(plusarg_int("qps", 4), 10, 20, 0, 1, p1);
        // both directions carry requests, so that each instance receives long frames
        begin
            int unsigned n;
            n = p1.size();
            for (int unsigned i = 0; i < n; i++) p1.push_back(p1[i].peer);
        end
        e.read_counters(inst);
        mac_err0 = e.counter(inst, "rx_drop_1");
        fork
            random_traffic(p1, plusarg_int("msgs", 60), 65536, e.max_sge, 30, 30);
        join_none
        while (e.sb.n_req_frames < plusarg_int("after_frames", 8)) e.wait_cycles(16);
        // wait for the moment to cut
        hit    = 1'b0;
        inbeat = 0;
        for (t = 0; t < 200000 && !hit; t++) begin
            @(posedge vifs.core_a.clk);
            if (core) begin
                int unsigned out;
                out = (inst == "A") ? e.mem_a.rd_outstanding() + e.mem_a.wr_outstanding() :
                                      e.mem_b.rd_outstanding() + e.mem_b.wr_outstanding();
                hit = axil.n_active != 0 && out != 0;
            end else begin
                // a frame that has been in progress for several beats is a long one: the
                // reset, effective at the next mac_clk edge, meets it before its last beat
                bit mid;
                mid    = (inst == "A") ? (vifs.rx_a.tvalid && !vifs.rx_a.tlast) :
                                         (vifs.rx_b.tvalid && !vifs.rx_b.tlast);
                inbeat = mid ? inbeat + 1 : 0;
                hit = inbeat >= 6;
            end
        end
        if (!hit)
            omr_log::error("RULE_EFFECT", $sformatf(
                           "no moment with work in flight on %s to cut in %0d cycles", dom, t));
        cut0    = axil.n_cut;
        resets0 = (inst == "A") ? e.mem_a.n_resets : e.mem_b.n_resets;
        omr_log::info(
            "TEST", $sformatf(
            "resetting %s with work in flight (%0d messages incomplete)", dom, e.sb.n_incomplete()
            ));
        e.sb.abandon(keys);
        if (core) begin
            // held until firmware has stopped: an access issued after the release, before
            // the instance is enabled again, would wait for good (a held doorbell write)
            set_reset(dom, 1'b1);
            stop_traffic = 1'b1;
            fw.polling   = 1'b0;
            t            = 0;
            while ((traffic_running != 0 || axil.n_active != 0 || t < 40) && t < 100000) begin
                @(posedge vifs.core_a.clk);
                t++;
            end
            set_reset(dom, 1'b0);
        end else begin
            case (dom)
                "mac_a": vifs.mac_a.pulse_reset(40);
                default: vifs.mac_b.pulse_reset(40);
            endcase
            stop_traffic = 1'b1;
            while (traffic_running != 0) e.wait_cycles(4);
        end
        e.wait_cycles(200);
        e.sb.abandon(keys);
        if (core) begin
            if (axil.n_cut == cut0)
                omr_log::error("RULE_EFFECT", $sformatf("the %s reset cut no AXI4-Lite access", dom
                               ));
            if (((inst == "A") ? e.mem_a.n_resets : e.mem_b.n_resets) == resets0)
                omr_log::error("RULE_EFFECT", $sformatf(
                               "the %s reset met no AXI4 burst outstanding", dom));
            fw.forget_all();
            e.init_inst(inst);
            fw.polling = 1'b1;
        end else begin
            e.wait_cycles(2000);
            e.read_counters(inst);
            if (e.counter(inst, "rx_drop_1") == mac_err0)
                omr_log::error("RULE_EFFECT", $sformatf(
                               "the %s reset cut a frame, but no MAC_ERR drop was counted", dom));
        end
        stop_traffic = 1'b0;
        e.create_cq("A", 2, 10, cq);
        e.create_cq("B", 3, 10, cq);
        make_pairs(plusarg_int("qps", 4), 30, 50, 2, 3, p2);
        random_traffic(p2, plusarg_int("msgs", 30), 65536, e.max_sge, 30, 30);
        e.wait_done();
    endtask
endclass
