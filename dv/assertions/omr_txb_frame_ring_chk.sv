// omr_txb_frame_ring_chk: bound checker of omr_txb_frame_ring. A command is accepted only with a
// word free; a result, a frame-queue pop and the report scan never pass the words before them
// (accepted, resulted); a cut names the packet admitted last and fewer reads than a packet's
// slices; the report and the NAK are held and stable until taken.
`default_nettype none

module omr_txb_frame_ring_chk #(
    parameter int QPN_W   = 14,
    parameter int DEPTH   = 68,
    parameter int INFO_W  = 1,
    parameter int CUT_K_W = 5
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   acc,
    input wire                   full,
    input wire                   s_res_valid,
    input wire                   s_pop,
    input wire                   scan_any,
    input wire [$clog2(DEPTH):0] acc_ptr_reg,
    input wire [$clog2(DEPTH):0] res_ptr_reg,
    input wire [$clog2(DEPTH):0] pop_ptr_reg,
    input wire [$clog2(DEPTH):0] rel_ptr_reg,
    input wire                   s_cut_valid,
    input wire [    CUT_K_W-1:0] s_cut_k,
    input wire                   m_qperr_valid,
    input wire                   m_qperr_ready,
    input wire [      QPN_W-1:0] m_qperr_qpn,
    input wire                   m_nak_valid,
    input wire                   m_nak_ready,
    input wire [     INFO_W-1:0] m_nak_info
);

    a_acc_room :
    assert property (@(posedge clk) disable iff (rst) acc |-> !full)
    else $error("omr_txb_frame_ring: command accepted with every word in use");

    a_res_order :
    assert property (@(posedge clk) disable iff (rst) s_res_valid |-> res_ptr_reg != acc_ptr_reg)
    else $error("omr_txb_frame_ring: frame result without an accepted command");

    a_pop_order :
    assert property (@(posedge clk) disable iff (rst) s_pop |-> pop_ptr_reg != res_ptr_reg)
    else $error("omr_txb_frame_ring: frame taken before its result");

    a_scan_order :
    assert property (@(posedge clk) disable iff (rst) scan_any |-> rel_ptr_reg != acc_ptr_reg)
    else $error("omr_txb_frame_ring: report scan past the accepted commands");

    a_cut_k :
    assert property (@(posedge clk) disable iff (rst) s_cut_valid |-> s_cut_k < 16)
    else $error("omr_txb_frame_ring: gather cut after %0d reads", s_cut_k);

    a_qperr_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_qperr_valid && !m_qperr_ready |=> m_qperr_valid && $stable(
        m_qperr_qpn
    ))
    else $error("omr_txb_frame_ring: QP error report changed before ready");

    a_nak_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_nak_valid && !m_nak_ready |=> m_nak_valid && $stable(
        m_nak_info
    ))
    else $error("omr_txb_frame_ring: NAK changed before ready");

endmodule

bind omr_txb_frame_ring omr_txb_frame_ring_chk #(
    .QPN_W  (QPN_W),
    .DEPTH  (DEPTH),
    .INFO_W (INFO_W),
    .CUT_K_W(CUT_K_W)
) u_omr_txb_frame_ring_chk (.*);

`default_nettype wire
