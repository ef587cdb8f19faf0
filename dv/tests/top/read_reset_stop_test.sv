// read_reset_stop: the read-request table entries of a QP that firmware moves out of
// ready-to-send, by injection into instance B as read_resp. Data structures document, QP context:
// firmware creates a QP by writing the whole line while the QP is in the reset state, then word 0
// with ready-to-send; a QP created again shares nothing with its earlier life. RDMA Read
// responder document: a QP command write of word 0 with a state other than ready-to-send ends
// every read-request table entry of that QPN: no duplicate is answered from it, a queued one is
// never sent, and the one being sent stops at its next packet boundary.
// On QP X (Go-Back-N, MTU 256, PSNs across the 2^24 wrap) a Read of +npkt packets is injected,
// then three more Reads of X (queued behind it in the table) and, interleaved, three Reads of QP
// Y. Once +trig responses of X's first Read have left B, firmware writes X's word 0 with the
// reset state (the corner: at least one and not all of its responses seen when the write
// completes, with more than the bound below still to come, and every Read of X recorded before
// the write: X's epsn in the context has moved past all four). After the write completes B sends
// at most BOUND more frames to X (the first Read's next packets, in order; BOUND = the TX frame
// builder's read-response frames queued, 16 / 4 (TX frame builder, Parameters), + 2 for the
// packet at the packet boundary and the one after it (RDMA Read responder, Segmentation) + 4 for
// the frame being emitted and those in the MAC FIFO, whose depth the documents do not give),
// and nothing else for X, ever: none of the queued Reads of X. Every Read of Y, also one
// injected after the write, is answered completely. Firmware then creates X again at epsn p + 2^12
// with a new source buffer: duplicates of the earlier life's Reads get no response (Transport,
// Duplicate Read: not found), a new Read (beside a Read of Y) and two duplicates of it are
// answered from the new buffer. Last, X is reset and created again at the first life's epsn p,
// and a new Read at p and its duplicate are answered from a third buffer (not from the first
// life's Read that held p). Every response frame is checked byte for byte against the test's
// own model (read_resp check_resp); any frame of X that is not expected fails the test.
class read_reset_stop_test #(
    int CONFIG = 0
) extends read_resp_test #(CONFIG);
    localparam int unsigned QX = 9;
    localparam int unsigned QY = 10;

    typedef struct {
        rd_t         r;
        int unsigned i;
    } pk_t;

    pk_t exp_x[$];  // response packets expected for X, in order
    pk_t exp_y[$];  // and for Y
    omr_fw_qp qx;
    omr_fw_qp qy;
    bit [23:0] x_first_psn;  // first PSN of X's first Read
    int unsigned bound;
    longint unsigned t_stop;  // time the reset write of X completed (max before)
    int unsigned n_x_after;  // frames to X received after t_stop, before the re-creation
    int unsigned n_x_first;  // responses of X's first Read received
    int unsigned n_x_unexp;  // frames to X where none was expected
    int unsigned n_frames;
    bit recreated;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new(vifs, "read_reset_stop");
        t_stop    = '1;
        n_x_after = 0;
        n_x_first = 0;
        n_x_unexp = 0;
        n_frames  = 0;
        recreated = 1'b0;
    endfunction

    function void expect_pkts(bit on_x, rd_t r, int unsigned from = 0);
        for (int unsigned i = from; i < r.npkt; i++) begin
            pk_t p;
            p.r = r;
            p.i = i;
            if (on_x) exp_x.push_back(p);
            else exp_y.push_back(p);
        end
    endfunction

    // Every frame from B is judged here, in arrival order.
    task dispatcher();
        fork
            forever begin
                rx_t x;
                pk_t p;
                while (got.size() == 0) @(posedge vifs.core_b.clk);
                x = got.pop_front();
                n_frames++;
                if (!x.w.ok || x.w.is_ack()) begin
                    omr_log::error(
                        "READ_STOP", $sformatf(
                        "B sent a frame that is no read response: %s", x.w.convert2string()));
                    continue;
                end
                if (x.w.dqpn == qx.rqpn) begin
                    if (!recreated && x.t > t_stop) begin
                        n_x_after++;
                        if (n_x_after == bound + 1)
                            omr_log::error("READ_STOP", $sformatf(
                                           "QP B.%0d: response frame %0d after the write of word 0 with the reset state completed, more than the bound of %0d: %s",
                                           QX,
                                           n_x_after,
                                           bound,
                                           x.w.convert2string()
                                           ));
                    end
                    if (exp_x.size() == 0) begin
                        string why;
                        if (recreated)
                            why = "a response of the QP's earlier life after it was created again";
                        else why = "a queued Read of the QP sent after its reset write";
                        n_x_unexp++;
                        omr_log::error("READ_STOP", $sformatf(
                                       "QP B.%0d: a frame where none is expected (%s): %s",
                                       QX,
                                       why,
                                       x.w.convert2string()
                                       ));
                        continue;
                    end
                    p = exp_x.pop_front();
                    if (!recreated && p.r.psn == x_first_psn) n_x_first++;
                    void'(check_resp($sformatf("QP B.%0d", QX), p.r, p.i, x));
                end else if (x.w.dqpn == qy.rqpn) begin
                    if (exp_y.size() == 0) begin
                        omr_log::error(
                            "READ_STOP", $sformatf(
                            "QP B.%0d: a frame where none is expected: %s", QY, x.w.convert2string()
                            ));
                        continue;
                    end
                    p = exp_y.pop_front();
                    void'(check_resp($sformatf("QP B.%0d", QY), p.r, p.i, x));
                end else
                    omr_log::error("READ_STOP", $sformatf(
                                   "a frame to neither QP: %s", x.w.convert2string()));
            end
        join_none
    endtask

    // Wait until every expected packet came and B was quiet for quiet cycles; what is missing
    // after timeout cycles is an error. Before the re-creation the rest of X's first Read is not
    // waited for (it is cut).
    task settle(string what, int unsigned quiet, int unsigned timeout = 40000);
        int unsigned t;
        int unsigned q;
        int unsigned nf;
        t  = 0;
        q  = 0;
        nf = n_frames;
        while (q < quiet && t < timeout) begin
            e.wait_cycles(8);
            t += 8;
            if (n_frames != nf || (recreated && exp_x.size() != 0) || exp_y.size() != 0 ||
                got.size() != 0) begin
                q  = 0;
                nf = n_frames;
            end else q += 8;
        end
        if (!recreated) exp_x.delete();  // the first life: its first Read is cut
        if (exp_x.size() != 0)
            omr_log::error("READ_STOP", $sformatf(
                           "%s: %0d response packets of QP B.%0d never sent (the first: packet %0d of the Read at PSN 0x%06h)",
                           what,
                           exp_x.size(),
                           QX,
                           exp_x[0].i,
                           exp_x[0].r.psn
                           ));
        if (exp_y.size() != 0)
            omr_log::error("READ_STOP", $sformatf(
                           "%s: %0d response packets of QP B.%0d never sent (the first: packet %0d of the Read at PSN 0x%06h)",
                           what,
                           exp_y.size(),
                           QY,
                           exp_y[0].i,
                           exp_y[0].r.psn
                           ));
        exp_x.delete();
        exp_y.delete();
    endtask

    // Firmware creates X again at epsn with a new source buffer of new random bytes.
    task recreate_x(bit [23:0] epsn);
        qx.init_epsn = epsn;
        e.fw_b.create_qp(qx, 1'b0, 1'b1);
        next_psn[QX] = epsn;
        rmsn[QX]     = '0;
        src_base[QX] = e.fw_b.alloc_buffer(src_len, 24, 64);
        e.fw_b.fill_random(src_base[QX], src_len);
        omr_log::info(
            "TEST", $sformatf(
            "QP B.%0d created again at epsn 0x%06h, source buffer 0x%0h", QX, epsn, src_base[QX]));
    endtask

    // A READ_REQ frame of Read r at PSN psn (a duplicate from inside its range)
    function omr_eth_frame dup_frame(rd_t r, bit [23:0] psn);
        return req(r.q, `OMR_OP_READ_REQ, psn, 0, r.addr, r.len, 0, 1'b1);
    endfunction

    virtual task body();
        rd_t                              xr    [$];
        rd_t                              yr    [$];
        rd_t                              x1;
        rd_t                              y4;
        rd_t                              n2;
        rd_t                              y5;
        rd_t                              n3;
        int unsigned                      npkt;
        int unsigned                      trig;
        int unsigned                      span;
        int unsigned                      seen0;
        int unsigned                      seen1;
        int unsigned                      t;
        longint unsigned                  n0;
        bit              [`OMR_CTX_W-1:0] line;
        bit              [          23:0] epsn;
        setup();
        collector();
        npkt  = plusarg_int("npkt", 48);
        trig  = plusarg_int("trig", 1);
        bound = plusarg_int("bound", ((CONFIG == `OMR_CFG_BOOT_25G) ? 4 : 16) + 2 + 4);
        read_qp(QX, 1'b0, `OMR_MTU_256, 24'hFF_FFE8, qx);
        read_qp(QY, 1'b0, `OMR_MTU_256, 24'h00_0200, qy);
        dispatcher();
        // first life of X: a long Read, three Reads of X queued behind it, Reads of Y between
        x1          = new_read(qx, 0, npkt * 256 - 7);
        x_first_psn = x1.psn;
        xr.push_back(x1);
        yr.push_back(new_read(qy, 11, 3 * 256 + 5));
        xr.push_back(new_read(qx, 300, 5 * 256));
        yr.push_back(new_read(qy, 0, 0));
        xr.push_back(new_read(qx, 77, 255));
        yr.push_back(new_read(qy, 1000, 2 * 256));
        xr.push_back(new_read(qx, 5, 600));
        expect_pkts(1'b1, x1);  // only the first Read of X may be answered, and not all of it
        foreach (yr[i]) expect_pkts(1'b0, yr[i]);
        span = 0;
        foreach (xr[i]) span += xr[i].npkt;
        n0 = e.mac_b.rx.n_frames;
        for (int unsigned i = 0; i < 4; i++) begin
            e.mac_b.send(read_frame(xr[i]));
            if (i < 3) e.mac_b.send(read_frame(yr[i]));
        end
        t = 0;
        while ((n_x_first < trig || e.mac_b.rx.n_frames < n0 + 7) && t < 40000) begin
            @(posedge vifs.core_b.clk);
            t++;
        end
        seen0 = n_x_first;
        e.fw_b.set_qp_state(qx, `OMR_QPS_RESET);
        t_stop = longint'($time);
        seen1  = n_x_first;
        omr_log::info("TEST", $sformatf(
                      "QP B.%0d: word 0 written with the reset state after %0d of %0d responses of its first Read; %0d when the write completed",
                      QX,
                      seen0,
                      x1.npkt,
                      seen1
                      ));
        if (seen0 < 1 || seen1 >= x1.npkt)
            omr_log::error("CORNER_READ_STOP", $sformatf(
                           "the reset write did not complete while the first Read's response was being sent (%0d then %0d of %0d responses)",
                           seen0,
                           seen1,
                           x1.npkt
                           ));
        else if (seen1 + bound >= x1.npkt)
            omr_log::error("CORNER_READ_STOP", $sformatf(
                           "only %0d responses of the first Read were left when the reset write completed, not more than the bound of %0d",
                           x1.npkt - seen1,
                           bound
                           ));
        // a Read of Y after the write: still served
        y4 = new_read(qy, 2000, 700);
        expect_pkts(1'b0, y4);
        send(read_frame(y4));
        settle("after the reset write", 4000);
        e.fw_b.read_ctx(QX, line);
        epsn = line[`OMR_CTX_EPSN_LSB+:24];
        if (epsn != x1.psn + 24'(span))
            omr_log::error("CORNER_READ_STOP", $sformatf(
                           "QP B.%0d: epsn 0x%06h after the reset write, not 0x%06h: not all four Reads of the QP were accepted before it",
                           QX,
                           epsn,
                           x1.psn + 24'(span)
                           ));
        omr_log::info("CORNER", $sformatf(
                      "QP B.%0d reset while its Read was being sent: %0d of %0d responses of that Read sent, %0d frames of the QP after the write completed (bound %0d), %0d frames of its queued Reads",
                      QX,
                      n_x_first,
                      x1.npkt,
                      n_x_after,
                      bound,
                      n_x_unexp
                      ));
        // second life of X, at new PSNs: the earlier life's Reads are gone
        recreated = 1'b1;
        recreate_x(x1.psn + 24'h00_1000);
        send(dup_frame(xr[1], xr[1].psn));
        send(dup_frame(x1, x1.psn + 24'd5));
        send(dup_frame(xr[3], xr[3].psn + 24'd2));
        settle("duplicates of the earlier life's Reads after the re-creation", 3000, 3000);
        n2 = new_read(qx, 40, 4 * 256 + 9);
        y5 = new_read(qy, 60, 256);
        expect_pkts(1'b1, n2);
        expect_pkts(1'b0, y5);
        e.mac_b.send(read_frame(n2));
        e.mac_b.send(read_frame(y5));
        settle("a new Read after the re-creation", 1000);
        expect_pkts(1'b1, n2);
        send(dup_frame(n2, n2.psn));
        settle("a duplicate of the new Read at its first PSN", 1000);
        expect_pkts(1'b1, n2, 3);
        send(dup_frame(n2, n2.psn + 24'd3));
        settle("a duplicate of the new Read at its fourth PSN", 1000);
        // third life at the first life's epsn: the first Read held that PSN
        e.fw_b.set_qp_state(qx, `OMR_QPS_RESET);
        recreate_x(x1.psn);
        n3 = new_read(qx, 8, 2 * 256 + 1);
        expect_pkts(1'b1, n3);
        send(read_frame(n3));
        settle("a new Read at the first life's epsn", 1000);
        expect_pkts(1'b1, n3);
        send(dup_frame(n3, n3.psn));
        settle("a duplicate of the Read at the first life's epsn", 2000);
        omr_log::info("READ", $sformatf(
                      "%0d response frames checked, %0d ACK frames", n_resp_ok, n_acks));
    endtask
endclass
