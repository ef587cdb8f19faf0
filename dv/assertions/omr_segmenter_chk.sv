// omr_segmenter_chk: bound checker of the WQE parser and segmenter. Handshake rules on every stream
// (the QP error report included), packet command shape (payload within the MTU limit, slices only
// with payload, opcode valid), turn-done reasons defined, WQE response shape (a miss or an error is
// one beat), no overflow of the output FIFOs, and slot ownership of context and WQE responses. QP
// notice ending rule (Architecture document, "QP notice"): from the cycle after a notice of the
// reset or init state is served (the notice taken, one cycle in the unit's input register, then
// served), no context write, WQE request, packet command, timer arm or QP error report of that QP
// starts on its stream until the QP is handed out again (a packet command or timer arm not even in
// the serving cycle), and a turn done of it that starts then is RETRY with more 0 (the latest
// such notice is followed). Per-packet slice accounting is in omr_seg_engine_chk, the word-6 write
// ordering and the slices' release in omr_seg_out_chk; the arbiters' grants are checked by
// omr_arb_rr_chk.
module omr_segmenter_chk #(
    parameter int QPN_W   = 14,
    parameter int MAX_MTU = 4096,
    parameter int SLOTS   = 16
) (
    input logic             clk,
    input logic             rst,
    // Ports
    input logic             s_sched_valid,
    input logic             s_sched_ready,
    input logic [QPN_W-1:0] s_sched_qpn,
    input logic             m_turn_valid,
    input logic             m_turn_ready,
    input logic [QPN_W-1:0] m_turn_qpn,
    input logic [     15:0] m_turn_sq_next,
    input logic             m_turn_more,
    input logic [      1:0] m_turn_class,
    input logic [      8:0] m_turn_pkts,
    input logic [      2:0] m_turn_reason,
    input logic             m_ctx_req_valid,
    input logic             m_ctx_req_ready,
    input logic [QPN_W-1:0] m_ctx_req_qpn,
    input logic             m_ctx_req_write,
    input logic [     15:0] m_ctx_req_wmask,
    input logic [      7:0] m_ctx_req_tag,
    input logic             s_ctx_rsp_valid,
    input logic [      7:0] s_ctx_rsp_tag,
    input logic             m_wqe_req_valid,
    input logic             m_wqe_req_ready,
    input logic [QPN_W-1:0] m_wqe_req_qpn,
    input logic [     15:0] m_wqe_req_idx,
    input logic [      7:0] m_wqe_req_tag,
    input logic             s_wqe_rsp_valid,
    input logic             s_wqe_rsp_ready,
    input logic [      7:0] s_wqe_rsp_tag,
    input logic             s_wqe_rsp_hit,
    input logic             s_wqe_rsp_err,
    input logic             s_wqe_rsp_last,
    input logic             m_pkt_valid,
    input logic             m_pkt_ready,
    input logic [QPN_W-1:0] m_pkt_qpn,
    input logic [      7:0] m_pkt_opcode,
    input logic [     23:0] m_pkt_psn,
    input logic [     63:0] m_pkt_raddr,
    input logic [     31:0] m_pkt_msg_len,
    input logic [     12:0] m_pkt_payload_len,
    input logic [      4:0] m_pkt_nslices,
    input logic             m_slice_valid,
    input logic             m_slice_ready,
    input logic [     47:0] m_slice_addr,
    input logic [     12:0] m_slice_len,
    input logic             m_slice_last,
    input logic             m_tmr_arm_valid,
    input logic             m_tmr_arm_ready,
    input logic [QPN_W-1:0] m_tmr_arm_qpn,
    input logic [      4:0] m_tmr_arm_code,
    input logic             s_qpcfg_valid,
    input logic [QPN_W-1:0] s_qpcfg_qpn,
    input logic [      2:0] s_qpcfg_state,
    // Internals
    input logic [SLOTS-1:0] busy_reg,
    input logic             pkt_push,
    input logic             pktf_s_ready,
    input logic             slice_push,
    input logic             slicef_s_ready,
    input logic             w6_push,
    input logic             w6f_s_ready,
    input logic             m_qperr_valid,
    input logic             m_qperr_ready,
    input logic [QPN_W-1:0] m_qperr_qpn,
    input logic [      7:0] m_qperr_status
);

    localparam int SLOT_W = $clog2(SLOTS);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst);

    // Handshakes on the outputs
    a_qperr_hold :
    assert property (m_qperr_valid && !m_qperr_ready |=> m_qperr_valid && $stable(
        {m_qperr_qpn, m_qperr_status}
    ));
    a_turn_hold :
    assert property (m_turn_valid && !m_turn_ready |=> m_turn_valid && $stable(
        {m_turn_qpn, m_turn_sq_next, m_turn_more, m_turn_class, m_turn_pkts, m_turn_reason}
    ));
    a_ctx_hold :
    assert property (m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid && $stable(
        {m_ctx_req_qpn, m_ctx_req_write, m_ctx_req_wmask, m_ctx_req_tag}
    ));
    a_wqe_hold :
    assert property (m_wqe_req_valid && !m_wqe_req_ready |=> m_wqe_req_valid && $stable(
        {m_wqe_req_qpn, m_wqe_req_idx, m_wqe_req_tag}
    ));
    a_pkt_hold :
    assert property (m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
        {m_pkt_qpn, m_pkt_opcode, m_pkt_psn, m_pkt_raddr, m_pkt_msg_len,
                              m_pkt_payload_len, m_pkt_nslices}
    ));
    a_slice_hold :
    assert property (m_slice_valid && !m_slice_ready |=> m_slice_valid && $stable(
        {m_slice_addr, m_slice_len, m_slice_last}
    ));
    a_tmr_arm_hold :
    assert property (m_tmr_arm_valid && !m_tmr_arm_ready |=> m_tmr_arm_valid && $stable(
        {m_tmr_arm_qpn, m_tmr_arm_code}
    ));
    a_sched_hold :
    assert property (s_sched_valid && !s_sched_ready |=> s_sched_valid && $stable(s_sched_qpn));

    // Packet command shape
    a_pkt_payload_max :
    assert property (m_pkt_valid |-> m_pkt_payload_len <= MAX_MTU);
    a_pkt_slices_iff_payload :
    assert property (m_pkt_valid |-> ((m_pkt_nslices == 5'd0) == (m_pkt_payload_len == 13'd0)));
    a_pkt_opcode :
    assert property (m_pkt_valid |-> (m_pkt_opcode <= 8'h05) ||
                     ((m_pkt_opcode >= 8'h08) && (m_pkt_opcode <= 8'h0D)) ||
                     (m_pkt_opcode == 8'h10));
    a_pkt_payload_within_msg :
    assert property (m_pkt_valid |-> {19'd0, m_pkt_payload_len} <= m_pkt_msg_len);
    a_slice_nonzero :
    assert property (m_slice_valid |-> m_slice_len != 13'd0);

    // Output FIFOs: the engine pushes only with room
    a_pkt_room :
    assert property (pkt_push |-> pktf_s_ready);
    a_slice_room :
    assert property (slice_push |-> slicef_s_ready);
    a_w6_room :
    assert property (w6_push |-> w6f_s_ready);
    a_w6_with_pkt :
    assert property (w6_push |-> pkt_push);

    // Turn-done reasons: BURST .. STOPPED; 6 and 7 are not used
    a_turn_reason :
    assert property (m_turn_valid |-> m_turn_reason <= 3'd5);

    // WQE responses: a miss or a refill error is one beat; err only without hit
    a_wqe_rsp_miss_one_beat :
    assert property (s_wqe_rsp_valid && !s_wqe_rsp_hit |-> s_wqe_rsp_last);
    a_wqe_rsp_err_no_hit :
    assert property (s_wqe_rsp_valid && s_wqe_rsp_err |-> !s_wqe_rsp_hit);

    // Slot ownership: responses only for allocated slots, tags within the slot count
    a_ctx_rsp_slot :
    assert property (s_ctx_rsp_valid |-> busy_reg[s_ctx_rsp_tag[SLOT_W-1:0]]);
    a_ctx_rsp_tag :
    assert property (s_ctx_rsp_valid |-> (s_ctx_rsp_tag >> SLOT_W) == 8'd0);
    a_wqe_rsp_slot :
    assert property (s_wqe_rsp_valid && s_wqe_rsp_ready |-> busy_reg[s_wqe_rsp_tag[SLOT_W-1:0]]);
    a_wqe_rsp_tag :
    assert property (s_wqe_rsp_valid |-> (s_wqe_rsp_tag >> SLOT_W) == 8'd0);

    // QP notice ending rule. A transfer starts in a cycle with valid high that does not follow a
    // cycle of valid high without ready.
    localparam logic [2:0] QPS_INIT = 3'd1;
    localparam logic [2:0] TURN_RETRY = 3'd3;
    logic             ntc_d1;  // a notice of the reset or init state was taken last cycle
    logic [QPN_W-1:0] ntc_q1;
    logic             ended_v;  // ended_qpn is followed
    logic [QPN_W-1:0] ended_qpn;
    logic             ctx_wait;
    logic             wqe_wait;
    logic             pkt_wait;
    logic             arm_wait;
    logic             qperr_wait;
    logic             turn_wait;
    wire              handed = s_sched_valid && s_sched_ready;

    always @(posedge clk) begin
        if (rst) begin
            ntc_d1     <= 1'b0;
            ended_v    <= 1'b0;
            ctx_wait   <= 1'b0;
            wqe_wait   <= 1'b0;
            pkt_wait   <= 1'b0;
            arm_wait   <= 1'b0;
            qperr_wait <= 1'b0;
            turn_wait  <= 1'b0;
        end else begin
            ntc_d1 <= s_qpcfg_valid && (s_qpcfg_state <= QPS_INIT);
            if (s_qpcfg_valid) begin
                ntc_q1 <= s_qpcfg_qpn;
            end
            // Served in this cycle: followed from the next one, unless handed out in this one
            if (ntc_d1) begin
                ended_v   <= !(handed && (s_sched_qpn == ntc_q1));
                ended_qpn <= ntc_q1;
            end else if (handed && (s_sched_qpn == ended_qpn)) begin
                ended_v <= 1'b0;
            end
            ctx_wait   <= m_ctx_req_valid && !m_ctx_req_ready;
            wqe_wait   <= m_wqe_req_valid && !m_wqe_req_ready;
            pkt_wait   <= m_pkt_valid && !m_pkt_ready;
            arm_wait   <= m_tmr_arm_valid && !m_tmr_arm_ready;
            qperr_wait <= m_qperr_valid && !m_qperr_ready;
            turn_wait  <= m_turn_valid && !m_turn_ready;
            // The streams presented from FIFO heads (commands, arms) start nothing of the QP in
            // the serving cycle itself
            if (ntc_d1) begin
                a_served_no_pkt : assert (!(m_pkt_valid && !pkt_wait && (m_pkt_qpn == ntc_q1)));
                a_served_no_arm :
                assert (!(m_tmr_arm_valid && !arm_wait && (m_tmr_arm_qpn == ntc_q1)));
            end
            if (ended_v) begin
                a_ended_no_ctx_write :
                assert (!(m_ctx_req_valid && !ctx_wait && m_ctx_req_write &&
                          (m_ctx_req_qpn == ended_qpn)));
                a_ended_no_wqe_req :
                assert (!(m_wqe_req_valid && !wqe_wait && (m_wqe_req_qpn == ended_qpn)));
                a_ended_no_pkt : assert (!(m_pkt_valid && !pkt_wait && (m_pkt_qpn == ended_qpn)));
                a_ended_no_arm :
                assert (!(m_tmr_arm_valid && !arm_wait && (m_tmr_arm_qpn == ended_qpn)));
                a_ended_no_qperr :
                assert (!(m_qperr_valid && !qperr_wait && (m_qperr_qpn == ended_qpn)));
                a_ended_turn_retry :
                assert (!(m_turn_valid && !turn_wait && (m_turn_qpn == ended_qpn)) ||
                        ((m_turn_reason == TURN_RETRY) && !m_turn_more));
            end
        end
    end

endmodule

bind omr_segmenter omr_segmenter_chk #(
    .QPN_W  (QPN_W),
    .MAX_MTU(MAX_MTU),
    .SLOTS  (SLOTS)
) u_omr_segmenter_chk (
    .clk              (clk),
    .rst              (rst),
    .s_sched_valid    (s_sched_valid),
    .s_sched_ready    (s_sched_ready),
    .s_sched_qpn      (s_sched_qpn),
    .m_turn_valid     (m_turn_valid),
    .m_turn_ready     (m_turn_ready),
    .m_turn_qpn       (m_turn_qpn),
    .m_turn_sq_next   (m_turn_sq_next),
    .m_turn_more      (m_turn_more),
    .m_turn_class     (m_turn_class),
    .m_turn_pkts      (m_turn_pkts),
    .m_turn_reason    (m_turn_reason),
    .m_ctx_req_valid  (m_ctx_req_valid),
    .m_ctx_req_ready  (m_ctx_req_ready),
    .m_ctx_req_qpn    (m_ctx_req_qpn),
    .m_ctx_req_write  (m_ctx_req_write),
    .m_ctx_req_wmask  (m_ctx_req_wmask),
    .m_ctx_req_tag    (m_ctx_req_tag),
    .s_ctx_rsp_valid  (s_ctx_rsp_valid),
    .s_ctx_rsp_tag    (s_ctx_rsp_tag),
    .m_wqe_req_valid  (m_wqe_req_valid),
    .m_wqe_req_ready  (m_wqe_req_ready),
    .m_wqe_req_qpn    (m_wqe_req_qpn),
    .m_wqe_req_idx    (m_wqe_req_idx),
    .m_wqe_req_tag    (m_wqe_req_tag),
    .s_wqe_rsp_valid  (s_wqe_rsp_valid),
    .s_wqe_rsp_ready  (s_wqe_rsp_ready),
    .s_wqe_rsp_tag    (s_wqe_rsp_tag),
    .s_wqe_rsp_hit    (s_wqe_rsp_hit),
    .s_wqe_rsp_err    (s_wqe_rsp_err),
    .s_wqe_rsp_last   (s_wqe_rsp_last),
    .m_pkt_valid      (m_pkt_valid),
    .m_pkt_ready      (m_pkt_ready),
    .m_pkt_qpn        (m_pkt_qpn),
    .m_pkt_opcode     (m_pkt_opcode),
    .m_pkt_psn        (m_pkt_psn),
    .m_pkt_raddr      (m_pkt_raddr),
    .m_pkt_msg_len    (m_pkt_msg_len),
    .m_pkt_payload_len(m_pkt_payload_len),
    .m_pkt_nslices    (m_pkt_nslices),
    .m_slice_valid    (m_slice_valid),
    .m_slice_ready    (m_slice_ready),
    .m_slice_addr     (m_slice_addr),
    .m_slice_len      (m_slice_len),
    .m_slice_last     (m_slice_last),
    .m_tmr_arm_valid  (m_tmr_arm_valid),
    .m_tmr_arm_ready  (m_tmr_arm_ready),
    .m_tmr_arm_qpn    (m_tmr_arm_qpn),
    .m_tmr_arm_code   (m_tmr_arm_code),
    .s_qpcfg_valid    (s_qpcfg_valid),
    .s_qpcfg_qpn      (s_qpcfg_qpn),
    .s_qpcfg_state    (s_qpcfg_state),
    .busy_reg         (busy_reg),
    .pkt_push         (pkt_push),
    .pktf_s_ready     (pktf_s_ready),
    .slice_push       (slice_push),
    .slicef_s_ready   (slicef_s_ready),
    .w6_push          (w6_push),
    .w6f_s_ready      (w6f_s_ready),
    .m_qperr_valid    (m_qperr_valid),
    .m_qperr_ready    (m_qperr_ready),
    .m_qperr_qpn      (m_qperr_qpn),
    .m_qperr_status   (m_qperr_status)
);
