// write_backpressure: random Writes and Writes with immediate (as write_random, fewer and
// shorter) with backpressure and latency on every interface: AXI4 memories with random read and
// write latency, read data and write responses reordered across IDs, ready low and valid gaps
// on every channel; MAC TX tready random (+tx_ready_pct); RX beats with idle gaps; AXI4-Lite
// responses accepted at random. Plusargs: +qps, +msgs, +max_len, +tx_ready_pct, +mem_ready_pct.
class write_backpressure_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_backpressure", vifs, 20000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps       [$];
        omr_fw_qp    req       [$];
        int unsigned ready_pct;
        ready_pct = plusarg_int("mem_ready_pct", 60);
        e.mem_a.set_latency(30, 120, 10, 80);
        e.mem_b.set_latency(30, 120, 10, 80);
        e.mem_a.set_backpressure(ready_pct, 25);
        e.mem_b.set_backpressure(ready_pct, 25);
        e.mem_a.rd_reorder   = 1'b1;
        e.mem_b.rd_reorder   = 1'b1;
        e.mem_a.wr_reorder   = 1'b1;
        e.mem_b.wr_reorder   = 1'b1;
        e.mac_a.tx.pace      = OMR_PACE_RANDOM;
        e.mac_b.tx.pace      = OMR_PACE_RANDOM;
        e.mac_a.tx.ready_pct = plusarg_int("tx_ready_pct", 40);
        e.mac_b.tx.ready_pct = plusarg_int("tx_ready_pct", 40);
        e.mac_a.rx.gap_pct   = 20;
        e.mac_b.rx.gap_pct   = 20;
        e.axil_a.bready_pct  = 50;
        e.axil_b.rready_pct  = 50;
        e.axil_a.max_delay   = 6;
        e.axil_b.max_delay   = 6;
        e.bring_up();
        for (int c = 0; c < 2; c++) begin
            e.create_cq("A", c, 12, cq);
            e.create_cq("B", c + 2, 12, cq);
        end
        // QPNs within the configuration's QP count (64 in boot-25g)
        if (e.num_qp > 256) make_pairs(plusarg_int("qps", 8), 100, 200, 0, 2, qps);
        else make_pairs(plusarg_int("qps", 8), 20, 40, 0, 2, qps);
        foreach (qps[i]) begin
            req.push_back(qps[i]);
            if (i % 2 == 1) req.push_back(qps[i].peer);
        end
        random_traffic(req, plusarg_int("msgs", 80), plusarg_int("max_len", 32768), e.max_sge, 32);
        e.wait_done();
    endtask
endclass
