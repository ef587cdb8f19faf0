// tput_64b_db: 64-byte Writes across 256 QP pairs with the MAC always ready and one doorbell per
// Write (requirements, Targets: at least one packet every 5 core_clk cycles). After a warm-up
// Write per QP (contexts and descriptor cells warm), one 64-byte Write is posted on each QP and
// the +qps (256) SQ doorbells are written back to back by a pipelined AXI4-Lite manager
// (write_pipelined: no wait for responses) while the block sends; 20-cycle memory. Measured on
// A's TX: core_clk cycles per request packet between the first beats of the first and the last
// frame; target at most 5, over at least +qps frames.
class tput_64b_db_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("tput_64b_db", vifs, 2000000);
    endfunction

    virtual task body();
        omr_fw_cq           cq;
        omr_fw_qp           qps  [$];
        bit          [31:0] addrs[$];
        bit          [31:0] data [$];
        int unsigned        n_qp;
        real                cpp;
        n_qp = plusarg_int("qps", 256);
        fast_setup();
        e.mem_a.set_latency(20, 0, 10, 0);
        e.mem_b.set_latency(20, 0, 10, 0);
        e.bring_up();
        e.create_cq("A", 0, 14, cq);
        e.create_cq("B", 0, 14, cq);
        make_pairs(n_qp, 512, 1024, 0, 0, qps, 1'b0, `OMR_MTU_1024);
        foreach (qps[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w = e.make_write(qps[i], 64, 1, 1'b0);
            e.post_write(qps[i], w, m);
        end
        e.wait_done();
        tx_monitor();
        foreach (qps[i]) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(qps[i], 64, 1, 1'b0);
            w.signaled = 1'b1;
            e.post_write(qps[i], w, m, 1'b0);
            addrs.push_back(e.fw_a.db_addr(qps[i].qpn, omr_fw_agent::DB_SQ));
            data.push_back({16'd0, qps[i].sq_pi});
        end
        tx_arm();
        e.axil_a.write_pipelined(addrs, data);
        e.wait_done();
        tx_on = 1'b0;
        cpp = (tx_frames < 2) ? 1.0e9 :
            real'(tx_t_last_start - tx_t_first) / CORE_PS / real'(tx_frames - 1);
        omr_log::info("TPUT", $sformatf(
                      "%0d frames in %0.1f core_clk cycles",
                      tx_frames,
                      real'(tx_t_last_start - tx_t_first) / CORE_PS
                      ));
        void'(measure_target(
            "tput_64b_db",
            cpp,
            "cycles per packet",
            "<=",
            5.0,
            tx_frames,
            longint'(n_qp),
            $sformatf(
                "%0d packets, one doorbell each", tx_frames)
        ));
    endtask
endclass
