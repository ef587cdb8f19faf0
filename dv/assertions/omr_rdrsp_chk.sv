// omr_rdrsp_chk: bound checker of omr_rdrsp (RDMA Read responder). Output handshakes (rdrsp,
// rdrsp_slice) held and stable until taken; a new Read at the head of the input FIFO always finds
// its entry free (the room rule; otherwise RX would wait for TX); the send queue is never pushed
// while full; an entry is never queued while it is being sent; a restart names the entry being
// sent; at most one table operation starts per cycle. QP notice: a notice that ends entries is
// served the cycle after it is taken (never lost), leaves no valid tag of its QPN, and an ended
// entry being sent hands out at most the packet it was offering, gets no restart, and the
// engine is idle after it. A Read ended in the input FIFO is not queued or looked up.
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
    input wire                       do_start,
    input wire                       s_qpcfg_valid,
    input wire [          QPN_W-1:0] s_qpcfg_qpn,
    input wire [                2:0] s_qpcfg_state,
    input wire                       ntc_v,
    input wire [          QPN_W-1:0] ntc_qpn,
    input wire [        ENTRIES-1:0] tag_v_reg,
    input wire [  ENTRIES*QPN_W-1:0] tag_reg,
    input wire                       start_load,
    input wire [          QPN_W-1:0] ld_qpn,
    input wire                       evt_pkt,
    input wire [          QPN_W-1:0] in_qpn,
    input wire [          QPN_W-1:0] inq_head_qpn,
    input wire                       new_end,
    input wire                       dup_drop
);

    localparam logic [2:0] QPS_RTS = 3'd2;

    // Input FIFO ended bits: the QPN copies follow the FIFO (the head's copy is the head's QPN),
    // and an ended head is neither queued as a new Read nor looked up as a duplicate
    a_inq_qpn :
    assert property (@(posedge clk) disable iff (rst) in_valid |-> (inq_head_qpn == in_qpn));

    a_inq_end_new :
    assert property (@(posedge clk) disable iff (rst) do_new && new_end |-> !sq_push);

    a_inq_end_dup :
    assert property (@(posedge clk) disable iff (rst) do_dup && new_end |-> dup_drop);

    // Some valid tag holds QPN q
    function automatic bit tag_of(input logic [ENTRIES*QPN_W-1:0] t, input logic [ENTRIES-1:0] v,
                                  input logic [QPN_W-1:0] q);
        bit hit = 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
            if (v[e] && (t[e*QPN_W+:QPN_W] == q)) hit = 1'b1;
        end
        return hit;
    endfunction

    // Notice served last cycle (its QPN), and the engine's entry ended and not yet idle
    logic             srv_q;
    logic [QPN_W-1:0] srv_qpn_q;
    logic             end_trk_q;
    wire              end_now = ntc_v && seg_active && (m_rdrsp_qpn == ntc_qpn);
    wire              end_trk = seg_active && (end_trk_q || end_now);

    always_ff @(posedge clk) begin
        if (rst) begin
            srv_q     <= 1'b0;
            end_trk_q <= 1'b0;
        end else begin
            srv_q     <= ntc_v;
            end_trk_q <= end_trk || (start_load && ntc_v && (ld_qpn == ntc_qpn));
        end
        srv_qpn_q <= ntc_qpn;
    end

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

    a_notice_served :
    assert property (@(posedge clk) disable iff (rst)
        s_qpcfg_valid && (s_qpcfg_state != QPS_RTS) |=>
        ntc_v && (ntc_qpn == $past(
        s_qpcfg_qpn
    )))
    else $error("omr_rdrsp: a QP notice was not served the cycle after it was taken");

    a_notice_no_tag :
    assert property (@(posedge clk) disable iff (rst) srv_q |-> !tag_of(
        tag_reg, tag_v_reg, srv_qpn_q
    ))
    else $error("omr_rdrsp: a valid tag of the QPN remains after its QP notice was served");

    a_end_last_packet :
    assert property (@(posedge clk) disable iff (rst) end_trk && evt_pkt |=> !seg_active)
    else $error("omr_rdrsp: an ended entry handed out a packet after the one it was offering");

    a_end_nothing_offered :
    assert property (@(posedge clk) disable iff (rst)
        end_trk && !m_rdrsp_valid && !m_rdrsp_slice_valid |=> !seg_active)
    else $error("omr_rdrsp: an ended entry with nothing offered did not stop");

    a_end_no_restart :
    assert property (@(posedge clk) disable iff (rst) end_trk |-> !hit_restart)
    else $error("omr_rdrsp: restart requested for an ended entry");

endmodule

bind omr_rdrsp omr_rdrsp_chk #(
    .QPN_W  (QPN_W),
    .ENTRIES(ENTRIES)
) u_omr_rdrsp_chk (.*);

`default_nettype wire
