// omr_qp_notice: input register of the QP notice for a unit that ends the work of a QP's
// earlier life (Architecture document, "QP notice"). A notice taken on the qpcfg stream
// (s_valid: one cycle per notice taken) sets end_valid for exactly the next cycle, with its QPN
// in end_qpn, when its state is reset or init: the QP's life ended (firmware's reset write that
// starts a re-creation, or a creation step); a unit ends the QP's work then. With STOP_ON_ERROR
// 1 every state other than ready-to-send sets it (the error state too): for a unit that only
// sends for the QP (the RDMA Read responder's table). A unit that completes or reports work
// (CQEs, flushes, error reports) keeps STOP_ON_ERROR 0, so a QP that firmware moves to the error
// state keeps its completions and its flush. A ready-to-send notice (a class change, the last
// step of a creation) sets nothing. No ready: one notice per cycle at most, each held for one
// cycle, so none is lost.
// Latency: one cycle. end_valid is a reset register, end_qpn a register loaded by s_valid.
`default_nettype none
`include "omr_defs.vh"

module omr_qp_notice #(
    parameter QPN_W         = 14,
    parameter STOP_ON_ERROR = 0
) (
    // Clock and reset
    input  wire                  clk,
    input  wire                  rst,
    // QP notice taken (observed)
    input  wire                  s_valid,
    input  wire [     QPN_W-1:0] s_qpn,
    input  wire [`OMR_QPS_W-1:0] s_state,
    // End the work of this QP (the cycle after the notice)
    output wire                  end_valid,
    output wire [     QPN_W-1:0] end_qpn
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < 1) begin : g_bad_qpn_w
            omr_param_error_qp_notice_qpn_w u_error ();
        end
        if ((STOP_ON_ERROR != 0) && (STOP_ON_ERROR != 1)) begin : g_bad_stop_on_error
            omr_param_error_qp_notice_stop_on_error u_error ();
        end
    endgenerate

    wire             life_end = (s_state == `OMR_QPS_RESET) || (s_state == `OMR_QPS_INIT);
    wire             error_end = (STOP_ON_ERROR != 0) && (s_state != `OMR_QPS_RTS);
    reg              end_valid_reg;
    reg  [QPN_W-1:0] end_qpn_reg;

    always @(posedge clk) begin
        if (rst) begin
            end_valid_reg <= 1'b0;
        end else begin
            end_valid_reg <= s_valid && (life_end || error_end);
        end
    end

    always @(posedge clk) begin
        if (s_valid) begin
            end_qpn_reg <= s_qpn;
        end
    end

    assign end_valid = end_valid_reg;
    assign end_qpn   = end_qpn_reg;

endmodule

`default_nettype wire
