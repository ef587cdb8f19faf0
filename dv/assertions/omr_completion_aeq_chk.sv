// omr_completion_aeq_chk: bound checker of omr_completion_aeq (the asynchronous error event
// queue). With the ring enabled no event of the CQ context pipeline meets a full queue (the
// pipeline issues a CQE only while a_room is high) and a QP error event is taken only with room;
// the QP error stream is taken only when offered; the ring entry write holds until taken.
`default_nettype none

module omr_completion_aeq_chk (
    input wire clk,
    input wire rst,
    input wire cfg_aeq_en,
    input wire a_valid,
    input wire fifo_ready,
    input wire s_qp_valid,
    input wire s_qp_ready,
    input wire m_aeqw_valid,
    input wire m_aeqw_ready
);

    a_ring_a_room :
    assert property (@(posedge clk) disable iff (rst) cfg_aeq_en && a_valid |-> fifo_ready)
    else $error("omr_completion_aeq: CQ event met a full staging queue with the ring enabled");

    a_ring_qp_room :
    assert property (@(posedge clk) disable iff (rst) cfg_aeq_en && s_qp_ready |-> fifo_ready)
    else $error("omr_completion_aeq: QP error event taken without room with the ring enabled");

    a_qp_ready :
    assert property (@(posedge clk) disable iff (rst) s_qp_ready |-> s_qp_valid)
    else $error("omr_completion_aeq: QP error event taken while not offered");

    a_aeqw_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_aeqw_valid && !m_aeqw_ready |=> m_aeqw_valid)
    else $error("omr_completion_aeq: ring entry write dropped before ready");

    c_onchip_qp_lost :
    cover property (@(posedge clk) disable iff (rst) !cfg_aeq_en && s_qp_ready && !fifo_ready);

    c_ring_held :
    cover property (@(posedge clk) disable iff (rst) cfg_aeq_en && s_qp_valid && !s_qp_ready);

endmodule

bind omr_completion_aeq omr_completion_aeq_chk u_omr_completion_aeq_chk (.*);

`default_nettype wire
