// omr_rdrsp_chk: bound checker of omr_rdrsp (RDMA Read responder). Output handshakes (rdrsp,
// rdrsp_slice) held and stable until taken; a new Read at the head of the input FIFO always finds
// its entry free (the room rule; otherwise RX would wait for TX); the send queue is never pushed
// while full; an entry is never queued while it is being sent; a restart names the entry being
// sent; at most one table operation starts per cycle.
`default_nettype none

module omr_rdrsp_chk #(
    parameter int QPN_W   = 14,
    parameter int ENTRIES = 256
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       m_rdrsp_valid,
    input wire                       m_rdrsp_ready,
    input wire [          QPN_W-1:0] m_rdrsp_qpn,
    input wire [                7:0] m_rdrsp_opcode,
    input wire [               23:0] m_rdrsp_psn,
    input wire [               63:0] m_rdrsp_raddr,
    input wire [               12:0] m_rdrsp_payload_len,
    input wire                       m_rdrsp_slice_valid,
    input wire                       m_rdrsp_slice_ready,
    input wire [               47:0] m_rdrsp_slice_addr,
    input wire [               12:0] m_rdrsp_slice_len,
    input wire                       in_valid,
    input wire                       in_dup,
    input wire                       idle,
    input wire [        ENTRIES-1:0] busy,
    input wire [$clog2(ENTRIES)-1:0] tail_reg,
    input wire                       sq_push,
    input wire                       sq_ready_unused,
    input wire                       seg_active,
    input wire [$clog2(ENTRIES)-1:0] seg_idx,
    input wire [        ENTRIES-1:0] queued_reg,
    input wire                       hit_restart,
    input wire                       do_new,
    input wire                       do_dup,
    input wire                       do_start
);

    a_cmd_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rdrsp_valid && !m_rdrsp_ready |=> m_rdrsp_valid &&
        $stable(
        {m_rdrsp_qpn, m_rdrsp_opcode, m_rdrsp_psn, m_rdrsp_raddr, m_rdrsp_payload_len}
    ))
    else $error("omr_rdrsp: rdrsp command changed before ready");

    a_slice_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rdrsp_slice_valid && !m_rdrsp_slice_ready |=> m_rdrsp_slice_valid &&
        $stable(
        {m_rdrsp_slice_addr, m_rdrsp_slice_len}
    ))
    else $error("omr_rdrsp: rdrsp slice changed before ready");

    a_new_entry_free :
    assert property (@(posedge clk) disable iff (rst)
        idle && in_valid && !in_dup |-> !busy[tail_reg])
    else $error("omr_rdrsp: a new Read found its entry busy (room rule broken)");

    a_send_queue_room :
    assert property (@(posedge clk) disable iff (rst) sq_push |-> sq_ready_unused)
    else $error("omr_rdrsp: send queue pushed while full");

    a_active_not_queued :
    assert property (@(posedge clk) disable iff (rst) seg_active |-> !queued_reg[seg_idx])
    else $error("omr_rdrsp: the entry being sent is also queued");

    a_restart_active :
    assert property (@(posedge clk) disable iff (rst) hit_restart |-> seg_active)
    else $error("omr_rdrsp: restart without an entry being sent");

    a_one_op :
    assert property (@(posedge clk) disable iff (rst) $onehot0({do_new, do_dup, do_start}))
    else $error("omr_rdrsp: two table operations in one cycle");

endmodule

bind omr_rdrsp omr_rdrsp_chk #(
    .QPN_W  (QPN_W),
    .ENTRIES(ENTRIES)
) u_omr_rdrsp_chk (.*);

`default_nettype wire
