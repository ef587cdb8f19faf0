// write_reset: reset of one clock domain of one instance under traffic, then recovery. Phase 1
// runs random Writes on a first set of QP pairs; while frames are in flight, +domain=core_a,
// core_b, mac_a or mac_b is reset for 40 cycles of its clock. The messages of phase 1 may then
// end incomplete (retransmission is not built): the scoreboard matches their later frames and
// CQEs leniently and checks that each destination byte is either unwritten or correct and that
// no byte outside the buffers is written. After a core-domain reset the firmware of that
// instance initializes again (STATUS.init_done) and recreates its CQs. Phase 2 creates new QP
// pairs and new CQs on both instances and runs random traffic that must complete exactly.
class write_reset_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_reset", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    p1   [$];
        omr_fw_qp    p2   [$];
        string       dom;
        string       keys [$];
        bit          core;
        string       inst;
        omr_fw_agent fw;
        if (!$value$plusargs("domain=%s", dom)) dom = "core_a";
        core               = (dom.substr(0, 3) == "core");
        inst               = (dom.substr(dom.len() - 1, dom.len() - 1) == "a") ? "A" : "B";
        fw                 = e.fw(inst);
        // frames of phase 1 may be cut by the reset: no per-connection sequence check
        frame_sequence     = 1'b0;
        e.sb.allow_nak_seq = 1'b1;
        e.bring_up();
        e.create_cq("A", 0, 10, cq);
        e.create_cq("B", 1, 10, cq);
        make_pairs(plusarg_int("qps", 4), 10, 20, 0, 1, p1);
        fork
            random_traffic(p1, plusarg_int("msgs", 30), 65536, e.max_sge, 30, 30);
        join_none
        e.wait_cycles(10);
        // reset once frames are flowing; posting stops first so that no AXI4-Lite access is
        // cut by the reset (the frames and DMA of the posted messages are still in flight)
        while (e.sb.n_req_frames < plusarg_int("after_frames", 12)) e.wait_cycles(16);
        stop_traffic = 1'b1;
        while (traffic_running != 0) e.wait_cycles(4);
        if (core) begin
            fw.polling = 1'b0;
            e.wait_cycles(64);
        end
        omr_log::info(
            "TEST", $sformatf(
            "resetting %s under traffic (%0d messages incomplete)", dom, e.sb.n_incomplete()));
        e.sb.abandon(keys);
        case (dom)
            "core_a": vifs.core_a.pulse_reset(40);
            "core_b": vifs.core_b.pulse_reset(40);
            "mac_a":  vifs.mac_a.pulse_reset(40);
            default:  vifs.mac_b.pulse_reset(40);
        endcase
        e.wait_cycles(200);
        e.sb.abandon(keys);
        if (core) begin
            fw.forget_all();
            e.init_inst(inst);
            fw.polling = 1'b1;
        end
        stop_traffic = 1'b0;
        // phase 2: new CQs and QPs on both instances
        e.create_cq("A", 2, 10, cq);
        e.create_cq("B", 3, 10, cq);
        make_pairs(plusarg_int("qps", 4), 30, 50, 2, 3, p2);
        random_traffic(p2, plusarg_int("msgs", 30), 65536, e.max_sge, 30, 30);
        e.wait_done();
    endtask
endclass
