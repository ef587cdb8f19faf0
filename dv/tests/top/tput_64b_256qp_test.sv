// tput_64b_256qp: 64-byte Writes across 256 QP pairs with the MAC always ready: +wqes Writes per
// QP (each a one-packet message) after a warm-up Write per QP, then every doorbell. Measured on
// A's TX: core_clk cycles per request packet between the first beats of the first and the last
// frame. Target (requirements, Targets): at most 5 cycles per packet, over at least every
// expected request frame (+qps x +wqes).
class tput_64b_256qp_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("tput_64b_256qp", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps  [$];
        int unsigned n_qp;
        int unsigned k;
        real         cpp;
        n_qp = plusarg_int("qps", 256);
        k    = plusarg_int("wqes", 8);
        fast_setup();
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
        for (int unsigned j = 0; j < k; j++) begin
            foreach (qps[i]) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(qps[i], 64, 1, 1'b0);
                w.signaled = (j == k - 1);
                e.post_write(qps[i], w, m, 1'b0);
            end
        end
        tx_arm();
        foreach (qps[i]) e.ring(qps[i]);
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
            "tput_64b_256qp",
            cpp,
            "cycles per packet",
            "<=",
            5.0,
            tx_frames,
            longint'(n_qp) * k,
            $sformatf(
                "%0d packets", tx_frames)
        ));
    endtask
endclass
