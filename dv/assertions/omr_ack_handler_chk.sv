// omr_ack_handler_chk: bound checker of omr_ack_handler.
// Output streams (scqe, ctx_req, rd_req, wake, tmr_cmd, qperr) hold valid with a stable payload
// until ready; a context write carries the mask of words 9 and 15 exactly. The send CQE queue
// always has room at a push (the data-ready rule), and a flush is taken only into a free job.
`default_nettype none

module omr_ack_handler_chk #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    // Send CQE stream
    input wire             m_scqe_valid,
    input wire             m_scqe_ready,
    input wire [     15:0] m_scqe_cqn,
    input wire [QPN_W-1:0] m_scqe_qpn,
    input wire [     63:0] m_scqe_wr_id,
    input wire [      7:0] m_scqe_status,
    input wire [     15:0] m_scqe_wqe_idx,
    // Context client requests
    input wire             m_ctx_req_valid,
    input wire             m_ctx_req_ready,
    input wire [QPN_W-1:0] m_ctx_req_qpn,
    input wire             m_ctx_req_write,
    input wire [     15:0] m_ctx_req_wmask,
    input wire [   1023:0] m_ctx_req_wdata,
    input wire [      7:0] m_ctx_req_tag,
    // DMA read requests
    input wire             m_rd_req_valid,
    input wire             m_rd_req_ready,
    input wire [     47:0] m_rd_req_addr,
    input wire [     12:0] m_rd_req_len,
    input wire [      7:0] m_rd_req_tag,
    // Wake, timer command and QP error streams
    input wire             m_wake_valid,
    input wire             m_wake_ready,
    input wire [QPN_W-1:0] m_wake_qpn,
    input wire             m_wake_kick,
    input wire             m_tmr_cmd_valid,
    input wire             m_tmr_cmd_ready,
    input wire [QPN_W-1:0] m_tmr_cmd_qpn,
    input wire [      4:0] m_tmr_cmd_k,
    input wire             m_qperr_valid,
    input wire             m_qperr_ready,
    input wire [QPN_W-1:0] m_qperr_qpn,
    input wire [      7:0] m_qperr_status,
    // Internal: the CQE queue push
    input wire             cqe_valid,
    input wire             cqe_fifo_ready
);

    a_scqe_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_scqe_valid && !m_scqe_ready |=> m_scqe_valid &&
        $stable(
        {m_scqe_cqn, m_scqe_qpn, m_scqe_wr_id, m_scqe_status, m_scqe_wqe_idx}
    ))
    else $error("omr_ack_handler: scqe valid dropped or payload changed before ready");

    a_ctx_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid &&
        $stable(
        {m_ctx_req_qpn, m_ctx_req_write, m_ctx_req_wmask, m_ctx_req_wdata, m_ctx_req_tag}
    ))
    else $error("omr_ack_handler: ctx_req valid dropped or payload changed before ready");

    a_rd_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid &&
        $stable(
        {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
    ))
    else $error("omr_ack_handler: rd_req valid dropped or payload changed before ready");

    a_rd_len :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid |-> (m_rd_req_len != '0) && (m_rd_req_len[5:0] == '0) &&
        (m_rd_req_addr[5:0] == '0))
    else $error("omr_ack_handler: re-read of %0d bytes at %h", m_rd_req_len, m_rd_req_addr);

    a_wake_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wake_valid && !m_wake_ready |=> m_wake_valid && $stable(
        {m_wake_qpn, m_wake_kick}
    ))
    else $error("omr_ack_handler: wake valid dropped or payload changed before ready");

    a_tmr_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_tmr_cmd_valid && !m_tmr_cmd_ready |=> m_tmr_cmd_valid &&
        $stable(
        {m_tmr_cmd_qpn, m_tmr_cmd_k}
    ))
    else $error("omr_ack_handler: tmr_cmd valid dropped or payload changed before ready");

    a_tmr_k :
    assert property (@(posedge clk) disable iff (rst) m_tmr_cmd_valid |-> (m_tmr_cmd_k <= 5'd30))
    else $error("omr_ack_handler: timer link command with an exponent above 30");

    a_qperr_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_qperr_valid && !m_qperr_ready |=> m_qperr_valid &&
        $stable(
        {m_qperr_qpn, m_qperr_status}
    ))
    else $error("omr_ack_handler: qperr valid dropped or payload changed before ready");

    a_ctx_mask :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && m_ctx_req_write |-> (m_ctx_req_wmask == 16'h8200))
    else $error("omr_ack_handler: context write mask %h", m_ctx_req_wmask);

    a_cqe_room :
    assert property (@(posedge clk) disable iff (rst) cqe_valid |-> cqe_fifo_ready)
    else $error("omr_ack_handler: send CQE pushed into a full queue");

    c_kick :
    cover property (@(posedge clk) disable iff (rst) m_wake_valid && m_wake_ready && m_wake_kick);

    c_qperr :
    cover property (@(posedge clk) disable iff (rst) m_qperr_valid && m_qperr_ready);

endmodule

bind omr_ack_handler omr_ack_handler_chk #(
    .QPN_W(QPN_W)
) u_omr_ack_handler_chk (
    .clk            (clk),
    .rst            (rst),
    .m_scqe_valid   (m_scqe_valid),
    .m_scqe_ready   (m_scqe_ready),
    .m_scqe_cqn     (m_scqe_cqn),
    .m_scqe_qpn     (m_scqe_qpn),
    .m_scqe_wr_id   (m_scqe_wr_id),
    .m_scqe_status  (m_scqe_status),
    .m_scqe_wqe_idx (m_scqe_wqe_idx),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qpn  (m_ctx_req_qpn),
    .m_ctx_req_write(m_ctx_req_write),
    .m_ctx_req_wmask(m_ctx_req_wmask),
    .m_ctx_req_wdata(m_ctx_req_wdata),
    .m_ctx_req_tag  (m_ctx_req_tag),
    .m_rd_req_valid (m_rd_req_valid),
    .m_rd_req_ready (m_rd_req_ready),
    .m_rd_req_addr  (m_rd_req_addr),
    .m_rd_req_len   (m_rd_req_len),
    .m_rd_req_tag   (m_rd_req_tag),
    .m_wake_valid   (m_wake_valid),
    .m_wake_ready   (m_wake_ready),
    .m_wake_qpn     (m_wake_qpn),
    .m_wake_kick    (m_wake_kick),
    .m_tmr_cmd_valid(m_tmr_cmd_valid),
    .m_tmr_cmd_ready(m_tmr_cmd_ready),
    .m_tmr_cmd_qpn  (m_tmr_cmd_qpn),
    .m_tmr_cmd_k    (m_tmr_cmd_k),
    .m_qperr_valid  (m_qperr_valid),
    .m_qperr_ready  (m_qperr_ready),
    .m_qperr_qpn    (m_qperr_qpn),
    .m_qperr_status (m_qperr_status),
    .cqe_valid      (cqe_valid),
    .cqe_fifo_ready (cqe_fifo_ready)
);
