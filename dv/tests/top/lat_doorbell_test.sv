// lat_doorbell: doorbell to first TX beat, in core_clk cycles, with the QP's context cached
// (a warm-up Write first) and fixed memory latency (+rd_lat, 20 cycles from AR to the first R
// beat), MAC always ready, AXI4-Lite without delays. The doorbell time is the later of the AW
// and W handshakes of the SQ doorbell write (paired per write); the TX time is the first beat
// of the next frame on A's TX stream. Target (requirements, Targets): at most 40 cycles plus
// one memory read latency with descriptor and context hits. The descriptor cache learns of a
// WQE only from the segmenter's request after the doorbell (Architecture, "Work-queue model",
// steps 5-6), so a doorbell always refills its WQE: the target is applied to a zero-length
// Write, whose path has exactly one memory read (that refill) and no payload gather. The
// 64-byte Write (refill and gather: two reads) is printed for information. The target is
// judged on the worst of +samples (6) zero-length Writes, each of which must be measured.
class lat_doorbell_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    longint unsigned t_db;  // completion of the SQ doorbell write (later of AW and W)
    longint unsigned t_tx;
    bit armed;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("lat_doorbell", vifs, 2000000);
    endfunction

    // The AXI4-Lite driver runs one write at a time, so the W handshake of a write belongs to
    // the AW handshake of the same write, in either order; a write is complete when both were
    // seen, and it is the doorbell when its address is the SQ doorbell of a QP page.
    task monitor();
        bit in_frame;
        in_frame = 1'b0;
        fork
            begin
                bit              aw_seen;
                bit              w_seen;
                bit              is_db;
                longint unsigned t_aw;
                longint unsigned t_w;
                aw_seen = 1'b0;
                w_seen  = 1'b0;
                is_db   = 1'b0;
                forever begin
                    @(posedge vifs.axil_a.clk);
                    if (vifs.axil_a.awvalid && vifs.axil_a.awready) begin
                        aw_seen = 1'b1;
                        t_aw = longint'($time);
                        is_db   = vifs.axil_a.awaddr[31:26] == 6'd1 &&
                            vifs.axil_a.awaddr[11:0] == 12'h0;
                    end
                    if (vifs.axil_a.wvalid && vifs.axil_a.wready) begin
                        w_seen = 1'b1;
                        t_w    = longint'($time);
                    end
                    if (aw_seen && w_seen) begin
                        if (is_db) t_db = (t_aw > t_w) ? t_aw : t_w;
                        aw_seen = 1'b0;
                        w_seen  = 1'b0;
                    end
                end
            end
            forever begin
                @(posedge vifs.tx_a.clk);
                if (vifs.tx_a.tvalid && vifs.tx_a.tready) begin
                    if (!in_frame && armed) begin
                        t_tx  = longint'($time);
                        armed = 1'b0;
                    end
                    in_frame = !vifs.tx_a.tlast;
                end
            end
        join_none
    endtask

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        omr_ref_msg  m;
        int unsigned rd_lat;
        int unsigned n;
        real         worst  [2];
        real         best   [2];
        int unsigned got    [2];
        got    = '{0, 0};
        rd_lat = plusarg_int("rd_lat", 20);
        n      = plusarg_int("samples", 6);
        e.mem_a.set_latency(rd_lat, 0, 10, 0);
        e.mem_b.set_latency(rd_lat, 0, 10, 0);
        e.axil_a.max_delay  = 0;
        e.axil_a.bready_pct = 100;
        e.axil_a.rready_pct = 100;
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 0, 8, cq);
        q = e.new_pair(7, 9, `OMR_MTU_4096);
        e.create_pair(q);
        monitor();
        w = e.make_write(q, 64, 1, 1'b0);
        e.post_write(q, w, m);
        e.wait_done();
        worst = '{0.0, 0.0};
        best  = '{1.0e9, 1.0e9};
        for (int unsigned i = 0; i < 2 * n; i++) begin
            int unsigned v;
            real         c;
            v = i % 2;
            w = e.make_write(q, (v == 0) ? 0 : 64, 1, 1'b0);
            e.post_write(q, w, m, 1'b0);
            e.wait_cycles(100);
            armed = 1'b1;
            e.ring(q);
            e.wait_done();
            if (armed) begin
                omr_log::error("LAT", "no TX frame after the doorbell");
                continue;
            end
            c = (t_tx > t_db) ? real'(t_tx - t_db) / CORE_PS : -1.0;
            if (c < 0.0) omr_log::error("LAT", "first TX beat before the doorbell write");
            else got[v]++;
            omr_log::info(
                "LAT", $sformatf(
                "%0d-byte Write: doorbell to first TX beat %0.1f cycles", (v == 0) ? 0 : 64, c));
            if (c > worst[v]) worst[v] = c;
            if (c < best[v]) best[v] = c;
        end
        void'(measure_target(
            "lat_doorbell_0B",
            worst[0],
            "cycles",
            "<=",
            40.0 + real'(rd_lat),
            got[0],
            n,
            $sformatf(
                "worst of %0d; best %0.1f; 40 + read latency %0d", got[0], best[0], rd_lat)
        ));
        omr_log::info("LAT", $sformatf(
                      "lat_doorbell_64B: worst %0.2f cycles of %0d (no target: refill and gather, two reads of %0d cycles; best %0.1f)",
                      worst[1],
                      got[1],
                      rd_lat,
                      best[1]
                      ));
    endtask
endclass
