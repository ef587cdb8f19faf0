// omr_qp_notice: input register of the QP notice for a unit that ends the work of a QP's
// earlier life (Architecture document, "QP notice"). A notice taken on the qpcfg stream
// (s_valid: one cycle per notice taken) sets, for exactly the next cycle, with its QPN in end_qpn:
// - end_valid when its state is reset or init: the QP's life ended (firmware's reset write that
//   starts a re-creation, or a creation step); every unit ends the QP's work then;
// - stop_valid when its state is not ready-to-send (reset, init or the error state): a unit that
//   only sends for the QP (the RDMA Read responder's table) stops then; a unit that completes
//   or reports work (CQEs, flushes, error reports) waits for end_valid, so a QP that firmware
//   moves to the error state keeps its completions and its flush.
// A ready-to-send notice (a class change, the last step of a creation) sets neither. No ready:
// one notice per cycle at most, each held for one cycle, so none is lost.
// Latency: one cycle. end_valid and stop_valid are reset registers, end_qpn a register loaded by
// s_valid.
`default_nettype none
`include "omr_defs.vh"

module omr_qp_notice #(
    parameter QPN_W = 14
) (
    // Clock and reset
    input  wire                  clk,
    input  wire                  rst,
    // QP notice taken (observed)
    input  wire                  s_valid,
    input  wire [     QPN_W-1:0] s_qpn,
    input  wire [`OMR_QPS_W-1:0] s_state,
    // End (life over) or stop (out of ready-to-send) the work of this QP, the cycle after
    output wire                  end_valid,
    output wire                  stop_valid,
    output wire [     QPN_W-1:0] end_qpn
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < 1) begin : g_bad_qpn_w
            omr_param_error_qp_notice_qpn_w u_error ();
        end
    endgenerate

    reg             end_valid_reg;
    reg             stop_valid_reg;
    reg [QPN_W-1:0] end_qpn_reg;

    always @(posedge clk) begin
        if (rst) begin
            end_valid_reg  <= 1'b0;
            stop_valid_reg <= 1'b0;
        end else begin
            end_valid_reg <= s_valid && ((s_state == `OMR_QPS_RESET) || (s_state == `OMR_QPS_INIT));
            stop_valid_reg <= s_valid && (s_state != `OMR_QPS_RTS);
        end
    end

    always @(posedge clk) begin
        if (s_valid) begin
            end_qpn_reg <= s_qpn;
        end
    end

    assign end_valid  = end_valid_reg;
    assign stop_valid = stop_valid_reg;
    assign end_qpn    = end_qpn_reg;

endmodule

`default_nettype wire
