// omr_ctx_drain_chk: bound checker of omr_ctx_drain.
// Every enqueue and every drain job is accepted when offered (sizing), no dequeue finds its
// queue empty (the drain pops exactly the requests the lookup queued), the re-injection FIFO
// always has room for the responses in flight (reservation), and the re-injection stream holds
// valid and payload until taken. The spill count never underflows; a spilled request comes back
// only while one is counted; the descriptor free list never overflows.
`default_nettype none

module omr_ctx_drain_chk #(
    parameter int QPN_W           = 14,
    // Depth of the re-injection FIFO (omr_ctx_drain localparam)
    parameter int REINJ_DEPTH     = 4,
    parameter int CTX_QDS         = 256,
    parameter int CTX_ROB_ENTRIES = 256
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 s_enq_valid,
    input wire                                 s_enq_ready,
    input wire                                 s_job_valid,
    input wire                                 s_job_ready,
    input wire                                 m_reinj_valid,
    input wire                                 m_reinj_ready,
    input wire [                    QPN_W-1:0] m_reinj_qpn,
    input wire [  $clog2(CTX_ROB_ENTRIES)-1:0] m_reinj_slot,
    input wire                                 rsp_valid,
    input wire                                 rsp_empty,
    input wire                                 ri_s_ready,
    input wire [    $clog2(REINJ_DEPTH+1)-1:0] ri_level,
    input wire [    $clog2(REINJ_DEPTH+1)-1:0] inflight_reg,
    input wire                                 cur_valid_reg,
    input wire                                 spill_inc,
    input wire                                 spill_done,
    input wire                                 spill_busy_reg,
    input wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] spill_count_reg,
    input wire                                 s_qd_release_valid,
    input wire                                 fl_s_ready
);

    a_spill_count :
    assert property (@(posedge clk) disable iff (rst) spill_done |-> (spill_count_reg != 0))
    else $error("omr_ctx_drain: spilled request decided with none counted");

    a_spill_busy :
    assert property (@(posedge clk) disable iff (rst) spill_done |-> spill_busy_reg)
    else $error("omr_ctx_drain: spilled request decided without being sent back");

    a_free_list_room :
    assert property (@(posedge clk) disable iff (rst) s_qd_release_valid |-> fl_s_ready)
    else $error("omr_ctx_drain: descriptor free list full");

    c_spill_active :
    cover property (@(posedge clk) disable iff (rst) spill_count_reg > 1);

    a_enq_room :
    assert property (@(posedge clk) disable iff (rst) s_enq_valid |-> s_enq_ready)
    else $error("omr_ctx_drain: enqueue refused (cells exhausted)");

    a_job_room :
    assert property (@(posedge clk) disable iff (rst) s_job_valid |-> s_job_ready)
    else $error("omr_ctx_drain: drain job FIFO full");

    a_deq_not_empty :
    assert property (@(posedge clk) disable iff (rst) rsp_valid |-> !rsp_empty)
    else $error("omr_ctx_drain: dequeue found its queue empty");

    a_reinj_room :
    assert property (@(posedge clk) disable iff (rst) rsp_valid |-> ri_s_ready)
    else $error("omr_ctx_drain: re-injection FIFO full at a dequeue response");

    a_reserve :
    assert property (@(posedge clk) disable iff (rst)
        int'(ri_level) + int'(inflight_reg) <= REINJ_DEPTH)
    else $error("omr_ctx_drain: more dequeues in flight than re-injection room");

    logic [QPN_W+$clog2(CTX_ROB_ENTRIES)-1:0] reinj_prev;
    logic                                     reinj_wait_prev;

    always @(posedge clk) begin
        reinj_prev      <= {m_reinj_qpn, m_reinj_slot};
        reinj_wait_prev <= !rst && m_reinj_valid && !m_reinj_ready;
    end

    a_reinj_hold :
    assert property (@(posedge clk) disable iff (rst)
        reinj_wait_prev |-> m_reinj_valid && ({m_reinj_qpn, m_reinj_slot} == reinj_prev))
    else $error("omr_ctx_drain: re-injected request dropped or changed before ready");

    c_draining :
    cover property (@(posedge clk) disable iff (rst) cur_valid_reg && rsp_valid);

endmodule

bind omr_ctx_drain omr_ctx_drain_chk #(
    .QPN_W          (QPN_W),
    .REINJ_DEPTH    (REINJ_DEPTH),
    .CTX_QDS        (CTX_QDS),
    .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES)
) u_omr_ctx_drain_chk (.*);

`default_nettype wire
