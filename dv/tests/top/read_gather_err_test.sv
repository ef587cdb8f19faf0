// read_gather_err: an RDMA Read whose response data cannot be read, by injection into instance B
// (rx_inject_err_test), against the requirements (Errors: AXI error responses move the QP to the
// error state and flush its WQEs with error CQEs; the QP error path) and the Transport document
// ("Scatter write errors", for how the peer is told of a responder's DMA error). The peer reads
// 2 KB of a buffer of B whose reads B's memory answers with SLVERR (+resp=decerr: DECERR) on a
// QP of MTU 1,024. Expected: B sends NAK remote operational error (0x63) to the peer, the QP is
// in the error state and B's event queue holds {4, 8, QPN}.
class read_gather_err_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("read_gather_err", vifs, 2000000);
    endfunction

    virtual task body();
        omr_fw_qp              q;
        longint unsigned       src;
        string                 rs;
        bit              [1:0] resp;
        int                    idx;
        bit              [2:0] st;
        bit                    rerr;
        int unsigned           n0;
        if (!$value$plusargs("resp=%s", rs)) rs = "slverr";
        resp = (rs == "decerr") ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR;
        setup();
        start_collect();
        make_qp(14, 1'b0, `OMR_MTU_1024, 24'h00_0200, q);
        src = e.fw_b.alloc_buffer(2048, 0, 64);
        e.fw_b.fill_random(src, 2048);
        e.mem_b.add_error_range(src, src + 2047, resp, 1'b1, 1'b0);
        n0 = e.mem_b.n_rd_err;
        send(req(q, `OMR_OP_READ_REQ, q.init_epsn, 0, src, 2048, 0, 1'b1));
        wait_resp(q, 8'h63, 6000, idx);
        if (e.mem_b.n_rd_err == n0)
            omr_log::error("RULE_EFFECT",
                           "no read of the Read response's data met the error range");
        if (idx < 0)
            omr_log::error("READ_GATHER_ERR", $sformatf(
                           "QP %0d: no NAK remote operational error (0x63) to the peer after its Read response's data read got %s",
                           q.qpn,
                           rs
                           ));
        qp_status(q, st, rerr);
        if (st != `OMR_QPS_ERROR)
            omr_log::error("READ_GATHER_ERR", $sformatf(
                           "QP %0d: state %0d after its Read response's data read got %s; expected %0d (error)",
                           q.qpn,
                           st,
                           rs,
                           (`OMR_QPS_ERROR)
                           ));
        drain_events();
        if (!has_event({`OMR_AEQ_QP_ERR, `OMR_CQS_LOC_DMA_ERR, 16'(q.qpn)}))
            omr_log::error(
                "READ_GATHER_ERR", $sformatf(
                "QP %0d: no event {4, 8, QPN} after its Read response's data read got %s", q.qpn, rs
                ));
    endtask
endclass
