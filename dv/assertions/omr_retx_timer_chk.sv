// omr_retx_timer_chk: bound checker of the retransmit timer wheel.
// Handshakes on every stream (valid held with stable payload until ready), no accept before
// init_done, one operation per cycle into stage S0, a check pushed only with room in the fire
// FIFO, a walk step only for an armed (linked) entry, and the pending-tick count within its cap.
module omr_retx_timer_chk #(
    parameter int QPN_W = 14,
    parameter int SLOTS = 1024
) (
    input logic             clk,
    input logic             rst,
    input logic             s_tmr_arm_valid,
    input logic             s_tmr_arm_ready,
    input logic [QPN_W-1:0] s_tmr_arm_qpn,
    input logic [      4:0] s_tmr_arm_code,
    input logic             s_tmr_cmd_valid,
    input logic             s_tmr_cmd_ready,
    input logic [QPN_W-1:0] s_tmr_cmd_qpn,
    input logic [      4:0] s_tmr_cmd_k,
    input logic             m_tmr_fire_valid,
    input logic             m_tmr_fire_ready,
    input logic [QPN_W-1:0] m_tmr_fire_qpn,
    input logic             init_done,
    // Internals
    input logic             issue_visit,
    input logic             issue_walk,
    input logic             fire_push,
    input logic             fire_s_ready,
    input logic             is_walk,
    input logic             e_armed,
    input logic [      7:0] pend_reg,
    input logic [      7:0] PEND_MAX
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst);

    // Handshakes
    a_arm_hold :
    assert property (s_tmr_arm_valid && !s_tmr_arm_ready |=> s_tmr_arm_valid && $stable(
        {s_tmr_arm_qpn, s_tmr_arm_code}
    ));
    a_cmd_hold :
    assert property (s_tmr_cmd_valid && !s_tmr_cmd_ready |=> s_tmr_cmd_valid && $stable(
        {s_tmr_cmd_qpn, s_tmr_cmd_k}
    ));
    a_fire_hold :
    assert property (m_tmr_fire_valid && !m_tmr_fire_ready |=> m_tmr_fire_valid && $stable(
        m_tmr_fire_qpn
    ));
    a_no_accept_in_init :
    assert property (!init_done |-> !s_tmr_arm_ready && !s_tmr_cmd_ready);

    // Issue: one operation per cycle
    a_one_issue :
    assert property ($onehot0({issue_visit, issue_walk, s_tmr_arm_ready, s_tmr_cmd_ready}));

    // The fire FIFO has room for every check (reserved at the walk step's issue)
    a_fire_room :
    assert property (fire_push |-> fire_s_ready);

    // A walked entry is armed (linked)
    a_walk_linked :
    assert property (is_walk |-> e_armed);

    a_pend_cap :
    assert property (pend_reg <= PEND_MAX);

endmodule

bind omr_retx_timer omr_retx_timer_chk #(
    .QPN_W(QPN_W),
    .SLOTS(SLOTS)
) u_omr_retx_timer_chk (
    .clk             (clk),
    .rst             (rst),
    .s_tmr_arm_valid (s_tmr_arm_valid),
    .s_tmr_arm_ready (s_tmr_arm_ready),
    .s_tmr_arm_qpn   (s_tmr_arm_qpn),
    .s_tmr_arm_code  (s_tmr_arm_code),
    .s_tmr_cmd_valid (s_tmr_cmd_valid),
    .s_tmr_cmd_ready (s_tmr_cmd_ready),
    .s_tmr_cmd_qpn   (s_tmr_cmd_qpn),
    .s_tmr_cmd_k     (s_tmr_cmd_k),
    .m_tmr_fire_valid(m_tmr_fire_valid),
    .m_tmr_fire_ready(m_tmr_fire_ready),
    .m_tmr_fire_qpn  (m_tmr_fire_qpn),
    .init_done       (init_done),
    .issue_visit     (issue_visit),
    .issue_walk      (issue_walk),
    .fire_push       (fire_push),
    .fire_s_ready    (fire_s_ready),
    .is_walk         (is_walk),
    .e_armed         (e_armed),
    .pend_reg        (pend_reg),
    .PEND_MAX        (PEND_MAX)
);
