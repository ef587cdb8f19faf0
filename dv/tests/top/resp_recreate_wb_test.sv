// resp_recreate_wb: the responder's context write-back of a packet of a QP's earlier life, by
// injection into instance B (rx_inject_err_test). Rule: Data structures document, QP context:
// firmware creates a QP by writing the whole line (word 10: epsn as agreed with the peer, rmsn
// and rq_ci 0; word 12 zero), then word 0 with ready-to-send; Transport document, Refused
// requests: after the re-creation traffic is served from the new epsn with no message open. So
// no write of the earlier life may reach words 10 and 12 of the new one.
// Scenario: memory read latency 300 cycles (a Send's receive-WQE fetch waits that long). For
// each of 12 delays d = 0, 40, .. 440 cycles a Go-Back-N QP of MTU 256 (QPN 20 + i) at epsn
// 0x000100 posts one receive WQE, the peer sends a 64-byte SEND_ONLY at 0x000100, and d cycles
// after its last beat firmware writes word 0 with the reset state and creates the QP again (new
// rings, epsn 0x001000). 2,000 cycles later words 10 and 12 (debug window) must equal the line
// firmware wrote, and the peer's 64-byte WRITE_ONLY at 0x001000 must be answered with an ACK
// (syndrome 0) with PSN 0x001000.
class resp_recreate_wb_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned N_DELAYS = 12;
    localparam int unsigned DELAY_STEP = 40;
    localparam bit [23:0] OLD_EPSN = 24'h00_0100;
    localparam bit [23:0] NEW_EPSN = 24'h00_1000;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_recreate_wb", vifs, 2000000);
    endfunction

    static function string w10_str(bit [63:0] w);
        return
            $sformatf("0x%016h (epsn 0x%06h rmsn %0d rq_ci %0d)", w, w[23:0], w[47:24], w[63:48]);
    endfunction

    static function string w12_str(bit [63:0] w);
        return $sformatf(
            "0x%016h (ack_pend %0d msg_state %0d rwqe_valid %0d rsp_err %0d)",
            w,
            w[7:0],
            w[10:9],
            w[12],
            w[17]
        );
    endfunction

    // One delay: the earlier life's Send, the re-creation d cycles after it, the checks.
    task one(int unsigned i, output bit bad);
        omr_fw_qp                         q;
        bit              [`OMR_CTX_W-1:0] line;
        bit              [`OMR_CTX_W-1:0] fw_line;
        bit              [          63:0] w10;
        bit              [          63:0] w12;
        bit              [          63:0] fw10;
        bit              [          63:0] fw12;
        longint unsigned                  a;
        string                            what;
        string                            ans;
        int unsigned                      d;
        int unsigned                      qpn;
        int                               k;
        int                               from;
        d = DELAY_STEP * i;
        qpn = 20 + i;
        bad = 1'b0;
        what =
            $sformatf("QP %0d created again %0d cycles after its earlier life's SEND_ONLY", qpn, d);
        make_qp(qpn, 1'b0, `OMR_MTU_256, OLD_EPSN, q);
        allow(64'h0000_0300_0000, 64);
        post_recv(q);
        e.wait_cycles(600);
        send(req(q, `OMR_OP_SEND_ONLY, OLD_EPSN, 64, 0, 64, int'(i)));
        e.wait_cycles(d);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        make_qp(qpn, 1'b0, `OMR_MTU_256, NEW_EPSN, q);
        fw_line = q.ctx_line(`OMR_QPS_RTS);
        fw10    = fw_line[`OMR_CTX_EPSN_LSB+:64];
        fw12    = fw_line[`OMR_CTX_ACK_PEND_LSB+:64];
        e.wait_cycles(2000);
        e.fw_b.read_ctx(qpn, line);
        w10 = line[`OMR_CTX_EPSN_LSB+:64];
        w12 = line[`OMR_CTX_ACK_PEND_LSB+:64];
        omr_log::info("RECREATE_WB", {what, ": word 10 ", w10_str(w10), ", word 12 ", w12_str(w12)
                      });
        if (w10 != fw10) begin
            bad = 1'b1;
            omr_log::error(
                "RECREATE_WB", {
                what, ": context word 10 ", w10_str(w10), ", firmware wrote ", w10_str(fw10)});
        end
        if (w12 != fw12) begin
            bad = 1'b1;
            omr_log::error(
                "RECREATE_WB", {
                what, ": context word 12 ", w12_str(w12), ", firmware wrote ", w12_str(fw12)});
        end
        // the new life's first packet: its first answer, whatever its syndrome
        a = new_buf(64);
        allow(a, 64);
        from = got.size();
        send(req(q, `OMR_OP_WRITE_ONLY, NEW_EPSN, 64, a, 64, int'(i)));
        wait_resp(q, 8'h00, 3000, k, 8'h00, from);
        if (k < 0 || got[k].synd != 8'h00 || got[k].psn != NEW_EPSN) begin
            bad = 1'b1;
            ans = (k < 0) ? "nothing" : got[k].convert2string();
            omr_log::error("RECREATE_WB", {
                           what,
                           $sformatf(": its WRITE_ONLY at the new epsn 0x%06h answered ", NEW_EPSN),
                           ans,
                           $sformatf(", expected an ACK with PSN 0x%06h", NEW_EPSN)
                           });
        end
    endtask

    virtual task body();
        int unsigned n_bad;
        bit          bad;
        setup();
        start_collect();
        e.mem_b.set_latency(300, 0, 10, 0);
        n_bad = 0;
        for (int unsigned i = 0; i < N_DELAYS; i++) begin
            one(i, bad);
            if (bad) n_bad++;
        end
        omr_log::info(
            "RECREATE_WB", $sformatf(
            "%0d of %0d delays left the new life with a wrong context or answer", n_bad, N_DELAYS));
    endtask
endclass
