// lat_ack: last RX beat of a request with the ack-request bit to the first TX beat of its ACK,
// on instance B, in core_clk cycles (times of the mac_clk edges divided by the core_clk
// period). One 64-byte Write at a time on a pair whose responder context is cached (a warm-up
// Write first), fixed memory latency, MAC always ready. Target (requirements, Targets): at
// most 60 cycles, judged on the worst of +samples (8) ACKs, each of which must be measured.
class lat_ack_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    longint unsigned t_rx;
    longint unsigned t_ack;
    bit armed;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("lat_ack", vifs, 2000000);
    endfunction

    task monitor();
        bit in_frame;
        in_frame = 1'b0;
        fork
            forever begin
                @(posedge vifs.rx_b.clk);
                if (vifs.rx_b.tvalid && vifs.rx_b.tlast) t_rx = longint'($time);
            end
            forever begin
                @(posedge vifs.tx_b.clk);
                if (vifs.tx_b.tvalid && vifs.tx_b.tready) begin
                    if (!in_frame && armed) begin
                        t_ack = longint'($time);
                        armed = 1'b0;
                    end
                    in_frame = !vifs.tx_b.tlast;
                end
            end
        join_none
    endtask

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        omr_ref_msg  m;
        int unsigned n;
        real         worst;
        real         best;
        real         sum;
        int unsigned got;
        n   = plusarg_int("samples", 8);
        got = 0;
        e.mem_a.set_latency(20, 0, 10, 0);
        e.mem_b.set_latency(20, 0, 10, 0);
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 0, 8, cq);
        q = e.new_pair(4, 6, `OMR_MTU_1024);
        e.create_pair(q);
        monitor();
        w = e.make_write(q, 64, 1, 1'b0);
        e.post_write(q, w, m);
        e.wait_done();
        worst = 0.0;
        best  = 1.0e9;
        sum   = 0.0;
        for (int unsigned i = 0; i < n; i++) begin
            real c;
            w     = e.make_write(q, 64, 1, 1'b0);
            armed = 1'b1;
            e.post_write(q, w, m);
            e.wait_done();
            if (armed) begin
                omr_log::error("LAT", "no ACK frame from B");
                continue;
            end
            c = real'(t_ack - t_rx) / CORE_PS;
            got++;
            omr_log::info("LAT", $sformatf("last RX beat to ACK first beat %0.1f cycles", c));
            sum += c;
            if (c > worst) worst = c;
            if (c < best) best = c;
        end
        void'(measure_target(
            "lat_ack",
            worst,
            "cycles",
            "<=",
            60.0,
            got,
            n,
            $sformatf(
                "worst of %0d; best %0.1f, mean %0.1f",
                got,
                best,
                (got != 0) ? sum / real'(got) : 0.0)
        ));
    endtask
endclass
