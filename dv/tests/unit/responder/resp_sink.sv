// resp_sink: takes the responder's ACK requests and receive CQE requests with random ready and
// checks them against the reference model: per QP, the next expected ACK, NAK or RNR NAK (PSN,
// syndrome, the MSN of ACKs, timer ACKs not before their deadline and within TIMER_SLACK
// cycles of it) with the QP's destination bundle from its context; receive CQEs in order with
// every field (status 8, byte count 0 and flags receive side only where a scatter write of the
// QP failed, per the model); QP error reports (QPN, status 8, once per scatter error). The
// NAK 0x63 of a scatter error releases the QP's held headers (resp_dma). The deadline is
// taken from the header handshake; the responder arms the timer when it processes the packet
// (up to its 16 slots and a context read later) and answers an expired entry after another
// context read and the ACK FIFO, hence the slack (a testbench
// tolerance, not a figure of the specification).
class resp_sink #(
    int DATA_W = 512
) extends omr_component;
    localparam longint unsigned TIMER_SLACK = 600;

    virtual tb_resp_if #(.DATA_W(DATA_W)) vif;
    resp_model model;
    longint unsigned cycle;
    int unsigned ack_ready_pct;
    int unsigned cqe_ready_pct;
    int unsigned n_ack;
    int unsigned n_cqe;
    int unsigned n_cqe_err;  // receive CQEs with status 8
    int unsigned n_qperr;
    longint unsigned max_timer_late;

    function new(string name, virtual tb_resp_if #(.DATA_W(DATA_W)) vif, resp_model model);
        super.new(name);
        this.vif       = vif;
        this.model     = model;
        ack_ready_pct  = 80;
        cqe_ready_pct  = 80;
        n_ack          = 0;
        n_cqe          = 0;
        n_cqe_err      = 0;
        n_qperr        = 0;
        max_timer_late = 0;
        cycle          = 0;
    endfunction

    protected function void check_ack();
        int unsigned             q;
        resp_qp                  qp;
        resp_model::ack_t        a;
        bit               [15:0] sport;
        q = int'(vif.ack_qpn);
        n_ack++;
        if (!model.exp_ack.exists(q) || model.exp_ack[q].size() == 0) begin
            omr_log::error("RESP_ACK_UNEXPECTED", $sformatf(
                           "QP %0d: unexpected ACK/NAK psn 0x%06h synd 0x%02h at cycle %0d",
                           q,
                           vif.ack_psn,
                           vif.ack_synd,
                           cycle
                           ));
            return;
        end
        a  = model.pop_ack(q);
        qp = model.qps[q];
        // the internal entry of a scatter write error has been processed: the QP's later
        // headers are dropped by the responder, and the source may send them again
        if (a.synd == 8'h63 && vif.ack_synd == 8'h63) model.hold.delete(q);
        if (vif.ack_psn != a.psn || vif.ack_synd != a.synd ||
            (a.check_msn && vif.ack_msn != a.msn)) begin
            omr_log::error("RESP_ACK", $sformatf(
                           {
                               "QP %0d: psn 0x%06h synd 0x%02h msn 0x%06h, expected psn ",
                               "0x%06h synd ",
                               "0x%02h msn 0x%06h%s"
                           },
                           q,
                           vif.ack_psn,
                           vif.ack_synd,
                           vif.ack_msn,
                           a.psn,
                           a.synd,
                           a.msn,
                           a.check_msn ? "" : " (msn not checked)"
                           ));
        end
        if (a.earliest != 0) begin
            if (cycle < a.earliest) begin
                omr_log::error(
                    "RESP_ACK_TIMER", $sformatf(
                    "QP %0d: timer ACK at cycle %0d, before its deadline %0d", q, cycle, a.earliest
                    ));
            end else begin
                if (cycle - a.earliest > max_timer_late) max_timer_late = cycle - a.earliest;
                if (cycle - a.earliest > TIMER_SLACK) begin
                    omr_log::error(
                        "RESP_ACK_TIMER", $sformatf(
                        "QP %0d: timer ACK %0d cycles after its deadline", q, cycle - a.earliest));
                end
            end
        end
        sport = (qp.sport != 0) ? qp.sport : (16'hc000 | 16'(q & 16'h3fff));
        if (vif.ack_dmac != qp.dmac || vif.ack_dip != qp.dip || vif.ack_vlan_en != qp.vlan_en ||
            vif.ack_vlan_tci != qp.vlan_tci || vif.ack_rqpn != qp.rqpn ||
            vif.ack_sport != sport || vif.ack_dscp != qp.dscp) begin
            omr_log::error("RESP_ACK_DEST", $sformatf(
                           {
                               "QP %0d: destination bundle dmac %012h dip %08h vlan %0d/%04h rqpn ",
                               "%06h sport %04h dscp %0d, expected %012h %08h %0d/%04h ",
                               "%06h %04h %0d"
                           },
                           q,
                           vif.ack_dmac,
                           vif.ack_dip,
                           vif.ack_vlan_en,
                           vif.ack_vlan_tci,
                           vif.ack_rqpn,
                           vif.ack_sport,
                           vif.ack_dscp,
                           qp.dmac,
                           qp.dip,
                           qp.vlan_en,
                           qp.vlan_tci,
                           qp.rqpn,
                           sport,
                           qp.dscp
                           ));
        end
    endfunction

    protected function void check_cqe();
        resp_model::cqe_t c;
        bit               ok_pass;
        bit               ok_err;
        bit               same;
        n_cqe++;
        if (model.exp_cqe.size() == 0) begin
            omr_log::error("RESP_CQE_UNEXPECTED", $sformatf(
                           "unexpected receive CQE for QP %0d", vif.cqe_qpn));
            return;
        end
        c = model.exp_cqe.pop_front();
        // fields every CQE of the message carries (wr_id 0: this bench's receive WQEs)
        same = vif.cqe_cqn == c.cqn && int'(vif.cqe_qpn) == c.qpn && vif.cqe_wr_id == 64'd0 &&
            vif.cqe_op == `OMR_CQE_OP_RECV_WRITE_IMM && vif.cqe_wqe_idx == c.wqe_idx &&
            vif.cqe_wait_seq == c.wait_seq;
        // success: byte count, immediate valid; error (data structures document, CQE):
        // status 8, byte count 0, flags receive side only
        ok_pass = vif.cqe_status == 8'd0 && vif.cqe_byte_len == c.byte_len &&
            vif.cqe_imm == c.imm && vif.cqe_flags == 8'h03;
        ok_err = vif.cqe_status == 8'd8 && vif.cqe_byte_len == 32'd0 && vif.cqe_flags == 8'h02;
        if (vif.cqe_status == 8'd8) n_cqe_err++;
        if (same && vif.cqe_status == 8'd8 && (c.err || c.maybe_err) && !ok_err) begin
            // status 8 where the model allows it, but a success CQE's byte count or flags
            omr_log::error("RESP_CQE_ERR_FIELDS", $sformatf(
                           {
                               "QP %0d RQ index %0d: CQE status 8 with byte count %0d and ",
                               "flags 0x%02h; an error CQE has byte count 0 and flags 0x02 ",
                               "(receive side only)"
                           },
                           c.qpn,
                           c.wqe_idx,
                           vif.cqe_byte_len,
                           vif.cqe_flags
                           ));
        end else if (!same || (c.err && !ok_err) || (!c.err && !c.maybe_err && !ok_pass) ||
                     (c.maybe_err && !ok_err && !ok_pass)) begin
            omr_log::error("RESP_CQE", $sformatf(
                           {
                               "CQE cqn %0d qpn %0d wr_id %0h len %0d imm %08h op %0d st ",
                               "%0d fl %02h ",
                               "idx %0d wait %0d; expected cqn %0d qpn %0d len %0d imm ",
                               "%08h idx %0d ",
                               "wait %0d status %s"
                           },
                           vif.cqe_cqn,
                           vif.cqe_qpn,
                           vif.cqe_wr_id,
                           vif.cqe_byte_len,
                           vif.cqe_imm,
                           vif.cqe_op,
                           vif.cqe_status,
                           vif.cqe_flags,
                           vif.cqe_wqe_idx,
                           vif.cqe_wait_seq,
                           c.cqn,
                           c.qpn,
                           c.byte_len,
                           c.imm,
                           c.wqe_idx,
                           c.wait_seq,
                           c.err ? "8" : (c.maybe_err ? "0 or 8" : "0")
                           ));
        end
    endfunction

    // QP error output: status 8 (local DMA error), once per scatter error the model expects
    protected function void check_qperr();
        int unsigned q;
        q = int'(vif.qperr_qpn);
        n_qperr++;
        if (!model.exp_qperr.exists(q) || model.exp_qperr[q] == 0 || vif.qperr_status != 8'd8) begin
            omr_log::error(
                "RESP_QPERR", $sformatf(
                "QP error report for QP %0d status %0d: expected none for it", q, vif.qperr_status
                ));
            return;
        end
        model.exp_qperr[q]--;
        if (model.exp_qperr[q] == 0) model.exp_qperr.delete(q);
    endfunction

    function void sample ();
        if (vif.rst) return;
        if (vif.ack_valid && vif.ack_ready) check_ack();
        if (vif.cqe_valid && vif.cqe_ready) check_cqe();
        if (vif.qperr_valid && vif.qperr_ready) check_qperr();
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.ack_ready   <= 1'b0;
            vif.cqe_ready   <= 1'b0;
            vif.qperr_ready <= 1'b0;
            return;
        end
        vif.ack_ready   <= rng.percent(ack_ready_pct);
        vif.cqe_ready   <= rng.percent(cqe_ready_pct);
        vif.qperr_ready <= rng.percent(cqe_ready_pct);
    endfunction
endclass
