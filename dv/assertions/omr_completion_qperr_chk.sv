// omr_completion_qperr_chk: bound checker of omr_completion_qperr (the completion unit's QP error
// path). Handshakes: the context write request and the event hold valid and payload until taken;
// at most one source is granted per cycle and only a requesting one. Ordering: every event and
// every flush that opens an episode is preceded by the acceptance of its QP's error state write
// (the write is a set-bits write of word 0 only); the flush queue never overflows; a flush
// presented holds until taken. QP notice: no episode is opened for the QPN of a notice served
// in that cycle with the reset or init state, and no ended flush is presented; covers
// of each kind of ended work (report taken ended, E1, E2, flush dropped).
`default_nettype none
`include "omr_defs.vh"

module omr_completion_qperr_chk #(
    parameter int NUM_SRC = 5,
    parameter int QPN_W   = 14
) (
    input wire                      clk,
    input wire                      rst,
    input wire [       NUM_SRC-1:0] s_qperr_valid,
    input wire [       NUM_SRC-1:0] s_qperr_ready,
    input wire                      m_ctx_req_valid,
    input wire                      m_ctx_req_ready,
    input wire [         QPN_W-1:0] m_ctx_req_qpn,
    input wire [ `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    input wire [`OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    input wire                      m_evt_valid,
    input wire                      m_evt_ready,
    input wire [              15:0] m_evt_qpn,
    input wire                      flush_push,
    input wire                      flush_room,
    input wire                      e2_open,
    input wire [         QPN_W-1:0] e2_qpn,
    input wire                      m_flush_valid,
    input wire                      m_flush_ready,
    input wire [         QPN_W-1:0] m_flush_qpn,
    input wire [               7:0] m_flush_status,
    input wire                      ntc_end,
    input wire [         QPN_W-1:0] ntc_qpn,
    input wire                      epi_insert,
    input wire                      take_ended,
    input wire                      e1_end_now,
    input wire                      e2_end_now,
    input wire                      fl_drop
);

    // The context cache's reports (source OMR_QPERR_CTX) have their own register beside the merge
    localparam int CTX_SRC = `OMR_QPERR_CTX;
    wire [NUM_SRC-1:0] merged_ready = s_qperr_ready & ~(NUM_SRC'(1) << CTX_SRC);

    a_grant :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        merged_ready
    ) && ((s_qperr_ready & ~s_qperr_valid) == '0))
    else $error("omr_completion_qperr: ready %b for requests %b", s_qperr_ready, s_qperr_valid);

    a_ctx_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid && $stable(
        m_ctx_req_qpn
    ))
    else $error("omr_completion_qperr: context write dropped or changed before ready");

    a_ctx_shape :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid |-> (m_ctx_req_op == `OMR_CTX_OP_SET) &&
        (m_ctx_req_wmask == 16'd1 << `OMR_CTXW_CFG))
    else $error("omr_completion_qperr: context write is not a set-bits write of word 0");

    a_evt_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
        m_evt_qpn
    ))
    else $error("omr_completion_qperr: event dropped or changed before ready");

    a_flush_room :
    assert property (@(posedge clk) disable iff (rst) flush_push |-> flush_room)
    else $error("omr_completion_qperr: flush pushed into a full queue");

    a_flush_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_flush_valid && !m_flush_ready |=> m_flush_valid && $stable(
        {m_flush_qpn, m_flush_status}
    ))
    else $error("omr_completion_qperr: flush dropped or changed before ready");

    a_end_no_episode :
    assert property (@(posedge clk) disable iff (rst) ntc_end && epi_insert |-> (e2_qpn != ntc_qpn))
    else $error("omr_completion_qperr: episode of QP %0d opened as its notice ends it", e2_qpn);

    // Shadow of the flush queue: a flush of the notice's QP queued behind the presented head when
    // a notice with the reset or init state is served (or pushed then) is never
    // presented; every flush presented or dropped is the queue's oldest
    typedef struct {
        bit [QPN_W-1:0] qpn;
        bit             ended;
    } fl_t;
    fl_t fl_q[$];
    always @(posedge clk) begin
        if (rst) begin
            fl_q.delete();
        end else begin
            automatic bit presented = m_flush_valid;
            if ((m_flush_valid && m_flush_ready) || fl_drop) begin
                if (fl_q.size() == 0) begin
                    $error("omr_completion_qperr: flush taken or dropped from an empty queue");
                end else begin
                    if (m_flush_valid && (fl_q[0].ended || fl_q[0].qpn != m_flush_qpn))
                        $error(
                            "omr_completion_qperr: flush of QP %0d presented (ended %0d)",
                            m_flush_qpn,
                            fl_q[0].ended
                        );
                    if (fl_drop && !fl_q[0].ended)
                        $error(
                            "omr_completion_qperr: flush of QP %0d dropped, not ended", fl_q[0].qpn
                        );
                    void'(fl_q.pop_front());
                    presented = 1'b0;
                end
            end
            if (ntc_end) begin
                foreach (fl_q[k]) begin
                    if (!(k == 0 && presented) && fl_q[k].qpn == ntc_qpn) fl_q[k].ended = 1'b1;
                end
            end
            if (flush_push) fl_q.push_back('{e2_qpn, ntc_end && (e2_qpn == ntc_qpn)});
        end
    end

    c_end_take :
    cover property (@(posedge clk) disable iff (rst) take_ended);
    c_end_e1 :
    cover property (@(posedge clk) disable iff (rst) e1_end_now);
    c_end_e2 :
    cover property (@(posedge clk) disable iff (rst) e2_end_now);
    c_end_flush :
    cover property (@(posedge clk) disable iff (rst) fl_drop);

    // QPNs whose state write was accepted and whose episode's event and flush are not yet pushed
    bit written[bit [QPN_W-1:0]];

    always @(posedge clk) begin
        if (rst) begin
            written.delete();
        end else begin
            if (m_ctx_req_valid && m_ctx_req_ready) written[m_ctx_req_qpn] = 1'b1;
            if (flush_push && e2_open) begin
                if (!written.exists(e2_qpn))
                    $error(
                        "omr_completion_qperr: episode of QP %0d queued before its state write",
                        e2_qpn
                    );
                else written.delete(e2_qpn);
            end
        end
    end

    c_episode :
    cover property (@(posedge clk) disable iff (rst) flush_push && e2_open);

endmodule

bind omr_completion_qperr omr_completion_qperr_chk #(
    .NUM_SRC(NUM_SRC),
    .QPN_W  (QPN_W)
) u_omr_completion_qperr_chk (
    .clk            (clk),
    .rst            (rst),
    .s_qperr_valid  (s_qperr_valid),
    .s_qperr_ready  (s_qperr_ready),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qpn  (m_ctx_req_qpn),
    .m_ctx_req_op   (m_ctx_req_op),
    .m_ctx_req_wmask(m_ctx_req_wmask),
    .m_evt_valid    (m_evt_valid),
    .m_evt_ready    (m_evt_ready),
    .m_evt_qpn      (m_evt_qpn),
    .flush_push     (e2_pop && e2_flush_reg),
    .flush_room     (flush_s_ready),
    .e2_open        (e2_open_reg),
    .e2_qpn         (e2_qpn_reg),
    .m_flush_valid  (m_flush_valid),
    .m_flush_ready  (m_flush_ready),
    .m_flush_qpn    (m_flush_qpn),
    .m_flush_status (m_flush_status),
    .ntc_end        (ntc_end),
    .ntc_qpn        (ntc_qpn),
    .epi_insert     (epi_insert),
    .take_ended     (take_ended),
    .e1_end_now     (e1_end_now),
    .e2_end_now     (e2_end_now),
    .fl_drop        (fl_drop)
);

`default_nettype wire
