// sr_rnr_resend: under selective repeat, the packets the responder discarded behind an RNR NAK
// must be sent again after the RNR wait, not each after its own retransmit timeout
// (requirements, "Transport": RNR NAK with retry; per-QP Go-Back-N or selective repeat;
// Transport, "Acknowledgement": packets behind an RNR NAK are discarded). One pair A.8 to B.24,
// selective repeat (+sr=0: Go-Back-N), MTU 256, timeout code 12 at RETX_TICK 32 (2^11 ticks,
// 65,536 cycles), B's min_rnr code 0 (4 ticks, 128 cycles). One Send of 3 x 256 + 10 bytes
// (four packets) is posted with no receive WQE on B: B answers its first packet with an RNR NAK
// and discards the rest; the test posts the receive WQE once it has seen that RNR NAK. Expected:
// the Send completes (both CQEs, scoreboard against the model) within +done_cycles (20,000) of
// the receive WQE's post, well inside one retransmit timeout.
class sr_rnr_resend_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam bit [31:0] REG_RETX_TICK = 32'h0000_0068;  // Registers document, RETX_TICK

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("sr_rnr_resend", vifs, 1000000);
        e.enable_recv();
        e.enable_retx();
    endfunction

    function int unsigned n_rnr_seen(string k);
        int unsigned n;
        n = 0;
        if (e.sb.obs_resp.exists(k))
            foreach (e.sb.obs_resp[k][i])
            if (e.sb.obs_resp[k][i].synd[7:5] == `OMR_SYND_KIND_RNR) n++;
        return n;
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        omr_fw_wqe   w;
        omr_fw_wqe   rw;
        omr_ref_msg  m;
        int unsigned t;
        int unsigned limit;
        int unsigned len;
        limit = plusarg_int("done_cycles", 20000);
        e.bring_up();
        e.fw_a.wr(REG_RETX_TICK, 32'd32);
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 1, 8, cq);
        q              = e.new_pair(8, 24, `OMR_MTU_256, plusarg_int("sr", 1) != 0);
        q.scq          = 0;
        q.rcq          = 0;
        q.peer.scq     = 1;
        q.peer.rcq     = 1;
        q.timeout      = 5'd12;
        q.peer.timeout = 5'd12;
        q.rnr_limit    = 3'd7;
        q.peer.min_rnr = 5'd0;
        e.create_pair(q);
        len        = 3 * 256 + 10;
        w          = e.make_write(q, len, 2, 1'b0);
        w.opcode   = `OMR_WQE_OP_SEND;
        w.signaled = 1'b1;
        e.post_write(q, w, m, 1'b1, 1'b1);
        t = 0;
        while (n_rnr_seen(
            "B.24"
        ) == 0 && t < 20000) begin
            e.wait_cycles(16);
            t += 16;
        end
        if (n_rnr_seen("B.24") == 0) begin
            omr_log::error("SR_RNR_NOT_REACHED", $sformatf("no RNR NAK from B.24 in %0d cycles", t
                           ));
            final_check();
            finish();
            return;
        end
        e.wait_cycles(20);
        e.post_recv_buf(q.peer, len + 16, 1, rw);
        t = 0;
        while (!m.complete() && t < limit) begin
            e.wait_cycles(32);
            t += 32;
        end
        if (!m.complete()) begin
            string pol;
            pol = "Go-Back-N";
            if (q.retx_mode) pol = "selective repeat";
            omr_log::error("SR_RNR_DISCARDED", $sformatf(
                           {
                               "%s Send of %0d packets (PSNs 0x%06h..0x%06h): not completed %0d ",
                               "cycles after its receive WQE was posted (RNR wait 128 cycles, ",
                               "timeout 65,536): %0d resends; the packets the responder discarded ",
                               "behind its RNR NAK were not sent again after the RNR wait"
                           },
                           pol,
                           m.pkts.size(),
                           m.first_psn,
                           m.last_psn,
                           t,
                           e.sb.n_resent.exists(
                               "A.8"
                           ) ? e.sb.n_resent["A.8"] : 0
                           ));
            final_check();
            finish();
            return;
        end
        omr_log::info("TEST", $sformatf("the Send completed %0d cycles after its receive WQE", t));
        e.wait_done();
    endtask
endclass
