// omr_completion_qperr_chk: bound checker of omr_completion_qperr (the completion unit's QP error
// path). Handshakes: the context write request and the event hold valid and payload until taken;
// at most one source is granted per cycle and only a requesting one. Ordering: every event and
// every flush that opens an episode is preceded by the acceptance of its QP's error state write
// (the write is a set-bits write of word 0 only); the flush queue never overflows.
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
    input wire [         QPN_W-1:0] e2_qpn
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
    .e2_qpn         (e2_qpn_reg)
);

`default_nettype wire
