// resp_recreate_psn: the PSN check of a QP created again with a new epsn, by injection into
// instance B (rx_inject_err_test), against the Data structures document (QP context: a QP may be
// created again through the QP command with a new epsn) and the Transport document ("PSN
// arithmetic", "Acknowledgement", "Refused requests": traffic is then served from the new
// epsn). On a Go-Back-N QP and a selective-repeat QP of MTU 256, three Writes are accepted;
// firmware creates the QP again with an epsn e' ahead of the old one; the peer sends a Write at
// e' + 2 (sequence-error NAK with PSN e'), then e' and e' + 1 (each acknowledged with its PSN
// under Go-Back-N; under selective repeat the out-of-order packet is placed and e' + 1 is
// acknowledged with PSN e' + 2), and under Go-Back-N e' + 2 again (acknowledged). The
// responder's bound checkers must follow the rewritten context (no assertion).
class resp_recreate_psn_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 256;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_recreate_psn", vifs, 2000000);
    endfunction

    // A 64-byte WRITE_ONLY at psn; the response expected: syndrome synd with PSN rpsn.
    task write_at(string what, omr_fw_qp q, bit [23:0] psn, bit [7:0] synd, bit [23:0] rpsn,
                  bit placed_ok);
        longint unsigned a;
        int              from;
        int              idx;
        a = new_buf(64);
        if (placed_ok) allow(a, 64);
        from = got.size();
        send(req(q, `OMR_OP_WRITE_ONLY, psn, 64, a, 64, int'(psn)));
        wait_resp(q, synd, 3000, idx, 8'hFF, from);
        if (idx < 0 || got[idx].psn != rpsn)
            omr_log::error("RECREATE_PSN", $sformatf(
                           "%s: QP %0d Write at PSN 0x%06h: expected syndrome 0x%02h with PSN 0x%06h, got %s",
                           what,
                           q.qpn,
                           psn,
                           synd,
                           rpsn,
                           (idx < 0) ? ((got.size() > from) ? got[from].convert2string() : "nothing") :
                                       got[idx].convert2string()
                           ));
        if (placed_ok) placed(what, a, 64, int'(psn));
        else unwritten(what, a, 64);
    endtask

    task one(int unsigned qpn, bit sr);
        omr_fw_qp        q;
        bit       [23:0] ep;
        string           m;
        m = sr ? "selective repeat" : "Go-Back-N";
        make_qp(qpn, sr, `OMR_MTU_256, 24'h00_0100, q);
        for (int i = 0; i < 3; i++)
            write_at({m, ": before"}, q, 24'h00_0100 + 24'(i), 8'h00, 24'h00_0100 + 24'(i), 1'b1);
        ep = 24'h00_1000;
        make_qp(qpn, sr, `OMR_MTU_256, ep, q);
        write_at({m, ": created again, out of sequence"}, q, ep + 24'd2, 8'h60, ep, sr);
        write_at({m, ": created again, at e"}, q, ep, 8'h00, ep, 1'b1);
        write_at({m, ": created again, at e + 1"}, q, ep + 24'd1, 8'h00,
                 sr ? ep + 24'd2 : ep + 24'd1, 1'b1);
        if (!sr)
            write_at({m, ": created again, e + 2 again"}, q, ep + 24'd2, 8'h00, ep + 24'd2, 1'b1);
    endtask

    virtual task body();
        setup();
        start_collect();
        one(18, 1'b0);
        one(19, 1'b1);
    endtask
endclass
