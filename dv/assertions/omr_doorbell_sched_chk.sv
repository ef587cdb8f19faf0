// omr_doorbell_sched_chk: bound checker of the doorbell scheduler.
// Handshakes on every stream (valid held with stable payload until ready), turn reasons in the
// defined range, no accept before init_done, the input readies dropping only while another
// event takes the pipeline slot, one-hot event grant, no hand-out FIFO overflow, the hand-out
// credit bound, no decision in the cycle after a decision, dequeues only from a class that may
// be dequeued, the bypass only with every list
// empty, and the QP states each event relies on (turn done for a QP in its turn, hand-out of a
// queued QP, one turn-table entry for a QP in its turn and none for another).
module omr_doorbell_sched_chk #(
    parameter int QPN_W = 14
) (
    input logic             clk,
    input logic             rst,
    // Ports
    input logic             s_db_valid,
    input logic             s_db_ready,
    input logic [QPN_W-1:0] s_db_qpn,
    input logic [     15:0] s_db_sq_pi,
    input logic             m_sched_valid,
    input logic             m_sched_ready,
    input logic [QPN_W-1:0] m_sched_qpn,
    input logic [      1:0] m_sched_class,
    input logic             s_turn_valid,
    input logic             s_turn_ready,
    input logic [QPN_W-1:0] s_turn_qpn,
    input logic [     15:0] s_turn_sq_next,
    input logic             s_turn_more,
    input logic [      1:0] s_turn_class,
    input logic [      8:0] s_turn_pkts,
    input logic [      2:0] s_turn_reason,
    input logic             s_wake_valid,
    input logic             s_wake_ready,
    input logic [QPN_W-1:0] s_wake_qpn,
    input logic             init_done,
    input logic             m_ctx_req_valid,
    input logic             m_ctx_req_ready,
    input logic [QPN_W-1:0] m_ctx_req_qpn,
    input logic [      7:0] m_ctx_req_tag,
    // Internals
    input logic [      4:0] ev_grant,
    input logic             ho_push,
    input logic             hof_s_ready,
    input logic [      2:0] ho_inflight_reg,
    input logic             drr_take,
    input logic             drr_grant_valid,
    input logic [      1:0] drr_grant_idx,
    input logic [      3:0] lists_deq_ok,
    input logic [      3:0] lists_nonempty,
    input logic             bypass,
    input logic             m_turn,
    input logic             m_dec,
    input logic             cur_in_turn,
    input logic [      1:0] cur_st,
    input logic             lk_room,
    input logic [     31:0] tt_sel,
    input logic             set_db,
    input logic             set_woken
);

    localparam logic [2:0] REASON_LAST = 3'd5;  // OMR_TURN_STOPPED
    localparam logic [1:0] ST_QUEUED = 2'd1;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst);

    // Handshakes: output stream held until taken
    a_sched_hold :
    assert property (m_sched_valid && !m_sched_ready |=> m_sched_valid && $stable(
        {m_sched_qpn, m_sched_class}
    ));
    // Input streams (checks on the neighbouring units)
    a_db_hold :
    assert property (s_db_valid && !s_db_ready |=> s_db_valid && $stable({s_db_qpn, s_db_sq_pi}));
    a_ctx_req_hold :
    assert property (m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid && $stable(
        {m_ctx_req_qpn, m_ctx_req_tag}
    ));
    a_turn_hold :
    assert property (s_turn_valid && !s_turn_ready |=> s_turn_valid && $stable(
        {s_turn_qpn, s_turn_sq_next, s_turn_more, s_turn_class, s_turn_pkts, s_turn_reason}
    ));
    a_wake_hold :
    assert property (s_wake_valid && !s_wake_ready |=> s_wake_valid && $stable(s_wake_qpn));
    a_turn_pkts_range :
    assert property (s_turn_valid |-> s_turn_pkts <= 9'd256);
    a_turn_reason_range :
    assert property (s_turn_valid |-> s_turn_reason <= REASON_LAST);

    // Nothing is accepted before the state RAM is initialized
    a_no_accept_in_init :
    assert property (!init_done |-> !s_db_ready && !s_turn_ready &&
                     !s_wake_ready && !m_sched_valid);
    // After init a waiting wake loses its cycle only to another event or for want of a free
    // class lookup; a waiting turn done only to another event
    a_wake_ready_only_busy :
    assert property (init_done && s_wake_valid && !s_wake_ready |-> ev_grant != 5'd0 || !lk_room);
    a_turn_ready_only_busy :
    assert property (init_done && s_turn_valid && !s_turn_ready |-> ev_grant != 5'd0);

    // Arbitration and reserved room
    a_event_grant_onehot :
    assert property ($onehot0(ev_grant));
    a_handout_room :
    assert property (ho_push |-> hof_s_ready);
    a_handout_credit :
    assert property (ho_inflight_reg <= 3'd3);
    a_take_needs_grant :
    assert property (drr_take |-> drr_grant_valid && lists_deq_ok[drr_grant_idx]);
    // No decision in the cycle after a decision (the owed clear lands then)
    a_no_back_to_back_take :
    assert property (drr_take |=> !drr_take);
    a_deq_ok_nonempty :
    assert property ((lists_deq_ok & ~lists_nonempty) == 4'd0);
    a_bypass_lists_empty :
    assert property (bypass |-> lists_nonempty == 4'd0 && !drr_take);

    // QP states the events rely on
    a_turn_for_qp_in_turn :
    assert property (m_turn |-> cur_in_turn);
    a_handout_of_queued :
    assert property (m_dec |-> cur_st == ST_QUEUED);
    // A QP in its turn has exactly one turn-table entry, any other QP none
    a_turn_table_entry :
    assert property (m_turn || m_dec || set_db || set_woken |-> (cur_in_turn ? $onehot(
        tt_sel
    ) : (tt_sel == '0)));

endmodule

bind omr_doorbell_sched omr_doorbell_sched_chk #(
    .QPN_W(QPN_W)
) u_omr_doorbell_sched_chk (
    .clk            (clk),
    .rst            (rst),
    .s_db_valid     (s_db_valid),
    .s_db_ready     (s_db_ready),
    .s_db_qpn       (s_db_qpn),
    .s_db_sq_pi     (s_db_sq_pi),
    .m_sched_valid  (m_sched_valid),
    .m_sched_ready  (m_sched_ready),
    .m_sched_qpn    (m_sched_qpn),
    .m_sched_class  (m_sched_class),
    .s_turn_valid   (s_turn_valid),
    .s_turn_ready   (s_turn_ready),
    .s_turn_qpn     (s_turn_qpn),
    .s_turn_sq_next (s_turn_sq_next),
    .s_turn_more    (s_turn_more),
    .s_turn_class   (s_turn_class),
    .s_turn_pkts    (s_turn_pkts),
    .s_turn_reason  (s_turn_reason),
    .s_wake_valid   (s_wake_valid),
    .s_wake_ready   (s_wake_ready),
    .s_wake_qpn     (s_wake_qpn),
    .init_done      (init_done),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qpn  (m_ctx_req_qpn),
    .m_ctx_req_tag  (m_ctx_req_tag),
    .ev_grant       (ev_grant),
    .ho_push        (ho_push),
    .hof_s_ready    (hof_s_ready),
    .ho_inflight_reg(ho_inflight_reg),
    .drr_take       (drr_take),
    .drr_grant_valid(drr_grant_valid),
    .drr_grant_idx  (drr_grant_idx),
    .lists_deq_ok   (lists_deq_ok),
    .lists_nonempty (lists_nonempty),
    .bypass         (bypass),
    .m_turn         (m_turn),
    .m_dec          (m_dec),
    .cur_in_turn    (cur_in_turn),
    .cur_st         (cur_st),
    .lk_room        (lk_room),
    .tt_sel         (32'(tt_sel)),
    .set_db         (set_db),
    .set_woken      (set_woken)
);
