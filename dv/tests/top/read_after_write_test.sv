// read_after_write: an RDMA Read right behind a Write of the same bytes on one QP, by injection
// into instance B (rx_inject_err_test). A QP's requests are executed in PSN order (Transport,
// "PSN arithmetic", "Acknowledgement"), so a Read returns the bytes of every Write of its QP
// before it. B's memory model answers each write +wr_lat (600) to +wr_lat + 300 cycles after
// its data and makes the write visible only at its response, as AXI4 allows. On a QP of MTU
// 1,024 the peer sends +n times (6) a Write of 1 to 3 KB into a buffer of B (filled with other
// bytes before) and, at the next PSN right behind it, a Read of the same bytes: every Read
// response packet must carry the Write's bytes (its PSN, opcode and length checked too).
class read_after_write_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 1024;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_after_write", vifs, 2000000);
    endfunction

    virtual task body();
        omr_fw_qp           q;
        bit          [23:0] psn;
        int unsigned        n_bad;
        int unsigned        n_pkts;
        setup();
        start_collect();
        e.mem_b.set_latency(20, 0, plusarg_int("wr_lat", 600), 300);
        e.mem_b.wr_visible_at_resp = 1'b1;
        make_qp(16, 1'b0, `OMR_MTU_1024, 24'h00_0100, q);
        psn    = q.init_epsn;
        n_bad  = 0;
        n_pkts = 0;
        for (int k = 0; k < plusarg_int("n", 6); k++) begin
            longint unsigned a;
            int unsigned     len;
            int unsigned     nw;
            int unsigned     nr;
            int              from;
            int unsigned     t;
            int              seed;
            len  = rng.range(1024, 3072);
            seed = 17 * k + 1;
            a    = new_buf(len);
            allow(a, len);
            e.fw_b.fill_random(a, len);
            nw   = (len + MTU - 1) / MTU;
            nr   = nw;
            from = got.size();
            queue_msg(q, 1'b0, psn, len, MTU, a, seed);
            e.mac_b.send(req(q, `OMR_OP_READ_REQ, psn + 24'(nw), 0, a, len, 0, 1'b1));
            // the Read's responses: PSNs psn + nw .. psn + nw + nr - 1
            for (int unsigned i = 0; i < nr; i++) begin
                int idx;
                idx = -1;
                t   = 0;
                while (idx < 0 && t < 8000) begin
                    for (int j = from; j < got.size() && idx < 0; j++)
                    if (got[j].ok && got[j].is_read_resp() && got[j].psn == psn + 24'(nw + i))
                        idx = j;
                    if (idx < 0) begin
                        e.wait_cycles(16);
                        t += 16;
                    end
                end
                if (idx < 0) begin
                    omr_log::error("RAW_READ", $sformatf(
                                   "Read %0d (%0d bytes at PSN 0x%06h): no response packet %0d",
                                   k,
                                   len,
                                   psn + 24'(nw),
                                   i
                                   ));
                    return;
                end
                begin
                    omr_wire_pkt w;
                    int unsigned plen;
                    int unsigned bad;
                    int          first_bad;
                    w    = got[idx];
                    plen = (i + 1 < nr) ? MTU : len - i * MTU;
                    if (w.payload_len != plen) begin
                        omr_log::error("RAW_READ", $sformatf(
                                       "Read %0d response %0d: %0d bytes, expected %0d: %s",
                                       k,
                                       i,
                                       w.payload_len,
                                       plen,
                                       w.convert2string()
                                       ));
                        continue;
                    end
                    bad       = 0;
                    first_bad = -1;
                    for (int unsigned b = 0; b < plen; b++)
                    if (got_f[idx].data[w.payload_off+b] != pat(i * MTU + b, seed)) begin
                        if (first_bad < 0) first_bad = int'(b);
                        bad++;
                    end
                    n_pkts++;
                    if (bad != 0) begin
                        n_bad++;
                        omr_log::error("RAW_STALE", $sformatf(
                                       "Read %0d response %0d (PSN 0x%06h): %0d of %0d bytes are not the Write's just before it in PSN order (first at byte %0d: 0x%02h, the Write's 0x%02h): the Read was served before the Write's data was written",
                                       k,
                                       i,
                                       w.psn,
                                       bad,
                                       plen,
                                       i * MTU + first_bad,
                                       got_f[idx].data[w.payload_off+first_bad],
                                       pat(
                                           i * MTU + first_bad, seed
                                       )
                                       ));
                    end
                end
            end
            psn += 24'(nw + nr);
        end
        omr_log::info("TEST", $sformatf(
                      "%0d Read response packets checked, %0d with stale bytes", n_pkts, n_bad));
    endtask
endclass
