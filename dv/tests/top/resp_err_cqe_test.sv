// resp_err_cqe: the fields of a status-8 receive CQE, by injection into instance B
// (rx_inject_err_test), against the Data structures document (CQE: byte_len 0 in an error CQE;
// flags bit 0, immediate valid, only with the immediate of a successful CQE; bit 1, receive
// side) and the Transport document ("Scatter write errors": the receive CQE still waiting for
// its writes' responses gets status 8). On three fresh QPs of MTU 1,024, each with a receive WQE
// posted, the peer sends a SEND_ONLY, a SEND_ONLY_IMM and a WRITE_ONLY_IMM of 1,000 bytes whose
// payload writes B's memory answers with SLVERR (the Send's receive buffer, the Write's
// destination). Each receive CQE must have status 8, byte_len 0, flags 0x02 and immediate 0,
// with the receive WQE's wr_id.
class resp_err_cqe_test #(
    int CONFIG = 0
) extends rx_inject_err_test #(CONFIG);
    localparam int unsigned LEN = 1000;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("resp_err_cqe", vifs, 2000000);
    endfunction

    task one(string what, int unsigned qpn, bit [7:0] op, bit [1:0] resp);
        omr_fw_qp               q;
        longint unsigned        rb;
        longint unsigned        wb;
        longint unsigned        bad;
        bit              [63:0] id;
        omr_cqe                 c;
        id = 64'hE000 + 64'(qpn);
        make_qp(qpn, 1'b0, `OMR_MTU_1024, 24'h40_0000 + 24'(qpn), q);
        post_recv_len(q, 1024, rb, id);
        allow(rb, 1024);
        wb = new_buf(LEN);
        allow(wb, LEN);
        bad = (op == `OMR_OP_WRITE_ONLY_IMM) ? wb : rb;
        e.mem_b.add_error_range(bad, bad + LEN - 1, resp);
        e.wait_cycles(500);
        send(req(
             q,
             op,
             q.init_epsn,
             LEN,
             (op == `OMR_OP_WRITE_ONLY_IMM) ? wb : 0,
             LEN,
             5,
             1'b1,
             (op == `OMR_OP_SEND_ONLY) ? 32'h0 : 32'h1234_5678
             ));
        wait_cqe(qpn, 6000, c, 1'b1, id);
        if (c == null) begin
            omr_log::error("ERR_CQE", $sformatf(
                           "%s (QP %0d): no receive CQE after its scatter write error", what, qpn));
            return;
        end
        omr_log::info("TEST", $sformatf("%s: %s", what, c.convert2string()));
        if (c.status != `OMR_CQS_LOC_DMA_ERR)
            omr_log::error("ERR_CQE", $sformatf(
                           "%s (QP %0d): receive CQE status %0d after its scatter write error, expected 8: %s",
                           what,
                           qpn,
                           c.status,
                           c.convert2string()
                           ));
        else if (c.byte_len != 0 || c.flags != 8'h02 || c.imm != 0)
            omr_log::error("ERR_CQE_FIELDS", $sformatf(
                           "%s (QP %0d): status-8 receive CQE with byte_len %0d flags 0x%02h immediate 0x%08h; an error CQE has byte_len 0, flags 0x02, immediate 0",
                           what,
                           qpn,
                           c.byte_len,
                           c.flags,
                           c.imm
                           ));
    endtask

    virtual task body();
        setup();
        start_collect();
        one("Send", 30, `OMR_OP_SEND_ONLY, `OMR_AXI_RESP_SLVERR);
        one("Send with immediate", 31, `OMR_OP_SEND_ONLY_IMM, `OMR_AXI_RESP_DECERR);
        one("Write with immediate", 32, `OMR_OP_WRITE_ONLY_IMM, `OMR_AXI_RESP_SLVERR);
    endtask
endclass
