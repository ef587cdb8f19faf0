// omr_qp_notice_chk: bound checker of omr_qp_notice.
// end_valid is high exactly in the cycle after a notice whose state is reset or init,
// stop_valid in the cycle after one whose state is not ready-to-send; end_qpn then holds that
// notice's QPN.
`default_nettype none
`include "omr_defs.vh"

module omr_qp_notice_chk #(
    parameter int QPN_W = 14
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_valid,
    input wire [     QPN_W-1:0] s_qpn,
    input wire [`OMR_QPS_W-1:0] s_state,
    input wire                  end_valid,
    input wire                  stop_valid,
    input wire [     QPN_W-1:0] end_qpn
);

    a_end_valid :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> (end_valid == $past(
        s_valid && ((s_state == `OMR_QPS_RESET) || (s_state == `OMR_QPS_INIT))
    )))
    else $error("omr_qp_notice: end_valid is not the previous cycle's ending notice");

    a_stop_valid :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> (stop_valid == $past(
        s_valid && (s_state != `OMR_QPS_RTS)
    )))
    else $error("omr_qp_notice: stop_valid is not the previous cycle's stopping notice");

    a_end_qpn :
    assert property (@(posedge clk) disable iff (rst) stop_valid |-> (end_qpn == $past(s_qpn)))
    else $error("omr_qp_notice: end_qpn is not the ending notice's QPN");

endmodule

bind omr_qp_notice omr_qp_notice_chk #(.QPN_W(QPN_W)) u_omr_qp_notice_chk (.*);

`default_nettype wire
