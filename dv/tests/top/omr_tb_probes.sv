// omr_tb_probes: probes bound into both DUTs for the corner cases a test must reach (Test plan,
// "Corner cases"). The ACK/timer race probe watches the two input streams of the ACK handling
// (Architecture, "Streams between units"): the RX response header stream (s_rxrsp_hdr_*, the
// ACK from the RX parser) and the timer wheel's fire stream (s_tmr_fire_*); a hit is a cycle in
// which both are valid for the same QPN (the ACK arrives in the cycle its QP's timer fires,
// whichever the ACK handling then takes first). It is compiled only where the timer stream
// exists: the ACK handling with the s_tmr_fire_* ports and the wheel's tick position
// (OMR_TMR_NOW_W in omr_defs.vh); without them the probe is not bound and the tests that need
// the corner fail.
`include "omr_defs.vh"
`ifdef OMR_TMR_NOW_W
`define OMR_TB_HAS_TMR_FIRE
`endif

module omr_tb_race_probe #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    input wire             ack_valid,
    input wire             ack_ready,
    input wire [QPN_W-1:0] ack_qpn,
    input wire             fire_valid,
    input wire             fire_ready,
    input wire [QPN_W-1:0] fire_qpn
);
    initial omr_tb_probe_pkg::race_on = 1'b1;
    always @(posedge clk) begin
        if (!rst) begin
            if (ack_valid && ack_ready) omr_tb_probe_pkg::race_acks++;
            if (fire_valid && fire_ready) omr_tb_probe_pkg::race_fires++;
            if (ack_valid && fire_valid && ack_qpn == fire_qpn) begin
                omr_tb_probe_pkg::race_hits++;
                omr_tb_probe_pkg::race_last_qpn = int'(ack_qpn);
            end
        end
    end
endmodule

`ifdef OMR_TB_HAS_TMR_FIRE
bind omr_ack_handler omr_tb_race_probe #(
    .QPN_W(QPN_W)
) u_tb_race_probe (
    .clk       (clk),
    .rst       (rst),
    .ack_valid (s_rxrsp_hdr_valid),
    .ack_ready (s_rxrsp_hdr_ready),
    .ack_qpn   (s_rxrsp_hdr_qpn),
    .fire_valid(s_tmr_fire_valid),
    .fire_ready(s_tmr_fire_ready),
    .fire_qpn  (s_tmr_fire_qpn)
);
`endif
