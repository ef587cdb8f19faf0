// sim_write: one RDMA Write between the two instances with a short transcript, the run of
// `make sim`. A QP pair (QP 3 on A, QP 5 on B, MTU 1,024), one signaled Write of +len bytes
// (default 3,000: three packets) in +nsge SGEs (default 3) from A to B. The transcript lines
// (tag SIM) give the QPs created, the WQE posted and its doorbell, the send CQE seen on A and,
// after the run, every frame of both TX dumps as check_frames.py decodes it. Checked like every
// top-level test: the scoreboard against the reference model (frames, ACKs, CQE, destination
// bytes and guard bytes) and check_frames.py on both dumps.
class sim_write_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    omr_ref_msg msg;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("sim_write", vifs, 400000);
    endfunction

    function void say(string text);
        $display("SIM  %s", text);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        int unsigned len;
        int unsigned nsge;
        string       mode;
        string       done;
        len  = plusarg_int("len", 3000);
        nsge = plusarg_int("nsge", 3);
        say($sformatf("configuration %s, two instances A and B joined by the link model", cfg_name
            ));
        e.bring_up();
        say("A and B out of reset, initialized through AXI4-Lite");
        e.create_cq("A", 1, 6, cq);
        e.create_cq("B", 2, 6, cq);
        say("CQ 1 created on A, CQ 2 on B (64 entries each)");
        q          = e.new_pair(3, 5, `OMR_MTU_1024);
        q.scq      = 1;
        q.rcq      = 1;
        q.peer.scq = 2;
        q.peer.rcq = 2;
        e.create_pair(q);
        // string variables, not ternaries of literals (which pad the shorter text with spaces)
        if (q.retx_mode) mode = "selective repeat";
        else mode = "Go-Back-N";
        say($sformatf(
            "QP %0d created on A (send PSN 0x%06h) and QP %0d on B (expected PSN 0x%06h), MTU %0d, %s",
            q.qpn,
            q.init_psn,
            q.peer.qpn,
            q.peer.init_epsn,
            q.mtu_bytes(),
            mode
            ));
        w = e.make_write(q, len, nsge, 1'b0, 1'b0);
        e.post_write(q, w, msg, 1'b0);
        say($sformatf(
            "WQE posted on A QP %0d: RDMA Write of %0d bytes in %0d SGEs to B address 0x%0h, wr_id 0x%016h",
            q.qpn,
            len,
            nsge,
            w.raddr,
            w.wr_id
            ));
        e.ring(q);
        say($sformatf(
            "SQ doorbell of A QP %0d rung; expected: %0d request packets, PSN 0x%06h..0x%06h",
            q.qpn,
            msg.pkts.size(),
            msg.first_psn,
            msg.last_psn
            ));
        e.wait_done(200000);
        if (msg.send_cqe != null && msg.send_cqe_seen)
            say($sformatf(
                "CQE on A CQ %0d: send completion of wr_id 0x%016h, as the reference model predicted",
                msg.send_cqn,
                w.wr_id
                ));
        else say("no send CQE seen on A");
        if (msg.complete()) done = "complete";
        else done = "incomplete";
        say($sformatf(
            "B memory at 0x%0h: %0d bytes checked against A's source buffers (%s)",
            msg.dst_addr,
            msg.payload.size(),
            done
            ));
    endtask

    // After the dumps are checked: every frame of both dumps, decoded.
    virtual function void final_check();
        string root;
        super.final_check();
        root = repo_root();
        for (int k = 0; k < 2; k++) begin
            string inst;
            inst = (k == 0) ? "A" : "B";
            say($sformatf("frames sent by %s (%s_%s.pcap):", inst, e.pcap_prefix, inst));
            $fflush();  // this output first, then the script's
            void'($system(
                $sformatf(
                    "python3 %s/dv/scripts/check_frames.py -v --allow-empty %s_%s.pcap | sed 's/^/SIM    /'",
                    root,
                    e.pcap_prefix,
                    inst
                )
            ));
        end
    endfunction
endclass
