// resp_recreate_serr: a scatter write error of a QP's earlier life whose write response arrives
// after firmware created the QP again, by injection into instance B (rx_inject_err_test). Rule:
// Transport document, Scatter write errors: the error ends the QP's service until firmware
// re-creates the QP; Refused requests: after the re-creation traffic is served from the new
// epsn; Data structures document, QP context: the new life starts from the line firmware wrote
// (ready-to-send, rsp_err 0). So the earlier life's error must neither move the new life to
// the error state nor be answered with a NAK, and the new life's first Write is acknowledged.
// Scenario: memory write latency 600 cycles; a Go-Back-N QP of MTU 256 (QPN 40) at epsn
// 0x000100; the peer's 64-byte WRITE_ONLY at 0x000100 to a buffer whose writes answer SLVERR;
// 100 cycles after its last beat firmware writes word 0 with the reset state and creates the
// QP again (new rings, epsn 0x001000). The run checks that the SLVERR response came after the
// re-creation ended (else the case was not reached). 2,000 cycles later the QP must be
// ready-to-send with rsp_err 0, B must have sent no NAK to the QP's peer since the re-creation
// began, and the peer's 64-byte WRITE_ONLY at 0x001000 must be answered with an ACK (syndrome
// 0) with PSN 0x001000.
class resp_recreate_serr_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned QPN = 40;
    localparam bit [23:0] OLD_EPSN = 24'h00_0100;
    localparam bit [23:0] NEW_EPSN = 24'h00_1000;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_recreate_serr", vifs, 2000000);
    endfunction

    // The cycle of the last error response among the write bursts in mbx that touch [lo, hi];
    // 0 when none.
    static function longint unsigned err_cycle(mailbox#(omr_axi_burst) mbx, longint unsigned lo,
                                               longint unsigned hi);
        omr_axi_burst    b;
        longint unsigned t;
        t = 0;
        while (mbx.num() > 0) begin
            void'(mbx.try_get(b));
            if (b.resp != `OMR_AXI_RESP_OKAY && b.addr <= hi && b.last_addr() >= lo)
                t = b.done_cycle;
        end
        return t;
    endfunction

    virtual task body();
        mailbox #(omr_axi_burst)       wr_done;
        omr_fw_qp                      q;
        longint unsigned               a;
        longint unsigned               a2;
        longint unsigned               t_reset;
        longint unsigned               t_rts;
        longint unsigned               t_err;
        string                         what;
        string                         ans;
        bit                      [2:0] st;
        bit                            rerr;
        int                            k;
        int                            from;
        int                            from_reset;
        what = $sformatf("QP %0d created again", QPN);
        setup();
        start_collect();
        wr_done = new();
        e.mem_b.subscribe_writes(wr_done);
        e.mem_b.set_latency(20, 0, 600, 0);
        make_qp(QPN, 1'b0, `OMR_MTU_256, OLD_EPSN, q);
        a = new_buf(64);
        allow(a, 64);
        e.mem_b.add_error_range(a, a + 63, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
        send(req(q, `OMR_OP_WRITE_ONLY, OLD_EPSN, 64, a, 64, 1));
        e.wait_cycles(100);
        from_reset = got.size();
        t_reset    = e.mem_b.cycle;
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        make_qp(QPN, 1'b0, `OMR_MTU_256, NEW_EPSN, q);
        t_rts = e.mem_b.cycle;
        omr_log::info("RECREATE_SERR", $sformatf(
                      "%s (epsn 0x%06h) from cycle %0d to %0d", what, NEW_EPSN, t_reset, t_rts));
        e.wait_cycles(2000);
        // the earlier life's failed write: its response must come after the re-creation
        t_err = err_cycle(wr_done, a, a + 63);
        if (t_err <= t_rts)
            omr_log::error("RECREATE_SERR", $sformatf(
                           "case not reached: %s by cycle %0d, its SLVERR write response at %0d",
                           what,
                           t_rts,
                           t_err
                           ));
        else
            omr_log::info("RECREATE_SERR", $sformatf(
                          "earlier life's SLVERR write response at cycle %0d", t_err));
        drain_events();
        qp_status(q, st, rerr);
        omr_log::info("RECREATE_SERR", $sformatf(
                      "%s: state %0d rsp_err %0d after the error response", what, st, rerr));
        if (st != `OMR_QPS_RTS || rerr)
            omr_log::error("RECREATE_SERR", $sformatf(
                           "%s: state %0d rsp_err %0d after its earlier life's %s (%0d), rsp_err 0",
                           what,
                           st,
                           rerr,
                           "scatter write error, expected ready-to-send",
                           (`OMR_QPS_RTS)
                           ));
        k = find_resp(q, 8'h60, 8'hE0, from_reset);
        if (k >= 0)
            omr_log::error(
                "RECREATE_SERR", {
                what, ": B sent a NAK after the re-creation began: ", got[k].convert2string()});
        a2 = new_buf(64);
        allow(a2, 64);
        from = got.size();
        send(req(q, `OMR_OP_WRITE_ONLY, NEW_EPSN, 64, a2, 64, 2));
        // its first answer, whatever its syndrome
        wait_resp(q, 8'h00, 3000, k, 8'h00, from);
        if (k < 0 || got[k].synd != 8'h00 || got[k].psn != NEW_EPSN) begin
            ans = (k < 0) ? "nothing" : got[k].convert2string();
            omr_log::error("RECREATE_SERR", {
                           what,
                           $sformatf(": its WRITE_ONLY at the new epsn 0x%06h answered ", NEW_EPSN),
                           ans,
                           $sformatf(", expected an ACK with PSN 0x%06h", NEW_EPSN)
                           });
        end
    endtask
endclass
