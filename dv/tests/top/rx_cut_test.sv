// rx_cut: RX frames of instance B cut by its MAC-side reset after a few beats, by injection
// (rx_inject_err_test), against the Transport document ("A frame cut by a reset": what arrived
// of the frame is dropped as MAC_ERR, one drop; the MAC starts a new frame after its reset) and
// the requirements (a reason recorded for every drop). For k = 1, 2, 3 (+beats=k1,k2,...: the
// beats taken before the cut), +rounds times each (2): a WRITE_ONLY frame of one MTU (the
// configuration's largest) is injected and mac_rst is asserted for 8 to 12 mac_clk cycles from
// the edge that would take its beat k + 1 (the MAC model stops the frame there). Expected after
// each cut: RX_DROP_TOTAL one more, RX_DROP_LAST reason MAC_ERR, nothing placed, and the QP's
// next Write at the same PSN accepted (ACK).
class rx_cut_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = (CONFIG == `OMR_CFG_BOOT_25G) ? 1024 : 4096;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rx_cut", vifs, 2000000);
    endfunction

    // Assert mac_rst of B for n mac_clk cycles from the edge that would take beat k + 1 of the
    // next frame (k beats taken); started while B's RX line is idle.
    task cut_at(int unsigned k, int unsigned n);
        // the RX stream has no tready: the beat on the stream at a falling edge (the source's
        // index, as its first beat may start after a falling edge) is taken at the next rising
        // edge, which the reset then meets
        do @(negedge vifs.rx_b.clk); while (e.mac_b.rx.cur_beat != int'(k));
        vifs.mac_b.rst_req <= 1'b1;
        repeat (n) @(posedge vifs.mac_b.clk);
        vifs.mac_b.rst_req <= 1'b0;
    endtask

    virtual task body();
        omr_fw_qp    q;
        int unsigned ks     [$];
        string       s;
        int unsigned n_cuts;
        setup();
        start_collect();
        e.mac_b.rx.abort_on_reset = 1'b1;
        if ($value$plusargs("beats=%s", s)) begin
            int unsigned v;
            v = 0;
            for (int i = 0; i <= s.len(); i++) begin
                if (i == s.len() || s[i] == ",") begin
                    ks.push_back(v);
                    v = 0;
                end else begin
                    v = v * 10 + int'(s[i] - "0");
                end
            end
        end else begin
            ks = {1, 2, 3};
        end
        make_qp(11, 1'b0, (CONFIG == `OMR_CFG_BOOT_25G) ? `OMR_MTU_1024 : `OMR_MTU_4096,
                24'h00_0400, q);
        n_cuts = 0;
        for (int r = 0; r < plusarg_int("rounds", 2); r++) begin
            foreach (ks[j]) begin
                longint unsigned a;
                longint unsigned c0;
                int              from;
                int              idx;
                int unsigned     n;
                n  = rng.range(8, 12);
                a  = new_buf(MTU);
                c0 = e.mac_b.rx.n_cut_frames;
                fork
                    cut_at(ks[j], n);
                join_none
                send(req(q, `OMR_OP_WRITE_ONLY, q.init_epsn, MTU, a, MTU, 3));
                e.wait_cycles(64);
                if (e.mac_b.rx.n_cut_frames == c0) begin
                    omr_log::error("RULE_EFFECT", $sformatf(
                                   "the reset after %0d beats did not cut the frame", ks[j]));
                    continue;
                end
                n_cuts++;
                expect_drop($sformatf("frame cut by mac_rst (%0d cycles) after %0d beats", n, ks[j]
                            ), 1, `OMR_DROP_MAC_ERR);
                unwritten($sformatf("frame cut after %0d beats", ks[j]), a, MTU);
                // the next frame is served: the same PSN, as the cut one was dropped
                a = new_buf(64);
                allow(a, 64);
                from = got.size();
                send(req(q, `OMR_OP_WRITE_ONLY, q.init_epsn, 64, a, 64, 4));
                wait_resp(q, 8'h00, 3000, idx, 8'hFF, from);
                if (idx < 0 || got[idx].psn != q.init_epsn)
                    omr_log::error("RX_CUT", $sformatf(
                                   "Write after the cut after %0d beats: no ACK with PSN 0x%06h",
                                   ks[j],
                                   q.init_epsn
                                   ));
                else placed("Write after the cut", a, 64, 4);
                q.init_epsn++;
                e.wait_cycles(200);
            end
        end
        omr_log::info("TEST", $sformatf("%0d frames cut", n_cuts));
    endtask
endclass
