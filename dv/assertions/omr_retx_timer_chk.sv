// omr_retx_timer_chk: bound checker of the retransmit timer wheel.
// Handshakes on every stream (valid held with stable payload until ready), no accept before
// init_done, one operation per cycle into stage S0, a check pushed only with room in the fire
// FIFO, a walk step only for an armed (linked) entry, the pending-tick count within its cap; the
// QP notice: its ready a register low during the init walk, a served notice issued into S0, one
// stale entry per QPN, each of an armed QP, a notice that needs an entry finds one free, and no
// check presented by the fire FIFO in the cycle a notice is taken.
`default_nettype none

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
    input logic             s_qpcfg_valid,
    input logic             s_qpcfg_ready,
    input logic             init_done,
    // Internals
    input logic             issue_visit,
    input logic             issue_sweep,
    input logic             issue_walk,
    input logic             ntc_v,
    input logic             s1_alloc,
    input logic             st_free_any,
    input logic             is_notice,
    input logic             st_hit,
    input logic [      3:0] st_hit_cnt,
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

    // Issue: one operation per cycle; a served notice has S0
    a_one_issue :
    assert property ($onehot0(
        {ntc_v, issue_visit, issue_sweep, issue_walk, s_tmr_arm_ready, s_tmr_cmd_ready}
    ));

    // QP notice: ready low during the init walk; a notice taken finds no check presented and,
    // when it needs a stale entry, a free one; each QPN at most once in the stale table, and a
    // QP found there is armed
    a_qpcfg_init :
    assert property (!init_done |-> !s_qpcfg_ready);
    a_qpcfg_no_fire :
    assert property (s_qpcfg_valid && s_qpcfg_ready |-> !m_tmr_fire_valid);
    a_stale_room :
    assert property (s1_alloc |-> st_free_any);
    a_stale_once :
    assert property (st_hit_cnt <= 4'd1);
    a_stale_armed :
    assert property (is_notice && st_hit |-> e_armed);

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
    .s_qpcfg_valid   (s_qpcfg_valid),
    .s_qpcfg_ready   (s_qpcfg_ready),
    .init_done       (init_done),
    .issue_visit     (issue_visit),
    .issue_sweep     (issue_sweep),
    .issue_walk      (issue_walk),
    .ntc_v           (ntc_v),
    .s1_alloc        (s1_alloc),
    .st_free_any     (st_free_any),
    .is_notice       (is_notice),
    .st_hit          (st_hit),
    .st_hit_cnt      (4'($countones(st_hit_vec))),
    .fire_push       (fire_push),
    .fire_s_ready    (fire_level != FIRE_DEPTH_L),
    .is_walk         (is_walk),
    .e_armed         (e_armed),
    .pend_reg        (pend_reg),
    .PEND_MAX        (PEND_MAX)
);

`default_nettype wire
