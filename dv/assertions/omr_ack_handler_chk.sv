// omr_ack_handler_chk: bound checker of omr_ack_handler.
// Output streams (scqe, ctx_req, wake) hold valid with a stable payload until ready; a context
// write carries a non-empty mask of words 9 and 15 only. Job table: at most one job that accepts
// merges per QP (the per-QP read-modify-write order and the merge rule depend on it); a context
// response names a job waiting for its context. Multi-queue results: each matches the request in
// flight at the head of the pending FIFO (job and look-up bit); the pop that follows a covered
// look-up always finds a record. The send CQE credit and the wake reservation are exact: a push
// always finds room.
`default_nettype none

module omr_ack_handler_chk #(
    parameter int QPN_W = 14,
    parameter int NJOBS = 8,
    parameter int PH_W  = 3
) (
    input wire                     clk,
    input wire                     rst,
    // Send CQE stream
    input wire                     m_scqe_valid,
    input wire                     m_scqe_ready,
    input wire [             15:0] m_scqe_cqn,
    input wire [        QPN_W-1:0] m_scqe_qpn,
    input wire [             63:0] m_scqe_wr_id,
    input wire [             15:0] m_scqe_wqe_idx,
    // Context client requests and responses
    input wire                     m_ctx_req_valid,
    input wire                     m_ctx_req_ready,
    input wire [        QPN_W-1:0] m_ctx_req_qpn,
    input wire                     m_ctx_req_write,
    input wire [             15:0] m_ctx_req_wmask,
    input wire [           1023:0] m_ctx_req_wdata,
    input wire [              7:0] m_ctx_req_tag,
    input wire                     s_ctx_rsp_valid,
    input wire [              7:0] s_ctx_rsp_tag,
    // Wake stream
    input wire                     m_wake_valid,
    input wire                     m_wake_ready,
    input wire [        QPN_W-1:0] m_wake_qpn,
    // Internal: job table, merges, multi-queue results, queue pushes
    input wire [   NJOBS*PH_W-1:0] ph_reg,
    input wire [  NJOBS*QPN_W-1:0] qpn_reg,
    input wire                     in_merge,
    input wire                     pend_valid,
    input wire [$clog2(NJOBS)-1:0] pend_idx,
    input wire                     pend_peek,
    input wire                     mq_deq_valid,
    input wire [          QPN_W:0] mq_deq_qid,
    input wire                     mq_deq_empty,
    input wire                     res_cqe,
    input wire                     cqe_fifo_ready,
    input wire                     wake_push,
    input wire                     wake_fifo_ready,
    input wire                     fin_load,
    input wire                     fin_prog,
    input wire [             23:0] fin_lim_diff
);

    localparam logic [PH_W-1:0] PH_FREE = 0;
    localparam logic [PH_W-1:0] PH_CTX = 2;
    localparam logic [PH_W-1:0] PH_DROP = 7;

    a_scqe_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_scqe_valid && !m_scqe_ready |=> m_scqe_valid &&
        $stable(
        {m_scqe_cqn, m_scqe_qpn, m_scqe_wr_id, m_scqe_wqe_idx}
    ))
    else $error("omr_ack_handler: scqe valid dropped or payload changed before ready");

    a_ctx_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid &&
        $stable(
        {m_ctx_req_qpn, m_ctx_req_write, m_ctx_req_wmask, m_ctx_req_wdata, m_ctx_req_tag}
    ))
    else $error("omr_ack_handler: ctx_req valid dropped or payload changed before ready");

    a_wake_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wake_valid && !m_wake_ready |=> m_wake_valid && $stable(
        m_wake_qpn
    ))
    else $error("omr_ack_handler: wake valid dropped or QPN changed before ready");

    a_ctx_mask :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && m_ctx_req_write |->
        (m_ctx_req_wmask != '0) && ((m_ctx_req_wmask & ~16'h8200) == '0))
    else $error("omr_ack_handler: context write mask %h", m_ctx_req_wmask);

    // At most one job per QP that accepts merges (every job that is neither free nor dropping)
    logic dup_qpn;
    logic all_busy;

    always_comb begin
        all_busy = 1'b1;
        for (int a = 0; a < NJOBS; a++) begin
            if (ph_reg[PH_W*a+:PH_W] == PH_FREE) begin
                all_busy = 1'b0;
            end
        end
    end

    always_comb begin
        dup_qpn = 1'b0;
        for (int a = 0; a < NJOBS; a++) begin
            for (int b = a + 1; b < NJOBS; b++) begin
                if ((ph_reg[PH_W*a+:PH_W] != PH_FREE) && (ph_reg[PH_W*a+:PH_W] != PH_DROP) &&
                    (ph_reg[PH_W*b+:PH_W] != PH_FREE) && (ph_reg[PH_W*b+:PH_W] != PH_DROP) &&
                    (qpn_reg[QPN_W*a+:QPN_W] == qpn_reg[QPN_W*b+:QPN_W])) begin
                    dup_qpn = 1'b1;
                end
            end
        end
    end

    a_one_job_per_qp :
    assert property (@(posedge clk) disable iff (rst) !dup_qpn)
    else $error("omr_ack_handler: two merging jobs for one QP");

    a_rsp_tag :
    assert property (@(posedge clk) disable iff (rst)
        s_ctx_rsp_valid |-> (int'(s_ctx_rsp_tag) < NJOBS) &&
        (ph_reg[PH_W*s_ctx_rsp_tag[$clog2(
        NJOBS
    )-1:0]+:PH_W] == PH_CTX))
    else $error("omr_ack_handler: context response tag %0d names no waiting job", s_ctx_rsp_tag);

    a_result_matched :
    assert property (@(posedge clk) disable iff (rst)
        mq_deq_valid |-> pend_valid &&
        (mq_deq_qid == {pend_peek, qpn_reg[QPN_W*pend_idx+:QPN_W]}))
    else $error("omr_ack_handler: multi-queue result %h matches no request in flight", mq_deq_qid);

    a_pop_found :
    assert property (@(posedge clk) disable iff (rst) mq_deq_valid && !pend_peek |-> !mq_deq_empty)
    else $error("omr_ack_handler: the pop of a covered record found the queue empty");

    a_cqe_credit :
    assert property (@(posedge clk) disable iff (rst) res_cqe |-> cqe_fifo_ready)
    else $error("omr_ack_handler: send CQE pushed into a full queue");

    a_wake_room :
    assert property (@(posedge clk) disable iff (rst) wake_push |-> wake_fifo_ready)
    else $error("omr_ack_handler: wake pushed into a full FIFO");

    c_merge :
    cover property (@(posedge clk) disable iff (rst) in_merge);

    c_all_jobs_busy :
    cover property (@(posedge clk) disable iff (rst) all_busy);

    // una_psn limited: an ACK past every PSN the context and the released WQEs account for
    c_una_limited :
    cover property (@(posedge clk) disable iff (rst) fin_load && fin_prog && fin_lim_diff[23]);

endmodule

bind omr_ack_handler omr_ack_handler_chk #(
    .QPN_W(QPN_W),
    .NJOBS(NJOBS),
    .PH_W (PH_W)
) u_omr_ack_handler_chk (
    .clk            (clk),
    .rst            (rst),
    .m_scqe_valid   (m_scqe_valid),
    .m_scqe_ready   (m_scqe_ready),
    .m_scqe_cqn     (m_scqe_cqn),
    .m_scqe_qpn     (m_scqe_qpn),
    .m_scqe_wr_id   (m_scqe_wr_id),
    .m_scqe_wqe_idx (m_scqe_wqe_idx),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qpn  (m_ctx_req_qpn),
    .m_ctx_req_write(m_ctx_req_write),
    .m_ctx_req_wmask(m_ctx_req_wmask),
    .m_ctx_req_wdata(m_ctx_req_wdata),
    .m_ctx_req_tag  (m_ctx_req_tag),
    .s_ctx_rsp_valid(s_ctx_rsp_valid),
    .s_ctx_rsp_tag  (s_ctx_rsp_tag),
    .m_wake_valid   (m_wake_valid),
    .m_wake_ready   (m_wake_ready),
    .m_wake_qpn     (m_wake_qpn),
    .ph_reg         (ph_reg),
    .qpn_reg        (qpn_reg),
    .in_merge       (in_merge),
    .pend_valid     (pend_valid),
    .pend_idx       (pend_idx),
    .pend_peek      (pend_peek),
    .mq_deq_valid   (mq_deq_valid),
    .mq_deq_qid     (mq_deq_qid),
    .mq_deq_empty   (mq_deq_empty),
    .res_cqe        (res_cqe),
    .cqe_fifo_ready (cqe_fifo_ready),
    .wake_push      (wake_push),
    .wake_fifo_ready(wake_fifo_ready),
    .fin_load       (fin_load),
    .fin_prog       (fin_prog),
    .fin_lim_diff   (fin_lim_diff)
);

`default_nettype wire
