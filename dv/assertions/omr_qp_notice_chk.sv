// omr_qp_notice_chk: bound checker of omr_qp_notice.
// end_valid is high exactly in the cycle after a notice whose state is reset or init (with
// STOP_ON_ERROR 1: any state other than ready-to-send), and end_qpn then holds that notice's QPN.
`default_nettype none
`include "omr_defs.vh"

module omr_qp_notice_chk #(
    parameter int QPN_W         = 14,
    parameter int STOP_ON_ERROR = 0
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_valid,
    input wire [     QPN_W-1:0] s_qpn,
    input wire [`OMR_QPS_W-1:0] s_state,
    input wire                  end_valid,
    input wire [     QPN_W-1:0] end_qpn
);

    wire ends = (STOP_ON_ERROR != 0) ? (s_state != `OMR_QPS_RTS) :
        ((s_state == `OMR_QPS_RESET) || (s_state == `OMR_QPS_INIT));

    a_end_valid :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> (end_valid == $past(
        s_valid && ends
    )))
    else $error("omr_qp_notice: end_valid is not the previous cycle's ending notice");

    a_end_qpn :
    assert property (@(posedge clk) disable iff (rst) end_valid |-> (end_qpn == $past(s_qpn)))
    else $error("omr_qp_notice: end_qpn is not the ending notice's QPN");

endmodule

bind omr_qp_notice omr_qp_notice_chk #(
    .QPN_W        (QPN_W),
    .STOP_ON_ERROR(STOP_ON_ERROR)
) u_omr_qp_notice_chk (.*);

`default_nettype wire
