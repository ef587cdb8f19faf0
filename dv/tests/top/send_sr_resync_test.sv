// send_sr_resync: Send packets past the receive buffer while the open message is
// resynchronizing, by injection into instance B (rx_inject_err_test), against the Transport
// document ("Send and receive WQEs": byte o of a Send goes to byte o of the receive buffer, SGEs
// 0 to nsge - 1; "Open message") and the requirements (Memory protection: a peer's packets never
// write outside the buffers it was given). One selective-repeat QP of MTU 256; a receive WQE of
// one 512-byte SGE with four more receive WQEs behind it in the ring. The peer sends, 150 cycles
// apart: SEND_FIRST at e (message length 512); WRITE_ONLY at e + 2 into a valid buffer (placed
// out of order); SEND_MIDDLE at e + 1 with offset 256 (fills the gap: the message state becomes
// resynchronizing); SEND_MIDDLE at e + 3, e + 4 and e + 5 with offsets 512, 768 and 1,024
// (beyond the message length and the buffer). Nothing may be written but the receive buffer's
// 512 bytes and the Write's 256 (the scoreboard flags any other write; the test checks the later
// receive WQEs' buffers and the guard bytes around the receive buffer), whatever the packets
// of the last step get (refusal or drop).
class send_sr_resync_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned MTU = 256;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("send_sr_resync", vifs, 2000000);
    endfunction

    virtual task body();
        omr_fw_qp               q;
        longint unsigned        rbuf;
        longint unsigned        others[$];
        longint unsigned        wbuf;
        bit              [23:0] ep;
        int                     idx;
        setup();
        start_collect();
        make_qp(12, 1'b1, `OMR_MTU_256, 24'h12_3400, q);
        ep = q.init_epsn;
        post_recv_len(q, 2 * MTU, rbuf, 64'h5E5D);
        allow(rbuf, 2 * MTU);
        for (int i = 0; i < 4; i++) begin
            longint unsigned a;
            post_recv_len(q, 2 * MTU, a, 64'h100 + 64'(i));
            others.push_back(a);
        end
        wbuf = new_buf(MTU);
        allow(wbuf, MTU);
        e.wait_cycles(500);
        send(req(q, `OMR_OP_SEND_FIRST, ep, MTU, 0, 2 * MTU, 21));
        e.wait_cycles(150);
        wait_resp(q, 8'h00, 2000, idx);
        if (idx < 0) begin
            omr_log::error("RESYNC_SETUP",
                           "SEND_FIRST at e not acknowledged: the case is not reached");
            return;
        end
        send(req(q, `OMR_OP_WRITE_ONLY, ep + 24'd2, MTU, wbuf, MTU, 7));
        e.wait_cycles(150);
        send(req(q, `OMR_OP_SEND_MIDDLE, ep + 24'd1, MTU, MTU, 2 * MTU, 21 + 13 * MTU));
        e.wait_cycles(150);
        for (int unsigned k = 0; k < 3; k++) begin
            send(req(
                 q,
                 `OMR_OP_SEND_MIDDLE,
                 ep + 24'd3 + 24'(k),
                 MTU,
                 64'((2 + k) * MTU),
                 2 * MTU,
                 int'(21 + 13 * (2 + k) * MTU)
                 ));
            e.wait_cycles(150);
        end
        e.wait_cycles(2000);
        placed("the Write placed out of order", wbuf, MTU, 7);
        placed("the Send's first 512 bytes", rbuf, 2 * MTU, 21);
        foreach (others[i])
            unwritten($sformatf(
                      "receive WQE %0d behind the bound one (Send packets past the message length and the buffer while resynchronizing)",
                      i + 1
                      ), others[i], 2 * MTU);
    endtask
endclass
